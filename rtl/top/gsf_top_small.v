// ============================================================================
// gsf_top_small.v
// Small build: 16 nodes, 4 classes, 4 links
// ============================================================================
`include "gsf_defs.vh"

module gsf_top_small (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        s_axis_tvalid,
    output wire                        s_axis_tready,
    input  wire [63:0]                 s_axis_tdata,
    input  wire [7:0]                  s_axis_tkeep,
    input  wire                        s_axis_tlast,
    input  wire [`GSF_NODE_W-1:0]      s_axis_tdest,
    input  wire [`GSF_CLASS_W-1:0]     s_axis_tuser,
    output wire                        m_axis_tvalid,
    input  wire                        m_axis_tready,
    output wire [63:0]                 m_axis_tdata,
    output wire [7:0]                  m_axis_tkeep,
    output wire                        m_axis_tlast,
    output wire [`GSF_NODE_W-1:0]      m_axis_tid,
    output wire [`GSF_CLASS_W-1:0]     m_axis_tuser,
    input  wire                        s_apb_psel,
    input  wire                        s_apb_penable,
    input  wire                        s_apb_pwrite,
    input  wire [11:0]                 s_apb_paddr,
    input  wire [31:0]                 s_apb_pwdata,
    input  wire [3:0]                  s_apb_pstrb,
    input  wire [2:0]                  s_apb_pprot,
    output wire [31:0]                 s_apb_prdata,
    output wire                        s_apb_pready,
    output wire                        s_apb_pslverr,
    output wire                        irq,
    output wire [4*32-1:0]             pcs_tx_data,
    output wire [3:0]                  pcs_tx_ctl,
    input  wire [3:0]                  pcs_tx_ready,
    input  wire [4*32-1:0]             pcs_rx_data,
    input  wire [3:0]                  pcs_rx_ctl,
    input  wire [3:0]                  pcs_rx_valid,
    input  wire [3:0]                  pcs_lane_up
);

  gsf_top #(
      .NODES      (16),
      .CLASSES    (4),
      .LINKS      (4),
      .IBUF_CELLS (1024),
      .EBUF_CELLS (1024)
  ) u_top (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axis_tvalid (s_axis_tvalid),
      .s_axis_tready (s_axis_tready),
      .s_axis_tdata  (s_axis_tdata),
      .s_axis_tkeep  (s_axis_tkeep),
      .s_axis_tlast  (s_axis_tlast),
      .s_axis_tdest  (s_axis_tdest),
      .s_axis_tuser  (s_axis_tuser),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (m_axis_tready),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tkeep  (m_axis_tkeep),
      .m_axis_tlast  (m_axis_tlast),
      .m_axis_tid    (m_axis_tid),
      .m_axis_tuser  (m_axis_tuser),
      .s_apb_psel    (s_apb_psel),
      .s_apb_penable (s_apb_penable),
      .s_apb_pwrite  (s_apb_pwrite),
      .s_apb_paddr   (s_apb_paddr),
      .s_apb_pwdata  (s_apb_pwdata),
      .s_apb_pstrb   (s_apb_pstrb),
      .s_apb_pprot   (s_apb_pprot),
      .s_apb_prdata  (s_apb_prdata),
      .s_apb_pready  (s_apb_pready),
      .s_apb_pslverr (s_apb_pslverr),
      .irq           (irq),
      .pcs_tx_data   (pcs_tx_data),
      .pcs_tx_ctl    (pcs_tx_ctl),
      .pcs_tx_ready  (pcs_tx_ready),
      .pcs_rx_data   (pcs_rx_data),
      .pcs_rx_ctl    (pcs_rx_ctl),
      .pcs_rx_valid  (pcs_rx_valid),
      .pcs_lane_up   (pcs_lane_up)
  );

endmodule
