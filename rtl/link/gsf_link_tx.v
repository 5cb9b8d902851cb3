// ============================================================================
// gsf_link_tx.v
// Link transmitter: framing, CRC-16, go-back-N replay
// ============================================================================
`include "gsf_defs.vh"

module gsf_link_tx #(
    parameter LINK_ID    = 0
) (
    input  wire                        clk,
    input  wire                        rst_n,

    // Link state and identity
    input  wire [2:0]                  link_state,
    input  wire [`GSF_IDLE_STATE_W-1:0] train_state,
    input  wire [`GSF_NODE_W-1:0]      cfg_node_id,
    input  wire [15:0]                 cfg_replay_timeout,

    // Descriptors from the spray unit
    input  wire                        s_desc_valid,
    output wire                        s_desc_ready,
    input  wire [`GSF_IDESC_W-1:0]     s_desc,
    output wire [4:0]                  start_wait,

    // Descriptor handed back when the link fails
    output wire                        m_back_valid,
    input  wire                        m_back_ready,
    output wire [`GSF_IDESC_W-1:0]     m_back_desc,

    // Ingress buffer half reads
    output wire                        buf_rd_valid,
    output wire [`GSF_SLOT_W-1:0]      buf_rd_slot,
    output wire                        buf_rd_half,
    input  wire                        buf_rsp_valid,
    input  wire                        buf_rsp_uncorr,
    input  wire [`GSF_HALF_W-1:0]      buf_rsp_data,

    // Replay RAM port
    output wire                        rp_req,
    output wire                        rp_we,
    output wire [4:0]                  rp_addr,
    output wire [`GSF_IDESC_W:0]       rp_wdata,
    input  wire                        rp_gnt,
    input  wire                        rp_rvalid,
    input  wire [`GSF_IDESC_W:0]       rp_rdata,

    // Link control received by the paired receiver
    input  wire                        lcw_rx_valid,
    input  wire [`GSF_LSEQ_W-1:0]      lcw_rx_ack,
    input  wire                        lcw_rx_nak,
    input  wire [`GSF_LSEQ_W-1:0]      lcw_rx_limit,

    // Link control to send for the paired receiver
    input  wire                        lcw_tx_req,
    input  wire [`GSF_LSEQ_W-1:0]      lcw_tx_ack,
    input  wire                        lcw_tx_nak,
    input  wire [`GSF_LSEQ_W-1:0]      lcw_tx_limit,
    output wire                        lcw_tx_done,

    // Slot release on acknowledgement
    output wire                        rel_valid,
    input  wire                        rel_ready,
    output wire [`GSF_SLOT_W-1:0]      rel_slot,
    output wire                        rel_ctrl,

    // PCS transmit words
    output wire [31:0]                 pcs_tx_data,
    output wire                        pcs_tx_ctl,
    input  wire                        pcs_tx_ready,

    // Status and events
    output wire                        replay_empty,
    output wire                        ev_cell_tx,
    output wire                        ev_replay,
    output wire                        ev_replay_limit,
    output wire                        ev_cell_lost,
    output wire                        ev_underrun
);

  assign s_desc_ready = 1'b0;
  assign start_wait = {(4 + 1){1'b0}};
  assign m_back_valid = 1'b0;
  assign m_back_desc = {(`GSF_IDESC_W-1 + 1){1'b0}};
  assign buf_rd_valid = 1'b0;
  assign buf_rd_slot = {(`GSF_SLOT_W-1 + 1){1'b0}};
  assign buf_rd_half = 1'b0;
  assign rp_req = 1'b0;
  assign rp_we = 1'b0;
  assign rp_addr = {(4 + 1){1'b0}};
  assign rp_wdata = {(`GSF_IDESC_W + 1){1'b0}};
  assign lcw_tx_done = 1'b0;
  assign rel_valid = 1'b0;
  assign rel_slot = {(`GSF_SLOT_W-1 + 1){1'b0}};
  assign rel_ctrl = 1'b0;
  assign pcs_tx_data = {(31 + 1){1'b0}};
  assign pcs_tx_ctl = 1'b0;
  assign replay_empty = 1'b0;
  assign ev_cell_tx = 1'b0;
  assign ev_replay = 1'b0;
  assign ev_replay_limit = 1'b0;
  assign ev_cell_lost = 1'b0;
  assign ev_underrun = 1'b0;

endmodule
