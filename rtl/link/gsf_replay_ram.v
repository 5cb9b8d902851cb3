// ============================================================================
// gsf_replay_ram.v
// Shared replay RAM for the link transmitters
// ============================================================================
`include "gsf_defs.vh"

module gsf_replay_ram #(
    parameter LINKS      = 4
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        scrub_en,

    input  wire [LINKS-1:0]            rp_req,
    input  wire [LINKS-1:0]            rp_we,
    input  wire [LINKS*5-1:0]          rp_addr,
    input  wire [LINKS*(`GSF_IDESC_W+1)-1:0] rp_wdata,
    output wire [LINKS-1:0]            rp_gnt,
    output wire [LINKS-1:0]            rp_rvalid,
    output wire [`GSF_IDESC_W:0]       rp_rdata,

    output wire                        ecc_corr,
    output wire                        ecc_uncorr
);

  assign rp_gnt = {(LINKS-1 + 1){1'b0}};
  assign rp_rvalid = {(LINKS-1 + 1){1'b0}};
  assign rp_rdata = {(`GSF_IDESC_W + 1){1'b0}};
  assign ecc_corr = 1'b0;
  assign ecc_uncorr = 1'b0;

endmodule
