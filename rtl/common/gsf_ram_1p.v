// ============================================================================
// gsf_ram_1p.v
// Single-port RAM with SECDED and scrub
// ============================================================================

module gsf_ram_1p #(
    parameter DEPTH     = 1024,
    parameter DATA_W    = 32,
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
    output wire                     err_corr,
    output wire                     err_uncorr
);

  // One copy never sees a one-sided double error, so err_repair stays low
  /* verilator lint_off PINCONNECTEMPTY */
  gsf_ram_1p_core #(
      .DEPTH    (DEPTH),
      .DATA_W   (DATA_W),
      .MIRROR   (0),
      .READ_REG (READ_REG),
      .READ_CODE(READ_CODE)
  ) u_core (
      .clk          (clk),
      .rst_n        (rst_n),
      .req          (req),
      .we           (we),
      .addr         (addr),
      .wdata        (wdata),
      .rvalid       (rvalid),
      .rdata        (rdata),
      .rd_err_corr  (rd_err_corr),
      .rd_err_uncorr(rd_err_uncorr),
      .scrub_en     (scrub_en),
      .err_corr     (err_corr),
      .err_uncorr   (err_uncorr),
      .err_repair   ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

endmodule
