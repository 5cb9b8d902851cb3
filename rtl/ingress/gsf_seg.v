// ============================================================================
// gsf_seg.v
// Ingress segmenter: packets to 56-byte cells
// ============================================================================
`include "gsf_defs.vh"

module gsf_seg #(
    parameter NODES      = 16,
    parameter CLASSES    = 4,
    parameter IBUF_CELLS = 1024,
    parameter VOQ_W      = $clog2(NODES * CLASSES)
) (
    input  wire                        clk,
    input  wire                        rst_n,

    // Configuration
    input  wire                        cfg_enable,
    input  wire                        init_done,

    // Packet port
    input  wire                        s_axis_tvalid,
    output wire                        s_axis_tready,
    input  wire [63:0]                 s_axis_tdata,
    input  wire [7:0]                  s_axis_tkeep,
    input  wire                        s_axis_tlast,
    input  wire [`GSF_NODE_W-1:0]      s_axis_tdest,
    input  wire [`GSF_CLASS_W-1:0]     s_axis_tuser,

    // Admission check
    output wire                        adm_req_valid,
    input  wire                        adm_req_ready,
    output wire [VOQ_W-1:0]            adm_req_voq,
    input  wire                        adm_rsp_valid,
    input  wire                        adm_rsp_accept,

    // Free data slots
    input  wire                        free_valid,
    input  wire [`GSF_SLOT_W-1:0]      free_slot,
    output wire                        free_pop,

    // Link RAM entry per cell
    output wire                        lnk_wr_valid,
    input  wire                        lnk_wr_ready,
    output wire [`GSF_SLOT_W-1:0]      lnk_wr_slot,
    output wire [`GSF_SLOT_W-1:0]      lnk_wr_next,
    output wire [`GSF_POS_W-1:0]       lnk_wr_pos,
    output wire [`GSF_BCNT_W-1:0]      lnk_wr_bcnt,
    output wire [`GSF_CRC16_W-1:0]     lnk_wr_crc,

    // Cell buffer writes
    output wire                        buf_wr_valid,
    input  wire                        buf_wr_ready,
    output wire [`GSF_SLOT_W-1:0]      buf_wr_slot,
    output wire                        buf_wr_half,
    output wire [`GSF_HALF_W-1:0]      buf_wr_data,

    // Packet splice onto the VOQ
    output wire                        spl_valid,
    input  wire                        spl_ready,
    output wire [VOQ_W-1:0]            spl_voq,
    output wire [`GSF_SLOT_W-1:0]      spl_head,
    output wire [`GSF_SLOT_W-1:0]      spl_tail,
    output wire [7:0]                  spl_cells,

    // Dropped packet chain back to the free FIFO
    output wire                        drop_valid,
    input  wire                        drop_ready,
    output wire [`GSF_SLOT_W-1:0]      drop_head,
    output wire [7:0]                  drop_cells,

    // Events
    output wire                        ev_pkt_in,
    output wire                        ev_drop_runt,
    output wire                        ev_drop_giant,
    output wire                        ev_drop_refused,
    output wire                        ev_drop_nobuf,
    output wire                        ev_drop_dest
);

  assign s_axis_tready = 1'b0;
  assign adm_req_valid = 1'b0;
  assign adm_req_voq = {(VOQ_W-1 + 1){1'b0}};
  assign free_pop = 1'b0;
  assign lnk_wr_valid = 1'b0;
  assign lnk_wr_slot = {(`GSF_SLOT_W-1 + 1){1'b0}};
  assign lnk_wr_next = {(`GSF_SLOT_W-1 + 1){1'b0}};
  assign lnk_wr_pos = {(`GSF_POS_W-1 + 1){1'b0}};
  assign lnk_wr_bcnt = {(`GSF_BCNT_W-1 + 1){1'b0}};
  assign lnk_wr_crc = {(`GSF_CRC16_W-1 + 1){1'b0}};
  assign buf_wr_valid = 1'b0;
  assign buf_wr_slot = {(`GSF_SLOT_W-1 + 1){1'b0}};
  assign buf_wr_half = 1'b0;
  assign buf_wr_data = {(`GSF_HALF_W-1 + 1){1'b0}};
  assign spl_valid = 1'b0;
  assign spl_voq = {(VOQ_W-1 + 1){1'b0}};
  assign spl_head = {(`GSF_SLOT_W-1 + 1){1'b0}};
  assign spl_tail = {(`GSF_SLOT_W-1 + 1){1'b0}};
  assign spl_cells = {(7 + 1){1'b0}};
  assign drop_valid = 1'b0;
  assign drop_head = {(`GSF_SLOT_W-1 + 1){1'b0}};
  assign drop_cells = {(7 + 1){1'b0}};
  assign ev_pkt_in = 1'b0;
  assign ev_drop_runt = 1'b0;
  assign ev_drop_giant = 1'b0;
  assign ev_drop_refused = 1'b0;
  assign ev_drop_nobuf = 1'b0;
  assign ev_drop_dest = 1'b0;

endmodule
