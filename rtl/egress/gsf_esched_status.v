// ============================================================================
// gsf_esched_status.v
// Flow wants from a written grant RAM word
// ============================================================================
`include "gsf_defs.vh"

module gsf_esched_status #(
    parameter WORD_W = 111
) (
    input  wire [      WORD_W-1:0] word,
    output wire [`GSF_COUNT_W-1:0] need,
    output wire                    want_reserve,
    output wire                    want_grant
);

  localparam CW = `GSF_COUNT_W;
  localparam [CW-1:0] WINDOW = `GSF_WINDOW;
  localparam [CW-1:0] CREDIT = `GSF_CREDIT_CELLS;
  localparam [CW-1:0] DEMAND_CAP = `GSF_DEMAND_CAP;

  // Word fields, as in gsf_esched_update
  localparam W_DEMAND = 0;
  localparam W_RESERVED = W_DEMAND + CW;
  localparam W_GRANTED = W_RESERVED + CW;
  localparam W_LEFT = W_GRANTED + 2 * CW;
  localparam W_FROZEN = WORD_W - 2;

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

  wire [CW-1:0] demand = word[W_DEMAND+:CW];
  wire [CW-1:0] reserved = word[W_RESERVED+:CW];
  wire [CW-1:0] granted = word[W_GRANTED+:CW];
  wire [CW-1:0] left = word[W_LEFT+:CW];
  wire          frozen = word[W_FROZEN];

  /* verilator lint_off UNUSEDSIGNAL */
  wire          unused_fields = &{1'b0, word};
  /* verilator lint_on UNUSEDSIGNAL */

  // ----------------------------------------------------------------------------
  // Reservation and grant wants
  // ----------------------------------------------------------------------------
  wire [CW-1:0] need_raw = ahead(demand, reserved);

  // Cells left to grant, from both candidate ends side by side
  wire          end_is_demand = newer(reserved, demand);
  wire          avail_any = end_is_demand ? newer(demand, granted) : newer(reserved, granted);
  wire [CW-1:0] avail_end = end_is_demand ? (demand - granted) : (reserved - granted);
  wire [CW-1:0] avail = avail_any ? avail_end : {CW{1'b0}};
  wire [CW-1:0] span = granted - left;
  wire [CW-1:0] room = span[CW-1] ? WINDOW : (span >= WINDOW) ? {CW{1'b0}} : (WINDOW - span);

  assign need         = (need_raw < DEMAND_CAP) ? need_raw : DEMAND_CAP;
  assign want_reserve = !frozen && (need != {CW{1'b0}});
  assign want_grant   = !frozen && avail_any && ((room >= CREDIT) || (room >= avail));

endmodule
