// ============================================================================
// gsf_link_rx.v
// Link receiver: deframing, CRC-16, ACK and NAK
// ============================================================================
`include "gsf_defs.vh"

module gsf_link_rx #(
    parameter LINK_ID    = 0
) (
    input  wire                        clk,
    input  wire                        rst_n,

    // Link state
    input  wire [2:0]                  link_state,
    input  wire [15:0]                 cfg_ack_timer,

    // PCS receive words
    input  wire                        pcs_rx_valid,
    input  wire [31:0]                 pcs_rx_data,
    input  wire                        pcs_rx_ctl,

    // Far-end training state seen in idle words
    output wire [`GSF_IDLE_STATE_W-1:0] peer_train_state,
    output wire [`GSF_NODE_W-1:0]      peer_node_id,
    output wire [`GSF_PLANE_W-1:0]     peer_plane,
    output wire                        rx_activity,

    // Link control received, to the paired transmitter
    output wire                        lcw_rx_valid,
    output wire [`GSF_LSEQ_W-1:0]      lcw_rx_ack,
    output wire                        lcw_rx_nak,
    output wire [`GSF_LSEQ_W-1:0]      lcw_rx_limit,

    // Link control to send, through the paired transmitter
    output wire                        lcw_tx_req,
    output wire [`GSF_LSEQ_W-1:0]      lcw_tx_ack,
    output wire                        lcw_tx_nak,
    output wire [`GSF_LSEQ_W-1:0]      lcw_tx_limit,
    input  wire                        lcw_tx_done,

    // Egress slots, data pool and control pool
    input  wire                        dslot_valid,
    input  wire [`GSF_SLOT_W-1:0]      dslot,
    output wire                        dslot_pop,
    input  wire                        cslot_valid,
    input  wire [`GSF_SLOT_W-1:0]      cslot,
    output wire                        cslot_pop,

    // Egress buffer half writes, 10-cycle deadline
    output wire                        buf_wr_valid,
    input  wire                        buf_wr_ready,
    output wire [`GSF_SLOT_W-1:0]      buf_wr_slot,
    output wire                        buf_wr_half,
    output wire [`GSF_HALF_W-1:0]      buf_wr_data,

    // Slot of a bad cell
    output wire                        ret_valid,
    input  wire                        ret_ready,
    output wire [`GSF_SLOT_W-1:0]      ret_slot,
    output wire                        ret_ctrl,

    // Good cells
    output wire                        m_data_valid,
    input  wire                        m_data_ready,
    output wire [`GSF_EDESC_W-1:0]     m_data_desc,
    output wire                        m_ctrl_valid,
    input  wire                        m_ctrl_ready,
    output wire [`GSF_ECDESC_W-1:0]    m_ctrl_desc,

    // Status and events
    output wire                        ev_cell_rx,
    output wire                        ev_crc_err,
    output wire                        ev_seq_err,
    output wire                        ev_no_slot,
    output wire                        ev_lcw_err
);

  assign peer_train_state = {(`GSF_IDLE_STATE_W-1 + 1){1'b0}};
  assign peer_node_id = {(`GSF_NODE_W-1 + 1){1'b0}};
  assign peer_plane = {(`GSF_PLANE_W-1 + 1){1'b0}};
  assign rx_activity = 1'b0;
  assign lcw_rx_valid = 1'b0;
  assign lcw_rx_ack = {(`GSF_LSEQ_W-1 + 1){1'b0}};
  assign lcw_rx_nak = 1'b0;
  assign lcw_rx_limit = {(`GSF_LSEQ_W-1 + 1){1'b0}};
  assign lcw_tx_req = 1'b0;
  assign lcw_tx_ack = {(`GSF_LSEQ_W-1 + 1){1'b0}};
  assign lcw_tx_nak = 1'b0;
  assign lcw_tx_limit = {(`GSF_LSEQ_W-1 + 1){1'b0}};
  assign dslot_pop = 1'b0;
  assign cslot_pop = 1'b0;
  assign buf_wr_valid = 1'b0;
  assign buf_wr_slot = {(`GSF_SLOT_W-1 + 1){1'b0}};
  assign buf_wr_half = 1'b0;
  assign buf_wr_data = {(`GSF_HALF_W-1 + 1){1'b0}};
  assign ret_valid = 1'b0;
  assign ret_slot = {(`GSF_SLOT_W-1 + 1){1'b0}};
  assign ret_ctrl = 1'b0;
  assign m_data_valid = 1'b0;
  assign m_data_desc = {(`GSF_EDESC_W-1 + 1){1'b0}};
  assign m_ctrl_valid = 1'b0;
  assign m_ctrl_desc = {(`GSF_ECDESC_W-1 + 1){1'b0}};
  assign ev_cell_rx = 1'b0;
  assign ev_crc_err = 1'b0;
  assign ev_seq_err = 1'b0;
  assign ev_no_slot = 1'b0;
  assign ev_lcw_err = 1'b0;

endmodule
