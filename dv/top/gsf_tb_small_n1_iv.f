+incdir+rtl/include
+define+GSF_TB_NODES=1
+define+GSF_TB_NO_BIND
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
rtl/ingress/gsf_seg_write.v
rtl/ingress/gsf_seg.v
rtl/ingress/gsf_voq_free.v
rtl/ingress/gsf_voq_walk.v
rtl/ingress/gsf_voq_link.v
rtl/ingress/gsf_voq_mgr.v
rtl/ingress/gsf_credit_upd.v
rtl/ingress/gsf_credit_src.v
rtl/ingress/gsf_credit_io.v
rtl/ingress/gsf_credit_tbl.v
rtl/ingress/gsf_tx_sched.v
rtl/ingress/gsf_spray.v
rtl/ingress/gsf_ibuf_arb.v
rtl/link/gsf_replay_ram.v
rtl/link/gsf_link_tx_list.v
rtl/link/gsf_link_tx_fetch.v
rtl/link/gsf_link_tx_frame.v
rtl/link/gsf_link_tx.v
rtl/link/gsf_link_rx_store.v
rtl/link/gsf_link_rx_lcw.v
rtl/link/gsf_link_rx.v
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
rtl/egress/gsf_esched_evq.v
rtl/egress/gsf_esched_pick.v
rtl/egress/gsf_esched_update.v
rtl/egress/gsf_esched_status.v
rtl/egress/gsf_egr_sched.v
rtl/egress/gsf_peer_tx.v
rtl/egress/gsf_peer_rx.v
rtl/egress/gsf_peer_source.v
rtl/egress/gsf_peer_owner.v
rtl/egress/gsf_peer_mark.v
rtl/egress/gsf_peer_done.v
rtl/egress/gsf_peer_batch.v
rtl/egress/gsf_peer_route.v
rtl/egress/gsf_peer_ctl_items.v
rtl/egress/gsf_peer_ctl.v
rtl/top/gsf_link_health.v
rtl/top/gsf_regs_counters.v
rtl/top/gsf_regs_config.v
rtl/top/gsf_regs_health.v
rtl/top/gsf_regs_voq.v
rtl/top/gsf_regs.v
rtl/top/gsf_top_links.v
rtl/top/gsf_top.v
rtl/top/gsf_top_small.v
dv/top/gsf_tb_pkg.sv
dv/top/gsf_tb_pcs.sv
dv/top/gsf_tb_fe_port.sv
dv/top/gsf_tb_fe.sv
dv/top/gsf_tb_axis_src.sv
dv/top/gsf_tb_axis_sink.sv
dv/top/gsf_tb_sb.sv
dv/top/gsf_tb_env.sv
dv/top/gsf_tb_top.sv
