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
rtl/egress/gsf_esched_evq.v
rtl/egress/gsf_esched_pick.v
rtl/egress/gsf_esched_update.v
rtl/egress/gsf_esched_status.v
rtl/egress/gsf_egr_sched.v
rtl/egress/gsf_peer_tx.v
rtl/egress/gsf_peer_source.v
rtl/egress/gsf_peer_owner.v
rtl/egress/gsf_peer_mark.v
rtl/egress/gsf_peer_done.v
rtl/egress/gsf_peer_batch.v
rtl/egress/gsf_peer_route.v
rtl/egress/gsf_peer_rx.v
rtl/egress/gsf_peer_ctl_items.v
rtl/egress/gsf_peer_ctl.v
dv/checkers/gsf_fifo_chk.sv
dv/checkers/gsf_ram_chk.sv
dv/checkers/gsf_common_binds.sv
dv/checkers/gsf_egr_sched_chk.sv
dv/checkers/gsf_peer_ctl_chk.sv
dv/checkers/gsf_credit_binds.sv
dv/unit/egr_sched/tb_egr_sched.sv
