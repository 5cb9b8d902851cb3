// ============================================================================
// gsf_ebuf_arb.v
// Egress cell buffer banks and arbiter
// ============================================================================
`include "gsf_defs.vh"

module gsf_ebuf_arb #(
    parameter LINKS      = 4,
    parameter EBUF_CELLS = 1024
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        scrub_en,

    // Link receiver writes, 10-cycle deadline
    input  wire [LINKS-1:0]            rx_wr_valid,
    output wire [LINKS-1:0]            rx_wr_ready,
    input  wire [LINKS*`GSF_SLOT_W-1:0] rx_wr_slot,
    input  wire [LINKS-1:0]            rx_wr_half,
    input  wire [LINKS*`GSF_HALF_W-1:0] rx_wr_data,

    // Reassembly CRC pass reads
    input  wire                        crc_rd_valid,
    output wire                        crc_rd_ready,
    input  wire [`GSF_SLOT_W-1:0]      crc_rd_slot,
    input  wire                        crc_rd_half,
    output wire                        crc_rsp_valid,
    output wire                        crc_rsp_uncorr,
    output wire [`GSF_HALF_W-1:0]      crc_rsp_data,

    // Output reads
    input  wire                        out_rd_valid,
    output wire                        out_rd_ready,
    input  wire [`GSF_SLOT_W-1:0]      out_rd_slot,
    input  wire                        out_rd_half,
    output wire                        out_rsp_valid,
    output wire                        out_rsp_uncorr,
    output wire [`GSF_HALF_W-1:0]      out_rsp_data,

    // Peer controller reads (control cells)
    input  wire                        pc_rd_valid,
    output wire                        pc_rd_ready,
    input  wire [`GSF_SLOT_W-1:0]      pc_rd_slot,
    input  wire                        pc_rd_half,
    output wire                        pc_rsp_valid,
    output wire                        pc_rsp_uncorr,
    output wire [`GSF_HALF_W-1:0]      pc_rsp_data,

    // Status and events
    output wire                        ev_write_late,
    output wire                        ecc_corr,
    output wire                        ecc_uncorr
);

  assign rx_wr_ready = {(LINKS-1 + 1){1'b0}};
  assign crc_rd_ready = 1'b0;
  assign crc_rsp_valid = 1'b0;
  assign crc_rsp_uncorr = 1'b0;
  assign crc_rsp_data = {(`GSF_HALF_W-1 + 1){1'b0}};
  assign out_rd_ready = 1'b0;
  assign out_rsp_valid = 1'b0;
  assign out_rsp_uncorr = 1'b0;
  assign out_rsp_data = {(`GSF_HALF_W-1 + 1){1'b0}};
  assign pc_rd_ready = 1'b0;
  assign pc_rsp_valid = 1'b0;
  assign pc_rsp_uncorr = 1'b0;
  assign pc_rsp_data = {(`GSF_HALF_W-1 + 1){1'b0}};
  assign ev_write_late = 1'b0;
  assign ecc_corr = 1'b0;
  assign ecc_uncorr = 1'b0;

endmodule
