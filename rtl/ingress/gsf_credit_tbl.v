// ============================================================================
// gsf_credit_tbl.v
// Per-VOQ request cursor, demand and credit balance
// ============================================================================
`include "gsf_defs.vh"

module gsf_credit_tbl #(
    parameter NODES      = 16,
    parameter CLASSES    = 4,
    parameter VOQ_W      = $clog2(NODES * CLASSES)
) (
    input  wire                        clk,
    input  wire                        rst_n,
    output wire                        init_done,
    input  wire                        scrub_en,

    // Configuration
    input  wire [15:0]                 cfg_age_time,
    input  wire [15:0]                 cfg_refresh_time,

    // Packet queued, from the VOQ manager
    input  wire                        pkt_valid,
    input  wire [VOQ_W-1:0]            pkt_voq,
    input  wire [`GSF_SLOT_W-1:0]      pkt_first,
    input  wire [7:0]                  pkt_cells,

    // Request cursor access to first-cell entries
    output wire                        cur_req_valid,
    input  wire                        cur_req_ready,
    output wire                        cur_req_write,
    output wire [`GSF_SLOT_W-1:0]      cur_req_slot,
    output wire [`GSF_SLOT_W-1:0]      cur_req_next,
    input  wire                        cur_rsp_valid,
    input  wire [7:0]                  cur_rsp_cells,
    input  wire [`GSF_SLOT_W-1:0]      cur_rsp_next,

    // Flush completion from the VOQ manager
    input  wire                        flush_done_valid,
    input  wire [VOQ_W-1:0]            flush_done_voq,
    input  wire [15:0]                 flush_done_cells,

    // Dequeue: one cell of balance and the next flow sequence
    input  wire                        cdq_valid,
    input  wire [VOQ_W-1:0]            cdq_voq,
    output wire                        cdq_rsp_valid,
    output wire [VOQ_W-1:0]            cdq_rsp_voq,
    output wire [`GSF_FSEQ_W-1:0]      cdq_rsp_fseq,
    output wire                        cdq_rsp_more,

    // Balance became positive
    output wire                        bal_valid,
    output wire [VOQ_W-1:0]            bal_voq,

    // Credit entries to and from the peer controller
    output wire                        ce_out_valid,
    input  wire                        ce_out_ready,
    output wire [`GSF_CENT_W-1:0]      ce_out,
    input  wire                        ce_in_valid,
    output wire                        ce_in_ready,
    input  wire [`GSF_CENT_W-1:0]      ce_in,

    // Destinations frozen by resync
    output wire [NODES-1:0]            dest_frozen,

    // Status and events
    output wire                        ev_request,
    output wire                        ev_return,
    output wire                        ev_grant_late,
    output wire                        ecc_corr,
    output wire                        ecc_uncorr,
    output wire                        ecc_repair
);

  assign init_done = 1'b0;
  assign cur_req_valid = 1'b0;
  assign cur_req_write = 1'b0;
  assign cur_req_slot = {(`GSF_SLOT_W-1 + 1){1'b0}};
  assign cur_req_next = {(`GSF_SLOT_W-1 + 1){1'b0}};
  assign cdq_rsp_valid = 1'b0;
  assign cdq_rsp_voq = {(VOQ_W-1 + 1){1'b0}};
  assign cdq_rsp_fseq = {(`GSF_FSEQ_W-1 + 1){1'b0}};
  assign cdq_rsp_more = 1'b0;
  assign bal_valid = 1'b0;
  assign bal_voq = {(VOQ_W-1 + 1){1'b0}};
  assign ce_out_valid = 1'b0;
  assign ce_out = {(`GSF_CENT_W-1 + 1){1'b0}};
  assign ce_in_ready = 1'b0;
  assign dest_frozen = {(NODES-1 + 1){1'b0}};
  assign ev_request = 1'b0;
  assign ev_return = 1'b0;
  assign ev_grant_late = 1'b0;
  assign ecc_corr = 1'b0;
  assign ecc_uncorr = 1'b0;
  assign ecc_repair = 1'b0;

endmodule
