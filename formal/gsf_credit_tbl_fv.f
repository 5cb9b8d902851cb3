+incdir+rtl/include
rtl/common/gsf_secded_enc.v
rtl/common/gsf_secded_dec.v
rtl/common/gsf_sram_2p_model.v
rtl/common/gsf_sram_2p_macro.v
rtl/common/gsf_sram_2p.v
rtl/common/gsf_ram_2p_core.v
rtl/common/gsf_ram_2p.v
rtl/common/gsf_ram_mirror_2p.v
rtl/common/gsf_fifo.v
rtl/ingress/gsf_credit_io.v
rtl/ingress/gsf_credit_src.v
rtl/ingress/gsf_credit_upd.v
rtl/ingress/gsf_credit_tbl.v
dv/checkers/gsf_fifo_chk.sv
dv/checkers/gsf_ram_chk.sv
dv/checkers/gsf_common_binds.sv
dv/checkers/gsf_credit_tbl_chk.sv
dv/checkers/gsf_tx_sched_chk.sv
dv/checkers/gsf_spray_chk.sv
dv/checkers/gsf_isched_binds.sv
formal/gsf_credit_tbl_fv.sv
formal/gsf_credit_tbl_fv_tb.sv
