// ============================================================================
// gsf_egress_binds.sv
// Checker binds for the egress data path
// ============================================================================

bind gsf_reseq gsf_reseq_chk #(
    .FLOWS       (NODES * CLASSES),
    .LINKS       (LINKS),
    .FLOW_W      (FLOW_W),
    .WINDOW_CLEAR(WINDOW_CLEAR)
) u_gsf_reseq_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .init_done       (init_done),
    .s_data_valid    (s_data_valid),
    .s_data_ready    (s_data_ready),
    .m_rel_valid     (m_rel_valid),
    .m_rel_ready     (m_rel_ready),
    .m_rel_desc      (m_rel_desc),
    .free_valid      (free_valid),
    .free_ready      (free_ready),
    .free_slot       (free_slot),
    .acct_valid      (acct_valid),
    .leave_valid     (leave_valid),
    .arm_valid       (arm_valid),
    .arm_ready       (arm_ready),
    .nxt_req_valid   (nxt_req_valid),
    .nxt_req_ready   (nxt_req_ready),
    .nxt_rsp_valid   (nxt_rsp_valid),
    .seta_valid      (seta_valid),
    .seta_ready      (seta_ready),
    .seta_update     (s3_valid_reg && s3_seta_reg),
    .seta_flow_idle  ((s3_map == '0) && !s3_armed),
    .ev_duplicate    (ev_duplicate),
    .ev_stale        (ev_stale),
    .ev_beyond       (ev_beyond),
    .ev_lost         (ev_lost),
    .stage_acct      (s4_acct),
    .release_declared(rel_declared),
    .timer_count     (tm_count_reg),
    .timer_head      (tm_head_valid_reg),
    .timer_fetch     (tm_fetch_reg),
    .ecc_corr        (ecc_corr),
    .ecc_uncorr      (ecc_uncorr),
    .ecc_repair      (ecc_repair)
);

bind gsf_ebuf_arb gsf_ebuf_arb_chk #(
    .LINKS  (LINKS),
    .READERS(4)
) u_gsf_ebuf_arb_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .rx_wr_valid  (rx_wr_valid),
    .rx_wr_ready  (rx_wr_ready),
    .rx_wr_slot   (rx_wr_slot),
    .rx_wr_half   (rx_wr_half),
    .rd_valid     ({pc_rd_valid, out_rd_valid, crc_rd_valid}),
    .rd_ready     ({pc_rd_ready, out_rd_ready, crc_rd_ready}),
    .rd_half      ({pc_rd_half, out_rd_half, 1'b1, 1'b0}),
    .rd_slot      ({pc_rd_slot, out_rd_slot, crc_rd_slot}),
    .rsp_valid    ({pc_rsp_valid, out_rsp_valid, crc_rsp_valid}),
    .ev_write_late(ev_write_late)
);

bind gsf_reasm gsf_reasm_chk #(
    .LINKS     (LINKS),
    .EBUF_CELLS(EBUF_CELLS)
) u_gsf_reasm_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .init_done    (init_done),
    .s_rel_valid  (s_rel_valid),
    .s_rel_ready  (s_rel_ready),
    .drop_valid   (drop_valid),
    .drop_ready   (drop_ready),
    .crc_rd_valid (crc_rd_valid),
    .crc_rd_ready (crc_rd_ready),
    .crc_rd_slot  (crc_rd_slot),
    .out_rd_valid (out_rd_valid),
    .out_rd_ready (out_rd_ready),
    .out_rd_slot  (out_rd_slot),
    .out_rd_half  (out_rd_half),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tdata (m_axis_tdata),
    .m_axis_tkeep (m_axis_tkeep),
    .m_axis_tlast (m_axis_tlast),
    .m_axis_tid   (m_axis_tid),
    .m_axis_tuser (m_axis_tuser),
    .dslot_valid  (dslot_valid),
    .dslot_pop    (dslot_pop),
    .cslot_valid  (cslot_valid),
    .cslot_pop    (cslot_pop),
    .dslot        (dslot),
    .cslot        (cslot),
    .space_cells  (space_cells),
    .free_count   (free_count),
    .ev_pkt_out   (ev_pkt_out),
    .ev_crc_bad   (ev_crc_bad),
    .ev_incomplete(ev_incomplete),
    .ev_headless  (ev_headless),
    .list_count   (u_out.list_count_reg),
    .queue_valid  (u_out.queue_valid_reg),
    .link_rd_req  (u_out.link_rd_req),
    .link_rd_slot (u_out.link_rd_slot),
    .link_wr_req  (u_out.link_wr_req),
    .link_wr_slot (u_out.link_wr_slot),
    .splice_push  (u_upd.splice_go_reg),
    .splice_full  (u_upd.splice_full),
    .disc_push    (u_upd.disc_go_reg),
    .disc_full    (u_upd.disc_full)
);
