// ============================================================================
// gsf_sram_1p_model.v
// Behavioral single-port SRAM for simulation
// ============================================================================

module gsf_sram_1p_model #(
    parameter DEPTH = 1024,
    parameter WIDTH = 32
) (
    input  wire                     clk,
    input  wire                     en,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] addr,
    input  wire [        WIDTH-1:0] wdata,
    output reg  [        WIDTH-1:0] rdata
);

  reg [WIDTH-1:0] mem[0:DEPTH-1];

  // ----------------------------------------------------------------------------
  // Access
  // ----------------------------------------------------------------------------
  always @(posedge clk) begin
    if (en) begin
      if (we) begin
        mem[addr] <= wdata;
      end else begin
        rdata <= mem[addr];
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Random contents and error injection
  // ----------------------------------------------------------------------------
`ifndef SYNTHESIS
  function [WIDTH-1:0] random_word;
    input integer unused;
    integer index;
    reg [31:0] chunk;
    begin
      random_word = {WIDTH{1'b0}};
      chunk = 32'd0;
      for (index = 0; index < WIDTH; index = index + 1) begin
        if (index % 32 == 0) begin
          chunk = $urandom;
        end
        random_word[index] = chunk[index%32];
      end
    end
  endfunction

  integer        seed;
  integer        fill_index;
  // Drawing with the seed only reseeds the generator
  /* verilator lint_off UNUSEDSIGNAL */
  reg     [31:0] seed_draw;
  /* verilator lint_on UNUSEDSIGNAL */

  // The macros power up with arbitrary contents, so the model never starts
  // from zero. Every consumer must initialize what it reads.
  initial begin
    if ($value$plusargs("gsf_ram_seed=%d", seed)) begin
      seed_draw = $urandom(seed);
    end
    for (fill_index = 0; fill_index < DEPTH; fill_index = fill_index + 1) begin
      mem[fill_index] = random_word(0);
    end
    rdata = random_word(0);
  end

  // The arguments are integers to keep one task signature for every size.
  /* verilator lint_off UNUSEDSIGNAL */
  task flip_bit;
    input integer address;
    input integer bit_index;
    begin
      mem[address][bit_index] = ~mem[address][bit_index];
    end
  endtask
  /* verilator lint_on UNUSEDSIGNAL */
`endif

endmodule
