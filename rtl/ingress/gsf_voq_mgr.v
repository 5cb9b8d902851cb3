// ============================================================================
// gsf_voq_mgr.v
// VOQ lists, free FIFO and control slot pool
// ============================================================================
`include "gsf_defs.vh"

module gsf_voq_mgr #(
    parameter NODES      = 16,
    parameter CLASSES    = 4,
    parameter LINKS      = 4,
    parameter IBUF_CELLS = 1024,
    parameter VOQ_W      = $clog2(NODES * CLASSES)
) (
    input  wire                        clk,
    input  wire                        rst_n,
    output wire                        init_done,
    input  wire                        scrub_en,

    // Admission check from the segmenter
    input  wire                        adm_req_valid,
    output wire                        adm_req_ready,
    input  wire [VOQ_W-1:0]            adm_req_voq,
    output wire                        adm_rsp_valid,
    output wire                        adm_rsp_accept,

    // Free data slots to the segmenter
    output wire                        free_valid,
    output wire [`GSF_SLOT_W-1:0]      free_slot,
    input  wire                        free_pop,

    // Link RAM entry per cell
    input  wire                        lnk_wr_valid,
    output wire                        lnk_wr_ready,
    input  wire [`GSF_SLOT_W-1:0]      lnk_wr_slot,
    input  wire [`GSF_SLOT_W-1:0]      lnk_wr_next,
    input  wire [`GSF_POS_W-1:0]       lnk_wr_pos,
    input  wire [`GSF_BCNT_W-1:0]      lnk_wr_bcnt,
    input  wire [`GSF_CRC16_W-1:0]     lnk_wr_crc,

    // Packet splice and dropped chains
    input  wire                        spl_valid,
    output wire                        spl_ready,
    input  wire [VOQ_W-1:0]            spl_voq,
    input  wire [`GSF_SLOT_W-1:0]      spl_head,
    input  wire [`GSF_SLOT_W-1:0]      spl_tail,
    input  wire [7:0]                  spl_cells,
    input  wire                        drop_valid,
    output wire                        drop_ready,
    input  wire [`GSF_SLOT_W-1:0]      drop_head,
    input  wire [7:0]                  drop_cells,

    // Packet queued, to the credit table
    output wire                        pkt_valid,
    output wire [VOQ_W-1:0]            pkt_voq,
    output wire [`GSF_SLOT_W-1:0]      pkt_first,
    output wire [7:0]                  pkt_cells,

    // Request cursor access to first-cell entries
    input  wire                        cur_req_valid,
    output wire                        cur_req_ready,
    input  wire                        cur_req_write,
    input  wire [`GSF_SLOT_W-1:0]      cur_req_slot,
    input  wire [`GSF_SLOT_W-1:0]      cur_req_next,
    output wire                        cur_rsp_valid,
    output wire [7:0]                  cur_rsp_cells,
    output wire [`GSF_SLOT_W-1:0]      cur_rsp_next,

    // Dequeue from the transmit scheduler
    input  wire                        deq_valid,
    input  wire [VOQ_W-1:0]            deq_voq,
    output wire                        deq_cnt_valid,
    output wire [VOQ_W-1:0]            deq_cnt_voq,
    output wire                        deq_cnt_more,
    output wire                        deq_rsp_valid,
    output wire [`GSF_SLOT_W-1:0]      deq_rsp_slot,
    output wire [`GSF_POS_W-1:0]       deq_rsp_pos,
    output wire [`GSF_BCNT_W-1:0]      deq_rsp_bcnt,
    output wire [`GSF_CRC16_W-1:0]     deq_rsp_crc,

    // VOQ became non-empty
    output wire                        ne_valid,
    output wire [VOQ_W-1:0]            ne_voq,

    // Flush command and its completion
    input  wire                        flush_valid,
    output wire                        flush_ready,
    input  wire [VOQ_W-1:0]            flush_voq,
    output wire                        flush_done_valid,
    output wire [VOQ_W-1:0]            flush_done_voq,
    output wire [15:0]                 flush_done_cells,

    // Slot release from the link transmitters
    input  wire [LINKS-1:0]            rel_valid,
    output wire [LINKS-1:0]            rel_ready,
    input  wire [LINKS*`GSF_SLOT_W-1:0] rel_slot,
    input  wire [LINKS-1:0]            rel_ctrl,

    // Control slot pool, to the peer controller
    output wire                        cpool_valid,
    output wire [`GSF_SLOT_W-1:0]      cpool_slot,
    input  wire                        cpool_pop,

    // Indirect access: drop threshold and occupancy per VOQ
    input  wire                        ind_req_valid,
    output wire                        ind_req_ready,
    input  wire                        ind_req_write,
    input  wire [VOQ_W-1:0]            ind_req_voq,
    input  wire [15:0]                 ind_req_wdata,
    output wire                        ind_rsp_valid,
    output wire [15:0]                 ind_rsp_threshold,
    output wire [15:0]                 ind_rsp_occupancy,

    // Status and events
    output wire [`GSF_SLOT_W:0]        free_count,
    output wire                        ecc_corr,
    output wire                        ecc_uncorr,
    output wire                        ecc_repair
);

  assign init_done = 1'b0;
  assign adm_req_ready = 1'b0;
  assign adm_rsp_valid = 1'b0;
  assign adm_rsp_accept = 1'b0;
  assign free_valid = 1'b0;
  assign free_slot = {(`GSF_SLOT_W-1 + 1){1'b0}};
  assign lnk_wr_ready = 1'b0;
  assign spl_ready = 1'b0;
  assign drop_ready = 1'b0;
  assign pkt_valid = 1'b0;
  assign pkt_voq = {(VOQ_W-1 + 1){1'b0}};
  assign pkt_first = {(`GSF_SLOT_W-1 + 1){1'b0}};
  assign pkt_cells = {(7 + 1){1'b0}};
  assign cur_req_ready = 1'b0;
  assign cur_rsp_valid = 1'b0;
  assign cur_rsp_cells = {(7 + 1){1'b0}};
  assign cur_rsp_next = {(`GSF_SLOT_W-1 + 1){1'b0}};
  assign deq_cnt_valid = 1'b0;
  assign deq_cnt_voq = {(VOQ_W-1 + 1){1'b0}};
  assign deq_cnt_more = 1'b0;
  assign deq_rsp_valid = 1'b0;
  assign deq_rsp_slot = {(`GSF_SLOT_W-1 + 1){1'b0}};
  assign deq_rsp_pos = {(`GSF_POS_W-1 + 1){1'b0}};
  assign deq_rsp_bcnt = {(`GSF_BCNT_W-1 + 1){1'b0}};
  assign deq_rsp_crc = {(`GSF_CRC16_W-1 + 1){1'b0}};
  assign ne_valid = 1'b0;
  assign ne_voq = {(VOQ_W-1 + 1){1'b0}};
  assign flush_ready = 1'b0;
  assign flush_done_valid = 1'b0;
  assign flush_done_voq = {(VOQ_W-1 + 1){1'b0}};
  assign flush_done_cells = {(15 + 1){1'b0}};
  assign rel_ready = {(LINKS-1 + 1){1'b0}};
  assign cpool_valid = 1'b0;
  assign cpool_slot = {(`GSF_SLOT_W-1 + 1){1'b0}};
  assign ind_req_ready = 1'b0;
  assign ind_rsp_valid = 1'b0;
  assign ind_rsp_threshold = {(15 + 1){1'b0}};
  assign ind_rsp_occupancy = {(15 + 1){1'b0}};
  assign free_count = {(`GSF_SLOT_W + 1){1'b0}};
  assign ecc_corr = 1'b0;
  assign ecc_uncorr = 1'b0;
  assign ecc_repair = 1'b0;

endmodule
