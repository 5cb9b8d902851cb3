// ============================================================================
// gsf_reseq.v
// Egress resequencer: per-flow windows and loss timers
// ============================================================================
`include "gsf_defs.vh"

module gsf_reseq #(
    parameter NODES      = 16,
    parameter CLASSES    = 4,
    parameter LINKS      = 4,
    parameter FLOW_W     = $clog2(NODES * CLASSES)
) (
    input  wire                        clk,
    input  wire                        rst_n,
    output wire                        init_done,
    input  wire                        scrub_en,

    // Configuration
    input  wire [15:0]                 cfg_loss_timeout,

    // Data descriptors from the link receivers
    input  wire [LINKS-1:0]            s_data_valid,
    output wire [LINKS-1:0]            s_data_ready,
    input  wire [LINKS*`GSF_EDESC_W-1:0] s_data_desc,

    // In-order release to reassembly
    output wire                        m_rel_valid,
    input  wire                        m_rel_ready,
    output wire [`GSF_RDESC_W-1:0]     m_rel_desc,

    // Slots of dropped cells
    output wire                        free_valid,
    input  wire                        free_ready,
    output wire [`GSF_SLOT_W-1:0]      free_slot,

    // Accounting events, to the egress scheduler
    output wire                        acct_valid,
    output wire [FLOW_W-1:0]           acct_flow,
    output wire                        acct_lost,
    output wire                        leave_valid,
    output wire [FLOW_W-1:0]           leave_flow,

    // Loss timer arming and next-expected query from the peer controller
    input  wire                        arm_valid,
    output wire                        arm_ready,
    input  wire [FLOW_W-1:0]           arm_flow,
    input  wire [`GSF_FSEQ_W-1:0]      arm_seq,
    input  wire                        nxt_req_valid,
    output wire                        nxt_req_ready,
    input  wire [FLOW_W-1:0]           nxt_req_flow,
    output wire                        nxt_rsp_valid,
    output wire [`GSF_FSEQ_W-1:0]      nxt_rsp_seq,
    output wire                        nxt_rsp_idle,

    // Status and events
    output wire                        ev_duplicate,
    output wire                        ev_stale,
    output wire                        ev_beyond,
    output wire                        ev_lost,
    output wire                        ecc_corr,
    output wire                        ecc_uncorr,
    output wire                        ecc_repair
);

  assign init_done = 1'b0;
  assign s_data_ready = {(LINKS-1 + 1){1'b0}};
  assign m_rel_valid = 1'b0;
  assign m_rel_desc = {(`GSF_RDESC_W-1 + 1){1'b0}};
  assign free_valid = 1'b0;
  assign free_slot = {(`GSF_SLOT_W-1 + 1){1'b0}};
  assign acct_valid = 1'b0;
  assign acct_flow = {(FLOW_W-1 + 1){1'b0}};
  assign acct_lost = 1'b0;
  assign leave_valid = 1'b0;
  assign leave_flow = {(FLOW_W-1 + 1){1'b0}};
  assign arm_ready = 1'b0;
  assign nxt_req_ready = 1'b0;
  assign nxt_rsp_valid = 1'b0;
  assign nxt_rsp_seq = {(`GSF_FSEQ_W-1 + 1){1'b0}};
  assign nxt_rsp_idle = 1'b0;
  assign ev_duplicate = 1'b0;
  assign ev_stale = 1'b0;
  assign ev_beyond = 1'b0;
  assign ev_lost = 1'b0;
  assign ecc_corr = 1'b0;
  assign ecc_uncorr = 1'b0;
  assign ecc_repair = 1'b0;

endmodule
