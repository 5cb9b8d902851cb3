// ============================================================================
// gsf_egr_sched_chk.sv
// Bound checker for the egress credit scheduler
// ============================================================================
`include "gsf_defs.vh"

module gsf_egr_sched_chk #(
    parameter NODES      = 16,
    parameter CLASSES    = 4,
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
    input logic [     FLOW_W-1:0] acct_flow,
    input logic                   acct_lost,
    input logic                   leave_valid,
    input logic [     FLOW_W-1:0] leave_flow,
    input logic                   leave_ready,
    input logic [  `GSF_SLOT_W:0] unreserved,
    input logic                   unreserved_wrap,
    input logic                   queue_overflow,
    input logic                   reserve_charge,
    input logic [           14:0] reserve_cells,
    input logic [           15:0] reserve_space,
    input logic                   blocked,
    input logic [     FLOW_W-1:0] blocked_flow,
    input logic [     FLOW_W-1:0] compute_flow,
    input logic                   grant_push,
    input logic [           14:0] granted_after,
    input logic [           14:0] reserved_after,
    input logic [           14:0] left_after,
    input logic                   grant_op,
    input logic                   block_ahead,
    input logic [     FLOW_W-1:0] block_ahead_flow,
    input logic                   write_valid,
    input logic [     FLOW_W-1:0] write_flow,
    input logic [           14:0] write_demand,
    input logic [           14:0] write_reserved,
    input logic [           14:0] write_granted,
    input logic [           14:0] write_left,
    input logic                   write_frozen
);

  localparam integer DATA_CELLS = EBUF_CELLS - `GSF_CTRL_SLOTS;
  localparam integer FLOWS = NODES * CLASSES;
  localparam integer CLASS_IW = (CLASSES > 1) ? $clog2(CLASSES) : 1;
  localparam integer NODE_IW = (NODES > 1) ? $clog2(NODES) : 1;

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
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {acct_valid, leave_valid, leave_ready}
  ))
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

  // The last two unreserved slots are kept for free entries lost in both
  // copies and for cells past their reservation
  reservation_keeps_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      reserve_charge |-> 16'(reserve_cells) + 16'd2 <= reserve_space)
  else $error("gsf_egr_sched_chk: reservation of %0d cells left less than 2 of %0d unreserved",
              reserve_cells, reserve_space);

  no_queue_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !queue_overflow)
  else $error("gsf_egr_sched_chk: accounting event lost");

  // The loss is counted in the leave entry of its flow
  lost_with_leave :
  assert property (@(posedge clk) disable iff (!rst_n)
      acct_valid && acct_lost |-> leave_valid && (leave_flow == acct_flow))
  else $error("gsf_egr_sched_chk: declared loss without the leave of its flow");

  leave_after_ready :
  assert property (@(posedge clk) disable iff (!rst_n) leave_valid |-> $past(leave_ready))
  else $error("gsf_egr_sched_chk: leave pulse decided while leave_ready was low");

  events_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> !acct_valid && !leave_valid)
  else $error("gsf_egr_sched_chk: accounting pulse before init_done");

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

  // ----------------------------------------------------------------------------
  // Turn order within a class
  // ----------------------------------------------------------------------------
  // Counts as last written to the grant RAM, per flow
  logic [14:0] demand_seen  [FLOWS];
  logic [14:0] reserved_seen[FLOWS];
  logic [14:0] granted_seen [FLOWS];
  logic [14:0] left_seen    [FLOWS];
  logic        frozen_seen  [FLOWS];

  // Sources of the same class served once while the flow waited
  logic [NODES-1:0] grant_passed  [FLOWS];
  logic [NODES-1:0] reserve_passed[FLOWS];

  function automatic logic can_grant(input logic [14:0] reserved, input logic [14:0] granted,
                                     input logic [14:0] left, input logic frozen);
    logic [14:0] avail;
    logic [14:0] span;
    logic [14:0] first;
    avail = newer(reserved, granted) ? 15'(reserved - granted) : 15'd0;
    span  = 15'(granted - left);
    first = (avail < 15'(`GSF_CREDIT_CELLS)) ? avail : 15'(`GSF_CREDIT_CELLS);
    return !frozen && (avail != 15'd0) && (span[14] || (16'(span) + 16'(first) <= 16'(`GSF_WINDOW)));
  endfunction

  function automatic logic needs_reserve(input logic [14:0] demand, input logic [14:0] reserved,
                                         input logic frozen);
    return !frozen && newer(demand, reserved);
  endfunction

  wire               grant_event = grant_push && grant_op;
  wire [NODE_IW-1:0] event_source = compute_flow[FLOW_W-1:CLASS_IW];
  wire [CLASS_IW-1:0] event_class = compute_flow[CLASS_IW-1:0];

  logic grant_turn_ok;
  logic reserve_turn_ok;
  logic grant_skip;

  always_comb begin
    logic [FLOW_W-1:0] other;
    grant_turn_ok   = 1'b1;
    reserve_turn_ok = 1'b1;
    grant_skip      = 1'b0;
    for (int source = 0; source < NODES; source++) begin
      other = FLOW_W'(source * CLASSES + int'(event_class));
      if (source != int'(event_source)) begin
        if (grant_event && grant_passed[other][event_source] &&
            can_grant(reserved_seen[other], granted_seen[other], left_seen[other],
                      frozen_seen[other]))
          grant_turn_ok = 1'b0;
        if (grant_event && !frozen_seen[other] && newer(reserved_seen[other], granted_seen[other]) &&
            !can_grant(reserved_seen[other], granted_seen[other], left_seen[other], 1'b0))
          grant_skip = 1'b1;
        if (reserve_charge && reserve_passed[other][event_source] &&
            needs_reserve(demand_seen[other], reserved_seen[other], frozen_seen[other]))
          reserve_turn_ok = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !init_done) begin
      for (int flow = 0; flow < FLOWS; flow++) begin
        grant_passed[flow]   <= '0;
        reserve_passed[flow] <= '0;
      end
    end else begin
      for (int source = 0; source < NODES; source++) begin
        int other;
        other = source * CLASSES + int'(event_class);
        if (source != int'(event_source)) begin
          if (grant_event && can_grant(reserved_seen[other], granted_seen[other], left_seen[other],
                                       frozen_seen[other]))
            grant_passed[other][event_source] <= 1'b1;
          if (reserve_charge && needs_reserve(demand_seen[other], reserved_seen[other],
                                              frozen_seen[other]))
            reserve_passed[other][event_source] <= 1'b1;
        end
      end
      if (write_valid) begin
        if (write_granted != granted_seen[write_flow] ||
            !can_grant(write_reserved, write_granted, write_left, write_frozen))
          grant_passed[write_flow] <= '0;
        if (write_reserved != reserved_seen[write_flow] ||
            !needs_reserve(write_demand, write_reserved, write_frozen))
          reserve_passed[write_flow] <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (write_valid) begin
      demand_seen[write_flow]   <= write_demand;
      reserved_seen[write_flow] <= write_reserved;
      granted_seen[write_flow]  <= write_granted;
      left_seen[write_flow]     <= write_left;
      frozen_seen[write_flow]   <= write_frozen;
    end
  end

  // A source passes a flow of its class at most once while that flow can be
  // granted, and the window span rule is the only reason to skip its turn.
  grant_turn :
  assert property (@(posedge clk) disable iff (!rst_n || !init_done) grant_turn_ok)
  else $error("gsf_egr_sched_chk: source %0d granted twice ahead of a flow that could be granted",
              event_source);

  reserve_turn :
  assert property (@(posedge clk) disable iff (!rst_n || !init_done) reserve_turn_ok)
  else $error("gsf_egr_sched_chk: source %0d reserved twice ahead of a waiting flow",
              event_source);

  grant_span_skip :
  cover property (@(posedge clk) disable iff (!rst_n || !init_done) grant_skip);

endmodule
