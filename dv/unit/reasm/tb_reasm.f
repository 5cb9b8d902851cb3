+incdir+rtl/include
rtl/common/gsf_secded_enc.v
rtl/common/gsf_secded_dec.v
rtl/common/gsf_sram_1p_model.v
rtl/common/gsf_sram_2p_model.v
rtl/common/gsf_sram_1p_macro.v
rtl/common/gsf_sram_2p_macro.v
rtl/common/gsf_sram_1p.v
rtl/common/gsf_sram_2p.v
rtl/common/gsf_ram_1p_core.v
rtl/common/gsf_ram_2p_core.v
rtl/common/gsf_ram_1p.v
rtl/common/gsf_ram_2p.v
rtl/common/gsf_ram_mirror_1p.v
rtl/common/gsf_ram_mirror_2p.v
rtl/common/gsf_fifo.v
rtl/common/gsf_rr_arb.v
rtl/common/gsf_crc8.v
rtl/common/gsf_crc16.v
rtl/common/gsf_crc32.v
rtl/egress/gsf_ebuf_arb.v
rtl/egress/gsf_reseq_timer.v
rtl/egress/gsf_reseq_rel.v
rtl/egress/gsf_reseq.v
rtl/egress/gsf_reasm_crc.v
rtl/egress/gsf_reasm_upd.v
rtl/egress/gsf_reasm_free.v
rtl/egress/gsf_reasm_skid.v
rtl/egress/gsf_reasm_out_port.v
rtl/egress/gsf_reasm_out.v
rtl/egress/gsf_reasm.v
dv/checkers/gsf_fifo_chk.sv
dv/checkers/gsf_ram_chk.sv
dv/checkers/gsf_common_binds.sv
dv/checkers/gsf_reseq_chk.sv
dv/checkers/gsf_reasm_chk.sv
dv/checkers/gsf_ebuf_arb_chk.sv
dv/checkers/gsf_egress_binds.sv
dv/unit/reasm/tb_reasm.sv
