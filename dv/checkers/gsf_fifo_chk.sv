// ============================================================================
// gsf_fifo_chk.sv
// Bound checker for gsf_fifo
// ============================================================================

module gsf_fifo_chk #(
    parameter DEPTH = 4
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       push,
    input logic                       full,
    input logic                       pop,
    input logic                       empty,
    input logic [$clog2(DEPTH+1)-1:0] count
);

  // ----------------------------------------------------------------------------
  // Handshake
  // ----------------------------------------------------------------------------
  push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) !(push && full))
  else $error("gsf_fifo_chk: push when full");

  pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) !(pop && empty))
  else $error("gsf_fifo_chk: pop when empty");

  // ----------------------------------------------------------------------------
  // Occupancy
  // ----------------------------------------------------------------------------
  count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= DEPTH)
  else $error("gsf_fifo_chk: count %0d above depth", count);

  flags_match_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      (full == (count == DEPTH)) && (empty == (count == 0)))
  else $error("gsf_fifo_chk: full or empty disagrees with count");

  count_step :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> count == $past(
      count
  ) + ($past(
      push && !full
  ) ? 1 : 0) - ($past(
      pop && !empty
  ) ? 1 : 0))
  else $error("gsf_fifo_chk: count moved without push or pop");

endmodule
