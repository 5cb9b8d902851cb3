// ============================================================================
// gsf_egr_sched_chk.sv
// Bound checker for the egress credit scheduler
// ============================================================================
`include "gsf_defs.vh"

module gsf_egr_sched_chk #(
    parameter EBUF_CELLS = 1024,
    parameter FLOW_W     = 6
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   init_done,
    input logic                   ce_in_valid,
    input logic                   ce_in_ready,
    input logic [`GSF_CENT_W-1:0] ce_in,
    input logic                   ce_out_valid,
    input logic                   ce_out_ready,
    input logic [`GSF_CENT_W-1:0] ce_out,
    input logic                   acct_valid,
    input logic                   leave_valid,
    input logic [  `GSF_SLOT_W:0] unreserved,
    input logic                   unreserved_wrap,
    input logic                   queue_overflow,
    input logic                   reserve_charge,
    input logic                   blocked,
    input logic [     FLOW_W-1:0] blocked_flow,
    input logic [     FLOW_W-1:0] compute_flow,
    input logic                   grant_push,
    input logic [           14:0] granted_after,
    input logic [           14:0] reserved_after,
    input logic [           14:0] left_after,
    input logic                   grant_op,
    input logic                   block_ahead,
    input logic [     FLOW_W-1:0] block_ahead_flow
);

  localparam integer DATA_CELLS = EBUF_CELLS - `GSF_CTRL_SLOTS;

  function automatic logic newer(input logic [14:0] a, input logic [14:0] b);
    logic [14:0] diff;
    diff = a - b;
    return (diff != 15'd0) && !diff[14];
  endfunction

  // ----------------------------------------------------------------------------
  // Handshakes
  // ----------------------------------------------------------------------------
  ce_in_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      ce_in_valid
  ) && (!ce_in_valid || !$isunknown(
      ce_in
  )))
  else $error("gsf_egr_sched_chk: ce_in X");

  ce_in_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(ce_in_ready))
  else $error("gsf_egr_sched_chk: ce_in_ready X");

  ce_in_no_ready_before_init :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> !ce_in_ready)
  else $error("gsf_egr_sched_chk: ce_in accepted before init_done");

  ce_out_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      ce_out_valid
  ) && (!ce_out_valid || !$isunknown(
      ce_out
  )))
  else $error("gsf_egr_sched_chk: ce_out X");

  ce_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n) ce_out_valid && !ce_out_ready |=> ce_out_valid && $stable(
      ce_out
  ))
  else $error("gsf_egr_sched_chk: ce_out changed before ready");

  ce_out_is_grant :
  assert property (@(posedge clk) disable iff (!rst_n) ce_out_valid |-> ce_out[`GSF_CE_TYPE] == `GSF_ET_GRANT)
  else $error("gsf_egr_sched_chk: ce_out entry is not a grant");

  events_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({acct_valid, leave_valid}))
  else $error("gsf_egr_sched_chk: accounting pulse X");

  // ----------------------------------------------------------------------------
  // Free space accounting
  // ----------------------------------------------------------------------------
  unreserved_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) unreserved <= DATA_CELLS)
  else $error("gsf_egr_sched_chk: unreserved %0d outside 0..%0d", unreserved, DATA_CELLS);

  unreserved_never_negative :
  assert property (@(posedge clk) disable iff (!rst_n) !unreserved_wrap)
  else $error("gsf_egr_sched_chk: unreserved wrapped");

  no_queue_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !queue_overflow)
  else $error("gsf_egr_sched_chk: accounting event lost");

  // ----------------------------------------------------------------------------
  // Reservation order and grant limits
  // ----------------------------------------------------------------------------
  held_reservation_first :
  assert property (@(posedge clk) disable iff (!rst_n) reserve_charge && blocked |-> compute_flow == blocked_flow)
  else $error("gsf_egr_sched_chk: reservation passed the held request");

  // A reservation blocked in S3 is not yet in blocked, and it holds back the
  // others all the same
  held_reservation_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
      reserve_charge && block_ahead |-> compute_flow == block_ahead_flow)
  else $error("gsf_egr_sched_chk: reservation passed a request blocked one stage ahead");

  grant_within_reservation :
  assert property (@(posedge clk) disable iff (!rst_n) grant_push && grant_op |-> !newer(
      granted_after, reserved_after
  ))
  else $error("gsf_egr_sched_chk: grant beyond the reservation");

  grant_within_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_push && grant_op |-> 15'(granted_after - left_after) <= `GSF_WINDOW)
  else $error("gsf_egr_sched_chk: grant span beyond the window");

endmodule
