// ============================================================================
// gsf_fifo.v
// Synchronous FIFO with flop storage
// ============================================================================

// First-word fall-through: pop_data shows the head entry while empty is low.
// A push when full or a pop when empty is ignored (and flagged by the bound
// checker).
module gsf_fifo #(
    parameter WIDTH = 8,
    parameter DEPTH = 4
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       push,
    input  wire [          WIDTH-1:0] push_data,
    output wire                       full,
    input  wire                       pop,
    output wire [          WIDTH-1:0] pop_data,
    output wire                       empty,
    output wire [$clog2(DEPTH+1)-1:0] count
);

  localparam PTR_W = DEPTH > 1 ? $clog2(DEPTH) : 1;
  localparam COUNT_W = $clog2(DEPTH + 1);
  localparam integer LAST_INDEX = DEPTH - 1;
  localparam integer FULL_INDEX = DEPTH;

  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [PTR_W-1:0] wr_ptr_reg;
  reg [PTR_W-1:0] rd_ptr_reg;
  reg [COUNT_W-1:0] count_reg;

  wire do_push = push && !full;
  wire do_pop = pop && !empty;

  // ----------------------------------------------------------------------------
  // Storage
  // ----------------------------------------------------------------------------
  always @(posedge clk) begin
    if (do_push) begin
      mem[wr_ptr_reg] <= push_data;
    end
  end

  // ----------------------------------------------------------------------------
  // Pointers and count
  // ----------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg <= {PTR_W{1'b0}};
      rd_ptr_reg <= {PTR_W{1'b0}};
      count_reg  <= {COUNT_W{1'b0}};
    end else begin
      if (do_push) begin
        wr_ptr_reg <= (wr_ptr_reg == LAST_INDEX[PTR_W-1:0]) ? {PTR_W{1'b0}} : wr_ptr_reg + 1'b1;
      end
      if (do_pop) begin
        rd_ptr_reg <= (rd_ptr_reg == LAST_INDEX[PTR_W-1:0]) ? {PTR_W{1'b0}} : rd_ptr_reg + 1'b1;
      end
      if (do_push && !do_pop) begin
        count_reg <= count_reg + 1'b1;
      end else if (do_pop && !do_push) begin
        count_reg <= count_reg - 1'b1;
      end
    end
  end

  assign full     = (count_reg == FULL_INDEX[COUNT_W-1:0]);
  assign empty    = (count_reg == {COUNT_W{1'b0}});
  assign count    = count_reg;
  assign pop_data = mem[rd_ptr_reg];

endmodule
