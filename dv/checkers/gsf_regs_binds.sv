// ============================================================================
// gsf_regs_binds.sv
// Checker binds for the register file
// ============================================================================

bind gsf_regs gsf_regs_chk #(
    .LINKS (LINKS),
    .VOQ_W (VOQ_W),
    .COUNT (COUNT),
    .PEND_W(8)
) u_gsf_regs_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .unit_rst_n     (unit_rst_n),
    .s_apb_psel     (s_apb_psel),
    .s_apb_penable  (s_apb_penable),
    .s_apb_pwrite   (s_apb_pwrite),
    .s_apb_paddr    (s_apb_paddr),
    .s_apb_prdata   (s_apb_prdata),
    .s_apb_pready   (s_apb_pready),
    .s_apb_pslverr  (s_apb_pslverr),
    .irq            (irq),
    .cfg_enable     (cfg_enable),
    .cfg_enable_next(cfg_enable_next),
    .flush_valid    (flush_valid),
    .flush_ready    (flush_ready),
    .flush_voq      (flush_voq),
    .ind_req_valid  (ind_req_valid),
    .ind_req_ready  (ind_req_ready),
    .ind_req_write  (ind_req_write),
    .ind_req_voq    (ind_req_voq),
    .ind_req_wdata  (ind_req_wdata),
    .ind_rsp_valid  (ind_rsp_valid),
    .init_done      (init_seen_reg),
    .link_state     (link_state),
    .link_admit     (link_admit),
    .local_mask     (local_mask[LINKS-1:0]),
    .resync_all     (resync_all),
    .voq_state      (u_voq.voq_state_reg),
    .int_status     (int_status_reg),
    .int_enable     (int_enable),
    .pend           (u_counters.pend_reg),
    .cnt_rd_go      (cnt_rd_go),
    .cnt_clr_go     (cnt_clr_go)
);
