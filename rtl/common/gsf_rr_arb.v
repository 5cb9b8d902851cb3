// ============================================================================
// gsf_rr_arb.v
// Round-robin arbiter with one-hot grant
// ============================================================================

// The grant is combinational. The priority pointer only moves when accept
// shows the grant was used, to the index after the winner.
module gsf_rr_arb #(
    parameter N = 4
) (
    input  wire                                 clk,
    input  wire                                 rst_n,
    input  wire [                        N-1:0] req,
    output reg  [                        N-1:0] grant,
    output reg  [(N > 1 ? $clog2(N) : 1) - 1:0] grant_idx,
    input  wire                                 accept
);

  localparam IDX_W = N > 1 ? $clog2(N) : 1;
  localparam integer LAST_INDEX = N - 1;

  reg [IDX_W-1:0] next_reg;

  // ----------------------------------------------------------------------------
  // Grant
  // ----------------------------------------------------------------------------
  // The second pass, over requests at or above the pointer, overrides the
  // first. Each pass scans downwards so the lowest index is left standing.
  integer index;

  always @(*) begin
    grant     = {N{1'b0}};
    grant_idx = {IDX_W{1'b0}};
    for (index = N - 1; index >= 0; index = index - 1) begin
      if (req[index]) begin
        grant        = {N{1'b0}};
        grant[index] = 1'b1;
        grant_idx    = index[IDX_W-1:0];
      end
    end
    for (index = N - 1; index >= 0; index = index - 1) begin
      if (req[index] && (index[IDX_W-1:0] >= next_reg)) begin
        grant        = {N{1'b0}};
        grant[index] = 1'b1;
        grant_idx    = index[IDX_W-1:0];
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Pointer
  // ----------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      next_reg <= {IDX_W{1'b0}};
    end else if (accept && (req != {N{1'b0}})) begin
      next_reg <= (grant_idx == LAST_INDEX[IDX_W-1:0]) ? {IDX_W{1'b0}} : grant_idx + 1'b1;
    end
  end

endmodule
