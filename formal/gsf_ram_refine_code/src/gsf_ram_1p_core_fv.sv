// ============================================================================
// gsf_ram_1p_core_fv.sv
// Error-free single-port RAM core for proofs
// ============================================================================

// Stands in for gsf_ram_1p_core in the proofs that assume no SECDED error.
// Port timing is that of the real core. The array starts from arbitrary
// contents, and read data is arbitrary outside the cycle of rvalid because
// scrub reads change the macro output in the real core.

// The refinement miter reads this core beside the real one, so there it
// takes another name. READ_REG is accepted but not modelled, and every
// proof that uses this core keeps it at 0. READ_CODE changes no port timing
// without READ_REG, so it is accepted and ignored.
`ifdef FV_REFINE
module gsf_ram_1p_core_abstract #(
`else
module gsf_ram_1p_core #(
`endif
    parameter DEPTH     = 1024,
    parameter DATA_W    = 32,
    parameter MIRROR    = 0,
    parameter READ_REG  = 0,
    parameter READ_CODE = 0
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     req,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] addr,
    input  wire [       DATA_W-1:0] wdata,
    output wire                     rvalid,
    output wire [       DATA_W-1:0] rdata,
    output wire                     rd_err_corr,
    output wire                     rd_err_uncorr,
    input  wire                     scrub_en,
    output reg                      err_corr,
    output reg                      err_uncorr,
    output reg                      err_repair
);

  reg     [DATA_W-1:0] mem              [0:DEPTH-1];
  reg                  written          [0:DEPTH-1];
  reg     [DATA_W-1:0] read_data_reg;
  reg                  port_read_reg;
  reg                  read_written_reg;
  wire    [DATA_W-1:0] loose_data;

  integer              index;
  initial begin
    for (index = 0; index < DEPTH; index = index + 1) begin
      written[index] = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (req && we) begin
      mem[addr]     <= wdata;
      written[addr] <= 1'b1;
    end
    if (req && !we) begin
      read_data_reg    <= mem[addr];
      read_written_reg <= written[addr];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      port_read_reg <= 1'b0;
    end else begin
      port_read_reg <= req && !we;
    end
  end

  assign rvalid        = port_read_reg;
  assign rdata         = port_read_reg ? read_data_reg : loose_data;
  assign rd_err_corr   = 1'b0;
  assign rd_err_uncorr = 1'b0;

  always @(*) begin
    err_corr   = 1'b0;
    err_uncorr = 1'b0;
    err_repair = 1'b0;
  end

  // Every port read returns a word written since the proof started. Reach
  // runs, the window clear proof and the refinement miter leave it out, so
  // that only their own assertions can fail. The resequencer proofs check it
  // in the step of the read, so that it covers the last step of a bounded
  // run. Elsewhere it is checked one step later, which costs less solver
  // time.
`ifndef FV_REACH
`ifndef FV_CLEAR
`ifndef FV_REFINE
`ifdef FV_READ_SAME_STEP
  always @(*) begin
`else
  always @(posedge clk) begin
`endif
    if (rst_n && port_read_reg) begin
      assert (read_written_reg);
    end
  end
`endif
`endif
`endif

endmodule
