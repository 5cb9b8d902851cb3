// ============================================================================
// gsf_peer_ctl.v
// Control cells, per-peer epochs and resync
// ============================================================================
`include "gsf_defs.vh"

module gsf_peer_ctl #(
    parameter NODES      = 16,
    parameter CLASSES    = 4,
    parameter LINKS      = 4,
    parameter FLOW_W     = $clog2(NODES * CLASSES)
) (
    input  wire                        clk,
    input  wire                        rst_n,

    // Configuration
    input  wire                        cfg_enable,
    input  wire [`GSF_NODE_W-1:0]      cfg_node_id,
    input  wire [NODES-1:0]            cfg_peer_present,
    input  wire [15:0]                 cfg_resync_timer,
    input  wire [7:0]                  cfg_ctrl_gap,
    input  wire [`GSF_MASK_W-1:0]      local_mask,
    input  wire                        resync_all,

    // Ingress credit entries (requests and returns out, grants in)
    input  wire                        s_ice_valid,
    output wire                        s_ice_ready,
    input  wire [`GSF_CENT_W-1:0]      s_ice,
    output wire                        m_ice_valid,
    input  wire                        m_ice_ready,
    output wire [`GSF_CENT_W-1:0]      m_ice,

    // Egress credit entries (grants out, requests and returns in)
    input  wire                        s_ece_valid,
    output wire                        s_ece_ready,
    input  wire [`GSF_CENT_W-1:0]      s_ece,
    output wire                        m_ece_valid,
    input  wire                        m_ece_ready,
    output wire [`GSF_CENT_W-1:0]      m_ece,

    // Control cell composition
    input  wire                        cpool_valid,
    input  wire [`GSF_SLOT_W-1:0]      cpool_slot,
    output wire                        cpool_pop,
    output wire                        buf_wr_valid,
    input  wire                        buf_wr_ready,
    output wire [`GSF_SLOT_W-1:0]      buf_wr_slot,
    output wire                        buf_wr_half,
    output wire [`GSF_HALF_W-1:0]      buf_wr_data,
    output wire                        m_cell_valid,
    input  wire                        m_cell_ready,
    output wire [`GSF_IDESC_W-1:0]     m_cell_desc,

    // Received control cells
    input  wire [LINKS-1:0]            s_ctrl_valid,
    output wire [LINKS-1:0]            s_ctrl_ready,
    input  wire [LINKS*`GSF_ECDESC_W-1:0] s_ctrl_desc,
    output wire                        buf_rd_valid,
    input  wire                        buf_rd_ready,
    output wire [`GSF_SLOT_W-1:0]      buf_rd_slot,
    output wire                        buf_rd_half,
    input  wire                        buf_rsp_valid,
    input  wire                        buf_rsp_uncorr,
    input  wire [`GSF_HALF_W-1:0]      buf_rsp_data,
    output wire                        free_valid,
    input  wire                        free_ready,
    output wire [`GSF_SLOT_W-1:0]      free_slot,

    // Loss timer arming and next-expected query at the resequencer
    output wire                        arm_valid,
    input  wire                        arm_ready,
    output wire [FLOW_W-1:0]           arm_flow,
    output wire [`GSF_FSEQ_W-1:0]      arm_seq,
    output wire                        nxt_req_valid,
    input  wire                        nxt_req_ready,
    output wire [FLOW_W-1:0]           nxt_req_flow,
    input  wire                        nxt_rsp_valid,
    input  wire [`GSF_FSEQ_W-1:0]      nxt_rsp_seq,
    input  wire                        nxt_rsp_idle,

    // Reachable planes per peer, mask acknowledgement
    output wire [NODES*`GSF_MASK_W-1:0] peer_mask,
    output wire                        mask_acked,

    // Status and events
    output wire [NODES-1:0]            peer_resync,
    output wire                        ev_ctrl_tx,
    output wire                        ev_ctrl_rx,
    output wire                        ev_stale_epoch,
    output wire                        ev_resync,
    output wire                        ev_ctrl_drop
);

  assign s_ice_ready = 1'b0;
  assign m_ice_valid = 1'b0;
  assign m_ice = {(`GSF_CENT_W-1 + 1){1'b0}};
  assign s_ece_ready = 1'b0;
  assign m_ece_valid = 1'b0;
  assign m_ece = {(`GSF_CENT_W-1 + 1){1'b0}};
  assign cpool_pop = 1'b0;
  assign buf_wr_valid = 1'b0;
  assign buf_wr_slot = {(`GSF_SLOT_W-1 + 1){1'b0}};
  assign buf_wr_half = 1'b0;
  assign buf_wr_data = {(`GSF_HALF_W-1 + 1){1'b0}};
  assign m_cell_valid = 1'b0;
  assign m_cell_desc = {(`GSF_IDESC_W-1 + 1){1'b0}};
  assign s_ctrl_ready = {(LINKS-1 + 1){1'b0}};
  assign buf_rd_valid = 1'b0;
  assign buf_rd_slot = {(`GSF_SLOT_W-1 + 1){1'b0}};
  assign buf_rd_half = 1'b0;
  assign free_valid = 1'b0;
  assign free_slot = {(`GSF_SLOT_W-1 + 1){1'b0}};
  assign arm_valid = 1'b0;
  assign arm_flow = {(FLOW_W-1 + 1){1'b0}};
  assign arm_seq = {(`GSF_FSEQ_W-1 + 1){1'b0}};
  assign nxt_req_valid = 1'b0;
  assign nxt_req_flow = {(FLOW_W-1 + 1){1'b0}};
  assign peer_mask = {(NODES*`GSF_MASK_W-1 + 1){1'b0}};
  assign mask_acked = 1'b0;
  assign peer_resync = {(NODES-1 + 1){1'b0}};
  assign ev_ctrl_tx = 1'b0;
  assign ev_ctrl_rx = 1'b0;
  assign ev_stale_epoch = 1'b0;
  assign ev_resync = 1'b0;
  assign ev_ctrl_drop = 1'b0;

endmodule
