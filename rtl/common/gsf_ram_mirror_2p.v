// ============================================================================
// gsf_ram_mirror_2p.v
// Two-port RAM held in two SECDED copies
// ============================================================================

// A read of the address written in the same cycle returns unreliable data
// and flags. The write itself completes.
module gsf_ram_mirror_2p #(
    parameter DEPTH  = 64,
    parameter DATA_W = 32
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
    output wire                     err_corr,
    output wire                     err_uncorr,
    output wire                     err_repair
);

  gsf_ram_2p_core #(
      .DEPTH (DEPTH),
      .DATA_W(DATA_W),
      .MIRROR(1)
  ) u_core (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd_req       (rd_req),
      .rd_addr      (rd_addr),
      .rvalid       (rvalid),
      .rdata        (rdata),
      .rd_err_corr  (rd_err_corr),
      .rd_err_uncorr(rd_err_uncorr),
      .wr_req       (wr_req),
      .wr_addr      (wr_addr),
      .wr_data      (wr_data),
      .scrub_en     (scrub_en),
      .err_corr     (err_corr),
      .err_uncorr   (err_uncorr),
      .err_repair   (err_repair)
  );

endmodule
