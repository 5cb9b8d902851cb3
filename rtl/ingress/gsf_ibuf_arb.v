// ============================================================================
// gsf_ibuf_arb.v
// Ingress cell buffer banks and arbiter
// ============================================================================
`include "gsf_defs.vh"

module gsf_ibuf_arb #(
    parameter LINKS      = 4,
    parameter IBUF_CELLS = 1024
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        scrub_en,

    // Segmenter writes
    input  wire                        seg_wr_valid,
    output wire                        seg_wr_ready,
    input  wire [`GSF_SLOT_W-1:0]      seg_wr_slot,
    input  wire                        seg_wr_half,
    input  wire [`GSF_HALF_W-1:0]      seg_wr_data,

    // Peer controller writes (control cells)
    input  wire                        pc_wr_valid,
    output wire                        pc_wr_ready,
    input  wire [`GSF_SLOT_W-1:0]      pc_wr_slot,
    input  wire                        pc_wr_half,
    input  wire [`GSF_HALF_W-1:0]      pc_wr_data,

    // Link transmitter reads, 7-cycle deadline
    input  wire [LINKS-1:0]            tx_rd_valid,
    input  wire [LINKS*`GSF_SLOT_W-1:0] tx_rd_slot,
    input  wire [LINKS-1:0]            tx_rd_half,
    output wire [LINKS-1:0]            tx_rsp_valid,
    output wire [LINKS-1:0]            tx_rsp_uncorr,
    output wire [LINKS*`GSF_HALF_W-1:0] tx_rsp_data,

    // Status and events
    output wire                        ecc_corr,
    output wire                        ecc_uncorr
);

  assign seg_wr_ready = 1'b0;
  assign pc_wr_ready = 1'b0;
  assign tx_rsp_valid = {(LINKS-1 + 1){1'b0}};
  assign tx_rsp_uncorr = {(LINKS-1 + 1){1'b0}};
  assign tx_rsp_data = {(LINKS*`GSF_HALF_W-1 + 1){1'b0}};
  assign ecc_corr = 1'b0;
  assign ecc_uncorr = 1'b0;

endmodule
