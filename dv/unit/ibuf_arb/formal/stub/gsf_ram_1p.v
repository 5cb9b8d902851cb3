// ============================================================================
// gsf_ram_1p.v
// Data-free RAM stand-in for the deadline proof
// ============================================================================

// The read deadline depends on the arbiter alone, so the proof replaces the
// buffer banks with this empty shell.
/* verilator lint_off UNUSEDSIGNAL */
module gsf_ram_1p #(
    parameter DEPTH    = 1024,
    parameter DATA_W   = 32,
    parameter READ_REG = 0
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
    output wire                     err_corr,
    output wire                     err_uncorr
);

  assign rvalid        = 1'b0;
  assign rdata         = {DATA_W{1'b0}};
  assign rd_err_corr   = 1'b0;
  assign rd_err_uncorr = 1'b0;
  assign err_corr      = 1'b0;
  assign err_uncorr    = 1'b0;

endmodule
/* verilator lint_on UNUSEDSIGNAL */
