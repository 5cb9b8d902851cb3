// ============================================================================
// gsf_credit_binds.sv
// Checker binds for the egress scheduler and peer controller
// ============================================================================

bind gsf_egr_sched gsf_egr_sched_chk #(
    .EBUF_CELLS(EBUF_CELLS),
    .FLOW_W    (FLOW_W)
) u_gsf_egr_sched_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .init_done      (init_done),
    .ce_in_valid    (ce_in_valid),
    .ce_in_ready    (ce_in_ready),
    .ce_in          (ce_in),
    .ce_out_valid   (ce_out_valid),
    .ce_out_ready   (ce_out_ready),
    .ce_out         (ce_out),
    .acct_valid     (acct_valid),
    .leave_valid    (leave_valid),
    .unreserved     (unreserved),
    .unreserved_wrap(unreserved_wrap),
    .queue_overflow (queue_overflow),
    .reserve_charge (reserve_charge),
    .blocked        (blocked_reg),
    .blocked_flow   (blocked_flow_reg),
    .compute_flow   (s2_flow_reg),
    .grant_push     (out_push),
    .granted_after  (new_granted),
    .reserved_after (new_reserved),
    .left_after     (new_left),
    .grant_op       (s2_op_reg == 4'd5)
);

bind gsf_peer_ctl gsf_peer_ctl_chk #(
    .LINKS (LINKS),
    .FLOW_W(FLOW_W)
) u_gsf_peer_ctl_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_ice_valid  (s_ice_valid),
    .s_ice        (s_ice),
    .s_ece_valid  (s_ece_valid),
    .s_ece        (s_ece),
    .m_ice_valid  (m_ice_valid),
    .m_ice_ready  (m_ice_ready),
    .m_ice        (m_ice),
    .m_ece_valid  (m_ece_valid),
    .m_ece_ready  (m_ece_ready),
    .m_ece        (m_ece),
    .cpool_valid  (cpool_valid),
    .cpool_pop    (cpool_pop),
    .buf_wr_valid (buf_wr_valid),
    .buf_wr_ready (buf_wr_ready),
    .buf_wr_slot  (buf_wr_slot),
    .buf_wr_half  (buf_wr_half),
    .buf_wr_data  (buf_wr_data),
    .m_cell_valid (m_cell_valid),
    .m_cell_ready (m_cell_ready),
    .m_cell_desc  (m_cell_desc),
    .s_ctrl_valid (s_ctrl_valid),
    .s_ctrl_ready (s_ctrl_ready),
    .buf_rd_valid (buf_rd_valid),
    .buf_rd_ready (buf_rd_ready),
    .buf_rd_slot  (buf_rd_slot),
    .buf_rd_half  (buf_rd_half),
    .free_valid   (free_valid),
    .free_ready   (free_ready),
    .free_slot    (free_slot),
    .arm_valid    (arm_valid),
    .arm_ready    (arm_ready),
    .arm_flow     (arm_flow),
    .arm_seq      (arm_seq),
    .nxt_req_valid(nxt_req_valid),
    .nxt_req_ready(nxt_req_ready),
    .nxt_req_flow (nxt_req_flow)
);
