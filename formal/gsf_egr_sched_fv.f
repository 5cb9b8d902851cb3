+incdir+rtl/include
rtl/common/gsf_secded_enc.v
rtl/common/gsf_secded_dec.v
rtl/common/gsf_sram_2p_model.v
rtl/common/gsf_sram_2p_macro.v
rtl/common/gsf_sram_2p.v
rtl/common/gsf_ram_2p_core.v
rtl/common/gsf_ram_2p.v
rtl/common/gsf_fifo.v
rtl/egress/gsf_esched_evq.v
rtl/egress/gsf_esched_pick.v
rtl/egress/gsf_esched_update.v
rtl/egress/gsf_esched_status.v
rtl/egress/gsf_egr_sched.v
dv/checkers/gsf_fifo_chk.sv
dv/checkers/gsf_ram_chk.sv
dv/checkers/gsf_common_binds.sv
dv/checkers/gsf_egr_sched_chk.sv
dv/checkers/gsf_credit_binds.sv
formal/gsf_egr_sched_fv.sv
formal/gsf_egr_sched_fv_tb.sv
