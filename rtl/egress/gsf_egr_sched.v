// ============================================================================
// gsf_egr_sched.v
// Egress credit scheduler: reservation, shaper, grants
// ============================================================================
`include "gsf_defs.vh"

module gsf_egr_sched #(
    parameter NODES      = 16,
    parameter CLASSES    = 4,
    parameter EBUF_CELLS = 1024,
    parameter FLOW_W     = $clog2(NODES * CLASSES)
) (
    input  wire                        clk,
    input  wire                        rst_n,
    output wire                        init_done,
    input  wire                        scrub_en,

    // Configuration
    input  wire                        cfg_enable,
    input  wire [15:0]                 cfg_shaper_rate,
    input  wire [15:0]                 cfg_shaper_burst,
    input  wire [CLASSES*8-1:0]        cfg_class_weight,
    input  wire [15:0]                 cfg_refresh_time,

    // Credit entries from and to the peer controller
    input  wire                        ce_in_valid,
    output wire                        ce_in_ready,
    input  wire [`GSF_CENT_W-1:0]      ce_in,
    output wire                        ce_out_valid,
    input  wire                        ce_out_ready,
    output wire [`GSF_CENT_W-1:0]      ce_out,

    // Accounting events from the resequencer
    input  wire                        acct_valid,
    input  wire [FLOW_W-1:0]           acct_flow,
    input  wire                        acct_lost,
    input  wire                        leave_valid,
    input  wire [FLOW_W-1:0]           leave_flow,

    // Data slots freed by output or discard
    input  wire [1:0]                  space_cells,

    // Status and events
    output wire [`GSF_SLOT_W:0]        unreserved,
    output wire                        ev_grant,
    output wire                        ev_reserve_wait,
    output wire                        ecc_corr,
    output wire                        ecc_uncorr,
    output wire                        ecc_repair
);

  assign init_done = 1'b0;
  assign ce_in_ready = 1'b0;
  assign ce_out_valid = 1'b0;
  assign ce_out = {(`GSF_CENT_W-1 + 1){1'b0}};
  assign unreserved = {(`GSF_SLOT_W + 1){1'b0}};
  assign ev_grant = 1'b0;
  assign ev_reserve_wait = 1'b0;
  assign ecc_corr = 1'b0;
  assign ecc_uncorr = 1'b0;
  assign ecc_repair = 1'b0;

endmodule
