// ============================================================================
// gsf_top_binds.sv
// Checker binds for the top level, flow order and cover points
// ============================================================================

bind gsf_top gsf_top_port_chk #(
    .LINKS(LINKS)
) u_gsf_top_port_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready),
    .s_axis_tdata (s_axis_tdata),
    .s_axis_tkeep (s_axis_tkeep),
    .s_axis_tlast (s_axis_tlast),
    .s_axis_tdest (s_axis_tdest),
    .s_axis_tuser (s_axis_tuser),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tdata (m_axis_tdata),
    .m_axis_tkeep (m_axis_tkeep),
    .m_axis_tlast (m_axis_tlast),
    .m_axis_tid   (m_axis_tid),
    .m_axis_tuser (m_axis_tuser),
    .s_apb_psel   (s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .s_apb_pwrite (s_apb_pwrite),
    .s_apb_paddr  (s_apb_paddr),
    .s_apb_pwdata (s_apb_pwdata),
    .s_apb_pstrb  (s_apb_pstrb),
    .s_apb_prdata (s_apb_prdata),
    .s_apb_pready (s_apb_pready),
    .s_apb_pslverr(s_apb_pslverr),
    .irq          (irq),
    .pcs_tx_data  (pcs_tx_data),
    .pcs_tx_ctl   (pcs_tx_ctl),
    .pcs_tx_ready (pcs_tx_ready)
);

bind gsf_reseq gsf_top_order_chk #(
    .NODES  (NODES),
    .CLASSES(CLASSES),
    .LINKS  (LINKS)
) u_gsf_top_order_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .s_data_valid(s_data_valid),
    .s_data_ready(s_data_ready),
    .s_data_desc (s_data_desc),
    .m_rel_valid (m_rel_valid),
    .m_rel_ready (m_rel_ready),
    .m_rel_desc  (m_rel_desc)
);

// The slot places follow the units' own reset, which is a cycle behind
// rst_n, so a reset of one cycle restarts the count where the units restart
bind gsf_top gsf_top_slots_chk #(
    .LINKS     (LINKS),
    .IBUF_CELLS(IBUF_CELLS),
    .EBUF_CELLS(EBUF_CELLS)
) u_gsf_top_slots_chk (
    .clk                   (clk),
    .rst_n                 (u_egr_sched.rst_n),
    .ingress_init_done     (u_voq_mgr.u_free.init_done),
    .ingress_pop           (u_voq_mgr.u_free.free_pop && u_voq_mgr.u_free.free_valid),
    .ingress_pop_slot      (u_voq_mgr.u_free.free_slot),
    .ingress_push          (u_voq_mgr.u_free.push_go),
    .ingress_push_source   (u_voq_mgr.u_free.push_grant_idx),
    .ingress_push_slot     (u_voq_mgr.u_free.push_slot),
    .ingress_ctrl_take     (u_voq_mgr.u_free.cpool_take),
    .ingress_ctrl_pick     (u_voq_mgr.u_free.cpool_pick),
    .ingress_ctrl_free     (u_voq_mgr.u_free.cpool_free_reg),
    .release_valid         (rel_valid & rel_ready),
    .release_ctrl          (rel_ctrl),
    .release_slot          (rel_slot),
    .ibuf_free             (ibuf_free),
    .ingress_fetch         (u_voq_mgr.u_free.refill_go),
    .ingress_read          (u_voq_mgr.u_free.entry_read),
    .ingress_lost          (u_voq_mgr.u_free.entry_lost),
    .ingress_read_slot     (u_voq_mgr.u_free.ram_rdata),
    .sched_valid           (sched_desc_valid),
    .sched_ready           (sched_desc_ready),
    .sched_desc            (sched_desc),
    .egress_init_done      (u_reasm.u_free.init_done_reg),
    .dslot_req             (dslot_req),
    .dslot_valid           (dslot_valid),
    .dslot                 (dslot),
    .cslot_valid           (cslot_valid),
    .cslot_pop             (cslot_pop),
    .cslot                 (cslot),
    .egress_push           (u_reasm.u_free.push_go),
    .egress_push_source    (u_reasm.u_free.push_index),
    .egress_push_slot      (u_reasm.u_free.ram_wdata),
    .egress_ctrl_return    (u_reasm.u_free.source_valid & u_reasm.u_free.source_ctrl),
    .egress_source_slot    (u_reasm.u_free.source_slot),
    .egress_ctrl_free      (u_reasm.u_free.ctrl_free_reg),
    .ebuf_free             (ebuf_free),
    .out_free_queued       (u_reasm.u_out.u_port.out_free_count),
    .disc_free_queued      (u_reasm.u_out.disc_free_count),
    .egress_fetch          (u_reasm.u_free.fetch_go),
    .egress_read           (u_reasm.u_free.ram_rvalid),
    .egress_lost           (u_reasm.u_free.entry_lost),
    .egress_read_slot      (u_reasm.u_free.ram_rdata),
    .rx_data_valid         (rx_data_valid),
    .rx_data_ready         (rx_data_ready),
    .rx_data_desc          (rx_data_desc),
    .rx_ctrl_valid         (rx_ctrl_valid),
    .rx_ctrl_ready         (rx_ctrl_ready),
    .rx_ctrl_desc          (rx_ctrl_desc),
    .rel_valid             (rel_desc_valid),
    .rel_ready             (rel_desc_ready),
    .rel_desc              (rel_desc),
    .esched_init_done      (esched_init_done),
    .grant_update          (u_egr_sched.s2_valid_reg),
    .grant_held            (u_egr_sched.u_update.held),
    .grant_reserved_after  (u_egr_sched.u_update.new_reserved),
    .grant_accounted_after (u_egr_sched.u_update.new_accounted),
    .accounting_event      (acct_valid),
    .accounting_lost       (acct_lost),
    .grant_accounting      (u_egr_sched.s2_valid_reg && (u_egr_sched.s2_op_reg == 4'd0)),
    .grant_accounting_cells(u_egr_sched.s2_count_reg),
    .ebuf_unreserved       (ebuf_unreserved)
);

bind gsf_top gsf_top_cover_chk u_gsf_top_cover_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .ecc_corr  (ecc_corr),
    .ecc_uncorr(ecc_uncorr),
    .ecc_repair(ecc_repair)
);
