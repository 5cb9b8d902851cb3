// ============================================================================
// gsf_esched_update.v
// Grant RAM word update for one scheduler op
// ============================================================================
`include "gsf_defs.vh"

// Word fields: demand D, reserved R, granted G, accounted A (arrived,
// declared lost or given up), left L (cells that left the window or were
// given up, for the span), return point P, given-up count X modulo 2,048,
// epoch, frozen and no-state marks. D >= R >= G >= A holds in modular order.
// While the flow is frozen, P holds the demand not yet used that the source
// reported in its state entry.
module gsf_esched_update #(
    parameter WORD_W = 111
) (
    input  wire [             3:0] op,
    input  wire [      WORD_W-1:0] word,
    input  wire [`GSF_COUNT_W-1:0] count,
    input  wire [ `GSF_FSEQ_W-1:0] seq,
    input  wire [`GSF_EPOCH_W-1:0] epoch,
    input  wire                    flag,
    input  wire                    held_back,
    input  wire [   `GSF_SLOT_W:0] unreserved,
    input  wire                    shaper_on,
    input  wire [            15:0] tokens,
    input  wire [             7:0] class_credits,
    output reg  [      WORD_W-1:0] new_word,
    output wire [`GSF_COUNT_W-1:0] need,
    output reg  [`GSF_COUNT_W-1:0] new_reserved,
    output reg  [`GSF_COUNT_W-1:0] new_granted,
    output reg  [`GSF_COUNT_W-1:0] new_left,
    output reg  [`GSF_EPOCH_W-1:0] new_epoch,
    output reg  [`GSF_COUNT_W-1:0] reserve_cells,
    output reg  [`GSF_COUNT_W-1:0] release_cells,
    output reg  [`GSF_COUNT_W-1:0] taken_cells,
    output reg  [`GSF_COUNT_W-1:0] shaper_cells,
    output reg  [             7:0] grant_credits,
    output reg                     block_now,
    output reg                     grant_out,
    output wire [ `GSF_FSEQ_W-1:0] owed_cells
);

  localparam CW = `GSF_COUNT_W;
  localparam XW = `GSF_FSEQ_W;
  localparam EPOCH_W = `GSF_EPOCH_W;
  localparam UNRES_W = `GSF_SLOT_W + 1;
  localparam [CW-1:0] WINDOW = `GSF_WINDOW;
  localparam [CW-1:0] CREDIT = `GSF_CREDIT_CELLS;
  localparam [CW-1:0] DEMAND_CAP = `GSF_DEMAND_CAP;

  // Word fields
  localparam W_DEMAND = 0;
  localparam W_RESERVED = W_DEMAND + CW;
  localparam W_GRANTED = W_RESERVED + CW;
  localparam W_ACCOUNTED = W_GRANTED + CW;
  localparam W_LEFT = W_ACCOUNTED + CW;
  localparam W_POINT = W_LEFT + CW;
  localparam W_GIVEN = W_POINT + CW;
  localparam W_EPOCH = W_GIVEN + XW;
  localparam W_FROZEN = W_EPOCH + EPOCH_W;
  localparam W_NO_STATE = W_FROZEN + 1;

  // Operations, the same codes as in gsf_egr_sched
  localparam [3:0] OP_ACCT = 4'd0;
  localparam [3:0] OP_LEAVE = 4'd1;
  localparam [3:0] OP_REQUEST = 4'd2;
  localparam [3:0] OP_RETURN = 4'd3;
  localparam [3:0] OP_RESERVE = 4'd4;
  localparam [3:0] OP_GRANT = 4'd5;
  localparam [3:0] OP_REFRESH = 4'd6;
  localparam [3:0] OP_FREEZE = 4'd7;
  localparam [3:0] OP_STATE = 4'd8;
  localparam [3:0] OP_DONE = 4'd9;

  // ----------------------------------------------------------------------------
  // Helpers
  // ----------------------------------------------------------------------------
  // Newer in 15-bit modular order: ahead by less than half the range
  function automatic newer;
    input [CW-1:0] a;
    input [CW-1:0] b;
    reg [CW-1:0] diff;
    begin
      diff  = a - b;
      newer = (diff != {CW{1'b0}}) && !diff[CW-1];
    end
  endfunction

  function automatic [CW-1:0] ahead;
    input [CW-1:0] a;
    input [CW-1:0] b;
    begin
      ahead = newer(a, b) ? (a - b) : {CW{1'b0}};
    end
  endfunction

  function automatic [CW-1:0] later;
    input [CW-1:0] a;
    input [CW-1:0] b;
    begin
      later = newer(a, b) ? a : b;
    end
  endfunction

  function automatic [CW-1:0] minimum;
    input [CW-1:0] a;
    input [CW-1:0] b;
    begin
      minimum = (a < b) ? a : b;
    end
  endfunction

  // ----------------------------------------------------------------------------
  // Fields and sizes
  // ----------------------------------------------------------------------------
  wire [     CW-1:0] old_demand = word[W_DEMAND+:CW];
  wire [     CW-1:0] old_reserved = word[W_RESERVED+:CW];
  wire [     CW-1:0] old_granted = word[W_GRANTED+:CW];
  wire [     CW-1:0] old_accounted = word[W_ACCOUNTED+:CW];
  wire [     CW-1:0] old_left = word[W_LEFT+:CW];
  wire [     CW-1:0] old_point = word[W_POINT+:CW];
  wire [     XW-1:0] old_given = word[W_GIVEN+:XW];
  wire [EPOCH_W-1:0] old_epoch = word[W_EPOCH+:EPOCH_W];
  wire               old_frozen = word[W_FROZEN];
  wire               old_no_state = word[W_NO_STATE];

  // Reservation held for the flow
  wire [     CW-1:0] held = ahead(old_reserved, old_accounted);

  // Opening reservation of a new epoch
  wire [     CW-1:0] opening = old_no_state ? {CW{1'b0}} : minimum(held, old_point);

  // Cells granted and not yet accounted, the loss mark of a source with no
  // state. The span rule keeps them within the window.
  wire [     CW-1:0] owed = ahead(old_granted, old_accounted);
  assign owed_cells = (owed > {{(CW - XW) {1'b0}}, {XW{1'b1}}}) ? {XW{1'b1}} : owed[XW-1:0];

  // Lost cells of a leave that the reservation covers. The accounted count
  // after an arrival or a leave is either that count plus the cells or the
  // whole reservation, which avoids an add behind the compare.
  wire [CW-1:0] lost_cells = {{(CW - XW) {1'b0}}, seq};
  wire [CW-1:0] lost_covered = minimum(lost_cells, held);
  wire [CW-1:0] accounted_full = newer(old_reserved, old_accounted) ? old_reserved : old_accounted;
  wire [CW-1:0] accounted_count = (count < held) ? (old_accounted + count) : accounted_full;
  wire [CW-1:0] accounted_lost =
      (lost_cells < held) ? (old_accounted + lost_cells) : accounted_full;

  // Cells accounted and not yet out of the window
  wire [CW-1:0] unreleased = ahead(old_accounted, old_left);
  wire [CW-1:0] carried = minimum(unreleased, WINDOW);

  // Return: used point in count, given-up count modulo 2,048 in seq
  wire return_new = newer(count, old_point);
  wire [XW-1:0] given_step = seq - old_given;
  wire [CW-1:0] given_cells = {{(CW - XW) {1'b0}}, given_step};
  // The later-of steps are resolved from three compares made side by side,
  // and the cells taken from both candidate rises, to keep the return off
  // the free space update's critical path
  wire [CW-1:0] rise_count = count - old_reserved;
  wire [CW-1:0] rise_granted = old_granted - old_reserved;
  wire count_past_granted = newer(count, old_granted);
  wire count_past_reserved = (rise_count != {CW{1'b0}}) && !rise_count[CW-1];
  wire granted_past_reserved = (rise_granted != {CW{1'b0}}) && !rise_granted[CW-1];
  wire return_raises = count_past_granted ? count_past_reserved : granted_past_reserved;
  wire [CW-1:0] return_granted = count_past_granted ? count : old_granted;
  wire [CW-1:0] return_reserved = return_raises ? return_granted : old_reserved;
  wire [CW-1:0] return_rise = !return_raises ? {CW{1'b0}} :
      count_past_granted ? rise_count : rise_granted;
  wire [CW:0] over_count = {1'b0, rise_count} - {1'b0, given_cells};
  wire [CW:0] over_granted = {1'b0, rise_granted} - {1'b0, given_cells};
  wire [CW:0] return_over = count_past_granted ? over_count : over_granted;
  wire return_takes = return_raises && !return_over[CW];

  // Demand after a return, from the same side by side compares
  wire count_past_demand = newer(count, old_demand);
  wire granted_past_demand = newer(old_granted, old_demand);
  wire reserved_past_demand = newer(old_reserved, old_demand);
  wire return_demand_moves = !return_raises ? reserved_past_demand :
      count_past_granted ? count_past_demand : granted_past_demand;

  // Left count after a return. The given-up cells leave the span up to the
  // granted count, so the sum is either the granted count itself or the
  // left count plus every given-up cell.
  wire [CW-1:0] span_count = count - old_left;
  wire [CW-1:0] span_granted = old_granted - old_left;
  wire [CW-1:0] return_span = count_past_granted ? span_count : span_granted;
  wire [CW-1:0] left_given = old_left + given_cells;
  wire [CW-1:0] return_left = return_span[CW-1] ? old_left :
      (return_span < given_cells) ? return_granted : left_given;

  // Reservation and grant sizes
  wire [CW-1:0] need_raw = ahead(old_demand, old_reserved);
  wire need_short = (need_raw < DEMAND_CAP);
  assign need = need_short ? need_raw : DEMAND_CAP;
  // A reservation that covers the whole need ends at the demand
  wire [CW-1:0] reserved_after = need_short ? old_demand : (old_reserved + DEMAND_CAP);
  // Grants stop at the reservation and never pass the demand. The cells
  // left to grant come from both candidate ends side by side.
  wire end_is_demand = newer(old_reserved, old_demand);
  wire [CW-1:0] grant_end = end_is_demand ? old_demand : old_reserved;
  wire avail_any = end_is_demand ? newer(
      old_demand, old_granted
  ) : newer(
      old_reserved, old_granted
  );
  wire [CW-1:0] avail_end = end_is_demand ? (old_demand - old_granted) :
      (old_reserved - old_granted);
  wire [CW-1:0] avail = avail_any ? avail_end : {CW{1'b0}};
  wire [CW-1:0] span = old_granted - old_left;
  wire [CW-1:0] room = span[CW-1] ? WINDOW : (span >= WINDOW) ? {CW{1'b0}} : (WINDOW - span);
  wire [CW-1:0] token_cells = (!shaper_on || (tokens > {1'b0, WINDOW})) ? WINDOW : tokens[CW-1:0];
  wire [CW-1:0] weight_cells = (class_credits > 8'd8) ? WINDOW : {4'd0, class_credits, 3'b000};
  wire [CW-1:0] grant_limit = minimum(minimum(room, token_cells), weight_cells);
  wire grant_whole = (avail <= grant_limit);
  wire [CW-1:0] grant_part = {grant_limit[CW-1:3], 3'b000};
  wire [CW-1:0] grant_cells = grant_whole ? avail : grant_part;

  // Granted count and credits charged to the class, a short last grant
  // counting as one. Both are formed for a whole and a partial grant before
  // the compare picks one, and a whole grant ends at the grant end.
  wire [CW-1:0] granted_whole = avail_any ? grant_end : old_granted;
  wire [CW-1:0] granted_part = old_granted + grant_part;
  wire [CW-1:0] avail_units = avail + (CREDIT - 1'b1);
  wire [CW-1:0] grant_after = grant_whole ? granted_whole : granted_part;
  wire [7:0] grant_units = grant_whole ? avail_units[10:3] : grant_limit[10:3];

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_units = &{1'b0, avail_units[CW-1:11], avail_units[2:0]};
  /* verilator lint_on UNUSEDSIGNAL */

  reg [CW-1:0] new_demand;
  reg [CW-1:0] new_accounted;
  reg [CW-1:0] new_point;
  reg [XW-1:0] new_given;
  reg new_frozen;
  reg new_no_state;

  always @(*) begin
    new_demand    = old_demand;
    new_reserved  = old_reserved;
    new_granted   = old_granted;
    new_accounted = old_accounted;
    new_left      = old_left;
    new_point     = old_point;
    new_given     = old_given;
    new_epoch     = old_epoch;
    new_frozen    = old_frozen;
    new_no_state  = old_no_state;
    reserve_cells = {CW{1'b0}};
    release_cells = {CW{1'b0}};
    taken_cells   = {CW{1'b0}};
    block_now     = 1'b0;
    shaper_cells  = {CW{1'b0}};
    grant_credits = 8'd0;
    grant_out     = 1'b0;
    case (op)
      // A cell past the reservation was sent before a reset of this node.
      // It is not counted and takes its slot from unreserved space.
      OP_ACCT: begin
        new_accounted = accounted_count;
        taken_cells   = (count > held) ? (count - held) : {CW{1'b0}};
      end
      OP_LEAVE: begin
        new_left      = old_left + count;
        new_accounted = accounted_lost;
        release_cells = lost_covered;
      end
      // Credit entries of a frozen flow belong to the old epoch
      OP_REQUEST: begin
        if (!old_frozen) begin
          new_demand = later(count, old_demand);
        end
      end
      OP_RETURN: begin
        if (!old_frozen && return_new) begin
          new_point     = count;
          new_given     = seq;
          new_accounted = old_accounted + given_cells;
          new_granted   = return_granted;
          new_reserved  = return_reserved;
          new_demand    = return_demand_moves ? return_reserved : old_demand;
          if (!return_takes) begin
            release_cells = given_cells - return_rise;
          end else begin
            taken_cells = return_over[CW-1:0];
          end
          // Given-up cells never enter the window, so they leave the span
          new_left = return_left;
        end
      end
      OP_RESERVE: begin
        if (!old_frozen && !held_back && (need != {CW{1'b0}})) begin
          if ({{(CW - UNRES_W) {1'b0}}, unreserved} >= need) begin
            new_reserved  = reserved_after;
            reserve_cells = need;
          end else begin
            block_now = 1'b1;
          end
        end
      end
      OP_GRANT: begin
        if (!old_frozen && (grant_cells != {CW{1'b0}})) begin
          new_granted   = grant_after;
          shaper_cells  = grant_cells;
          grant_credits = grant_units;
          grant_out     = 1'b1;
        end
      end
      OP_REFRESH: begin
        if (!old_frozen && newer(old_granted, old_accounted)) begin
          grant_out = 1'b1;
        end
      end
      // A class without a state entry is carried as a source with no state
      OP_FREEZE: begin
        new_frozen   = 1'b1;
        new_no_state = 1'b1;
        new_point    = {CW{1'b0}};
      end
      OP_STATE: begin
        if (old_frozen) begin
          new_no_state = !flag;
          new_point    = {{(CW - 9) {1'b0}}, count[8:0]};
        end
      end
      // The smaller of the reservation left after the drain and the demand
      // the source has not used opens the new epoch. The rest is released.
      // Cells of the old epoch still owed to release keep their window
      // entries, so the left count starts that many below zero and the span
      // holds them until they leave.
      OP_DONE: begin
        new_reserved  = opening;
        new_demand    = opening;
        new_granted   = {CW{1'b0}};
        new_accounted = {CW{1'b0}};
        new_left      = {CW{1'b0}} - carried;
        new_point     = {CW{1'b0}};
        new_given     = {XW{1'b0}};
        new_epoch     = epoch;
        new_frozen    = 1'b0;
        new_no_state  = 1'b0;
        release_cells = held - opening;
      end
      default: begin
      end
    endcase
    new_word = {
      new_no_state,
      new_frozen,
      new_epoch,
      new_given,
      new_point,
      new_left,
      new_accounted,
      new_granted,
      new_reserved,
      new_demand
    };
  end

endmodule
