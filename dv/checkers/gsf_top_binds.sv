// ============================================================================
// gsf_top_binds.sv
// Checker binds for the top-level ports and flow order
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
