+incdir+rtl/include
+incdir+dv/top
+define+GSF_TB_NODES=1
+define+GSF_TB_LARGE
-f rtl/gsf_large.f
dv/checkers/gsf_credit_tbl_chk.sv
dv/checkers/gsf_ebuf_arb_chk.sv
dv/checkers/gsf_egr_sched_chk.sv
dv/checkers/gsf_fifo_chk.sv
dv/checkers/gsf_ibuf_arb_chk.sv
dv/checkers/gsf_link_rx_chk.sv
dv/checkers/gsf_link_tx_chk.sv
dv/checkers/gsf_replay_ram_chk.sv
dv/checkers/gsf_peer_ctl_chk.sv
dv/checkers/gsf_ram_chk.sv
dv/checkers/gsf_reasm_chk.sv
dv/checkers/gsf_regs_chk.sv
dv/checkers/gsf_reseq_chk.sv
dv/checkers/gsf_seg_chk.sv
dv/checkers/gsf_spray_chk.sv
dv/checkers/gsf_top_order_chk.sv
dv/checkers/gsf_top_port_chk.sv
dv/checkers/gsf_top_slots_chk.sv
dv/checkers/gsf_top_cover_chk.sv
dv/checkers/gsf_tx_sched_chk.sv
dv/checkers/gsf_voq_mgr_chk.sv
dv/checkers/gsf_common_binds.sv
dv/checkers/gsf_credit_binds.sv
dv/checkers/gsf_egress_binds.sv
dv/checkers/gsf_isched_binds.sv
dv/checkers/gsf_istore_binds.sv
dv/checkers/gsf_link_binds.sv
dv/checkers/gsf_regs_binds.sv
dv/checkers/gsf_top_binds.sv
dv/top/gsf_tb_pkg.sv
dv/top/gsf_tb_pcs.sv
dv/top/gsf_tb_fe_port.sv
dv/top/gsf_tb_fe.sv
dv/top/gsf_tb_axis_src.sv
dv/top/gsf_tb_axis_sink.sv
dv/top/gsf_tb_sb.sv
dv/top/gsf_tb_env.sv
dv/top/gsf_tb_top.sv
