// ============================================================================
// gsf_isched_binds.sv
// Checker binds for credit table, scheduler and spray
// ============================================================================

bind gsf_credit_tbl gsf_credit_tbl_chk #(
    .NODES    (NODES),
    .CLASSES  (CLASSES),
    .VOQ_W    (VOQ_W),
    .EVQ_DEPTH(EVQ_DEPTH),
    .RSP_DEPTH(RSP_DEPTH),
    .CUR_W    (CUR_W)
) u_gsf_credit_tbl_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .init_done       (init_done),
    .pkt_valid       (pkt_valid),
    .flush_done_valid(flush_done_valid),
    .cdq_valid       (cdq_valid),
    .cdq_rsp_valid   (cdq_rsp_valid),
    .cur_req_valid   (cur_req_valid),
    .cur_req_ready   (cur_req_ready),
    .cur_req_payload ({cur_req_write, cur_req_slot, cur_req_next}),
    .cur_rsp_valid   (cur_rsp_valid),
    .ce_out_valid    (ce_out_valid),
    .ce_out_ready    (ce_out_ready),
    .ce_out          (ce_out),
    .ce_in_valid     (ce_in_valid),
    .ce_in_ready     (ce_in_ready),
    .ce_in           (ce_in),
    .bal_valid       (bal_valid),
    .bal_clr_valid   (bal_clr_valid),
    .evq_count       (4'(u_src.evq_count_reg)),
    .reads_out       (3'(u_io.reads_out_reg)),
    .s2_valid        (s2_valid_reg),
    .s2_op           (s2_op_reg),
    .s2_balance      (bal_before),
    .s3_valid        (s3_valid_reg),
    .s3_cur          (s3_cur_reg)
);

bind gsf_tx_sched gsf_tx_sched_chk #(
    .NODES    (NODES),
    .CLASSES  (CLASSES),
    .VOQ_W    (VOQ_W),
    .OUT_DEPTH(OUT_DEPTH)
) u_gsf_tx_sched_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .cfg_enable      (cfg_enable),
    .dest_blocked    (dest_blocked),
    .deq_valid       (deq_valid),
    .deq_voq         (deq_voq),
    .cdq_valid       (cdq_valid),
    .cdq_voq         (cdq_voq),
    .deq_cnt_valid   (deq_cnt_valid),
    .deq_rsp_valid   (deq_rsp_valid),
    .cdq_rsp_valid   (cdq_rsp_valid),
    .m_desc_valid    (m_desc_valid),
    .m_desc_ready    (m_desc_ready),
    .m_desc          (m_desc),
    .cells_bits      (cells_reg),
    .bal_bits        (bal_reg),
    .allocated       (3'(alloc_reg)),
    .visit_found     (visit_valid),
    .visit_class     (visit_class),
    .visit_held      (visit_valid_reg),
    .visit_class_held(visit_class_reg),
    .quantum_bits    (quantum_reg),
    .borrowed_bits   (borrowed_reg),
    .may_borrow_held (may_borrow_reg)
);

bind gsf_spray gsf_spray_chk #(
    .NODES(NODES),
    .LINKS(LINKS)
) u_gsf_spray_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .link_admit   (link_admit),
    .peer_mask    (peer_mask),
    .s_data_valid (s_data_valid),
    .s_data_ready (s_data_ready),
    .s_data_desc  (s_data_desc),
    .s_ctrl_valid (s_ctrl_valid),
    .s_ctrl_ready (s_ctrl_ready),
    .s_ctrl_desc  (s_ctrl_desc),
    .s_back_valid (s_back_valid),
    .s_back_ready (s_back_ready),
    .s_back_desc  (s_back_desc),
    .m_tx_valid   (m_tx_valid),
    .m_tx_ready   (m_tx_ready),
    .m_tx_desc    (m_tx_desc),
    .m_free_valid (m_free_valid),
    .m_free_ready (m_free_ready),
    .m_free_slot  (m_free_slot),
    .m_free_ctrl  (m_free_ctrl),
    .tx_start_wait(tx_start_wait),
    .out_desc     (out_desc_reg),
    .out_valid    (out_valid_reg),
    .data_held    (data_skid_valid_reg),
    .data_held_desc(data_skid_desc_reg),
    .ctrl_waiting (ctrl_valid),
    .back_waiting (back_valid)
);
