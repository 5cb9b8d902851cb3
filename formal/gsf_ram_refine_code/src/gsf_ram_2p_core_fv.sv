// ============================================================================
// gsf_ram_2p_core_fv.sv
// Error-free two-port RAM core for proofs
// ============================================================================

// Stands in for gsf_ram_2p_core in the proofs that assume no SECDED error.
// Port timing is that of the real core. The array starts from arbitrary
// contents. A read of the address written in the same cycle returns
// arbitrary data, as the macros do, and so does rdata outside rvalid.

// The refinement miter reads this core beside the real one, so there it
// takes another name.
`ifdef FV_REFINE
module gsf_ram_2p_core_abstract #(
`else
module gsf_ram_2p_core #(
`endif
    parameter DEPTH  = 64,
    parameter DATA_W = 32,
    parameter MIRROR = 0
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     rd_req,
    input  wire [$clog2(DEPTH)-1:0] rd_addr,
    output wire                     rvalid,
    output wire [       DATA_W-1:0] rdata,
    output wire                     rd_err_corr,
    output wire                     rd_err_uncorr,
    input  wire                     wr_req,
    input  wire [$clog2(DEPTH)-1:0] wr_addr,
    input  wire [       DATA_W-1:0] wr_data,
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
  reg                  conflict_reg;
  wire    [DATA_W-1:0] loose_data;

  integer              index;
  initial begin
    for (index = 0; index < DEPTH; index = index + 1) begin
      written[index] = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (wr_req) begin
      mem[wr_addr]     <= wr_data;
      written[wr_addr] <= 1'b1;
    end
    if (rd_req) begin
      read_data_reg    <= mem[rd_addr];
      read_written_reg <= written[rd_addr];
      conflict_reg     <= wr_req && (wr_addr == rd_addr);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      port_read_reg <= 1'b0;
    end else begin
      port_read_reg <= rd_req;
    end
  end

  assign rvalid        = port_read_reg;
  assign rdata         = (port_read_reg && !conflict_reg) ? read_data_reg : loose_data;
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
