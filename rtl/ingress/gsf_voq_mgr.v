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
    parameter CTRL_SLOTS = `GSF_CTRL_SLOTS,
    parameter VOQ_W      = $clog2(NODES * CLASSES)
) (
    input  wire clk,
    input  wire rst_n,
    output wire init_done,
    input  wire scrub_en,

    // Admission check from the segmenter
    input  wire             adm_req_valid,
    output wire             adm_req_ready,
    input  wire [VOQ_W-1:0] adm_req_voq,
    output wire             adm_rsp_valid,
    output wire             adm_rsp_accept,

    // Free data slots to the segmenter, the head and the entry behind it
    output wire                   free_valid,
    output wire [`GSF_SLOT_W-1:0] free_slot,
    output wire                   free_second_valid,
    output wire [`GSF_SLOT_W-1:0] free_second_slot,
    input  wire                   free_pop,

    // Link RAM entry per cell
    input  wire                    lnk_wr_valid,
    output wire                    lnk_wr_ready,
    input  wire [ `GSF_SLOT_W-1:0] lnk_wr_slot,
    input  wire [ `GSF_SLOT_W-1:0] lnk_wr_next,
    input  wire [  `GSF_POS_W-1:0] lnk_wr_pos,
    input  wire [ `GSF_BCNT_W-1:0] lnk_wr_bcnt,
    input  wire [`GSF_CRC16_W-1:0] lnk_wr_crc,

    // Packet splice and dropped chains
    input  wire                   spl_valid,
    output wire                   spl_ready,
    input  wire [      VOQ_W-1:0] spl_voq,
    input  wire [`GSF_SLOT_W-1:0] spl_head,
    input  wire [`GSF_SLOT_W-1:0] spl_tail,
    input  wire [            7:0] spl_cells,
    input  wire                   drop_valid,
    output wire                   drop_ready,
    input  wire [`GSF_SLOT_W-1:0] drop_head,
    input  wire [`GSF_SLOT_W-1:0] drop_tail,
    input  wire [            7:0] drop_cells,
    input  wire                   held_valid,
    input  wire [      VOQ_W-1:0] held_voq,
    input  wire [            7:0] held_cells,

    // Packet queued, to the credit table
    output wire                   pkt_valid,
    output wire [      VOQ_W-1:0] pkt_voq,
    output wire [`GSF_SLOT_W-1:0] pkt_first,
    output wire [            7:0] pkt_cells,

    // Request cursor access to first-cell entries
    input  wire                   cur_req_valid,
    output wire                   cur_req_ready,
    input  wire                   cur_req_write,
    input  wire [`GSF_SLOT_W-1:0] cur_req_slot,
    input  wire [`GSF_SLOT_W-1:0] cur_req_next,
    output wire                   cur_rsp_valid,
    output wire [            7:0] cur_rsp_cells,
    output wire [`GSF_SLOT_W-1:0] cur_rsp_next,

    // Dequeue from the transmit scheduler
    input  wire                    deq_valid,
    input  wire [       VOQ_W-1:0] deq_voq,
    output wire                    deq_cnt_valid,
    output wire [       VOQ_W-1:0] deq_cnt_voq,
    output wire                    deq_cnt_more,
    output wire                    deq_real,
    output wire                    deq_last,
    output wire                    deq_rsp_valid,
    output wire [ `GSF_SLOT_W-1:0] deq_rsp_slot,
    output wire [  `GSF_POS_W-1:0] deq_rsp_pos,
    output wire [ `GSF_BCNT_W-1:0] deq_rsp_bcnt,
    output wire [`GSF_CRC16_W-1:0] deq_rsp_crc,
    output wire                    deq_rsp_uncorr,

    // VOQ became non-empty
    output wire             ne_valid,
    output wire [VOQ_W-1:0] ne_voq,

    // Flush command and its completion
    input  wire             flush_valid,
    output wire             flush_ready,
    input  wire [VOQ_W-1:0] flush_voq,
    output wire             flush_done_valid,
    output wire [VOQ_W-1:0] flush_done_voq,
    output wire [     15:0] flush_done_cells,

    // Slot release from the link transmitters
    input  wire [            LINKS-1:0] rel_valid,
    output wire [            LINKS-1:0] rel_ready,
    input  wire [LINKS*`GSF_SLOT_W-1:0] rel_slot,
    input  wire [            LINKS-1:0] rel_ctrl,

    // Control slot pool, to the peer controller
    output wire                   cpool_valid,
    output wire [`GSF_SLOT_W-1:0] cpool_slot,
    input  wire                   cpool_pop,

    // Indirect access: drop threshold and occupancy per VOQ
    input  wire             ind_req_valid,
    output wire             ind_req_ready,
    input  wire             ind_req_write,
    input  wire [VOQ_W-1:0] ind_req_voq,
    input  wire [     15:0] ind_req_wdata,
    output wire             ind_rsp_valid,
    output wire [     15:0] ind_rsp_threshold,
    output wire [     15:0] ind_rsp_occupancy,

    // Status and events
    output wire [`GSF_SLOT_W:0] free_count,
    output wire                 ecc_corr,
    output wire                 ecc_uncorr,
    output wire                 ecc_repair
);

  localparam VOQS = NODES * CLASSES;
  localparam SIW = $clog2(IBUF_CELLS);
  // At least one bit wider than the 8-bit packet cell count
  localparam CNT_W = (SIW > 8) ? SIW + 1 : 9;
  localparam THR_W = 16;
  localparam PCELL_W = 8;
  localparam PAD_W = `GSF_SLOT_W - SIW;
  localparam DESC_W = `GSF_POS_W + `GSF_BCNT_W + `GSF_CRC16_W;
  localparam HDC_W = 2 * SIW + CNT_W + 2;
  localparam WORD_W = THR_W + HDC_W;
  localparam ARG_W = 2 * SIW + PCELL_W;

  // VOQ state word fields. MID is set while the packet at the head has a
  // cell dequeued, and PEND holds a flush until that packet has left.
  localparam HEAD_LSB = 0;
  localparam TAIL_LSB = SIW;
  localparam CNT_LSB = 2 * SIW;
  localparam MID_BIT = 2 * SIW + CNT_W;
  localparam PEND_BIT = MID_BIT + 1;
  localparam THR_LSB = HDC_W;

  // Pipeline operations
  localparam OP_W = 3;
  localparam [OP_W-1:0] OP_ADM = 3'd0;
  localparam [OP_W-1:0] OP_SPL = 3'd1;
  localparam [OP_W-1:0] OP_DEQ = 3'd2;
  localparam [OP_W-1:0] OP_FLUSH = 3'd3;
  localparam [OP_W-1:0] OP_IND_RD = 3'd4;
  localparam [OP_W-1:0] OP_IND_WR = 3'd5;

  localparam [CNT_W-1:0] CNT_ONE = {{(CNT_W - 1) {1'b0}}, 1'b1};
  localparam [THR_W-1:0] THR_INIT = IBUF_CELLS[THR_W-1:0];

  // ----------------------------------------------------------------------------
  // Initialization walk over every RAM word
  // ----------------------------------------------------------------------------
  reg  [SIW-1:0] init_index_reg;
  reg            init_done_reg;
  wire           init_active = !init_done_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      init_index_reg <= {SIW{1'b0}};
      init_done_reg  <= 1'b0;
    end else if (init_active) begin
      init_index_reg <= init_index_reg + 1'b1;
      if (init_index_reg == IBUF_CELLS[SIW-1:0] - 1'b1) begin
        init_done_reg <= 1'b1;
      end
    end
  end

  assign init_done = init_done_reg;

  // ----------------------------------------------------------------------------
  // Request buffers
  // ----------------------------------------------------------------------------
  // Every request port other than the dequeue lands in a small FIFO, so its
  // ready is a flop and the issue choice below reads registered requests.
  localparam SPL_W = VOQ_W + 2 * SIW + PCELL_W;
  localparam LNK_W = 2 * SIW + DESC_W;
  localparam DROP_W = 2 * SIW + PCELL_W;
  localparam IND_W = 1 + VOQ_W + THR_W;

  wire              spl_full;
  wire              spl_empty;
  wire              spl_pop;
  wire [ SPL_W-1:0] spl_head_word;
  wire              adm_full;
  wire              adm_empty;
  wire              adm_pop;
  wire [ VOQ_W-1:0] adm_voq;
  wire              lnk_full;
  wire              lnk_empty;
  wire              lnk_pop;
  wire [ LNK_W-1:0] lnk_head_word;
  wire              drop_full;
  wire              drop_empty;
  wire              drop_pop;
  wire [DROP_W-1:0] drop_head_word;
  wire              flush_full;
  wire              flush_empty;
  wire              flush_pop;
  wire [ VOQ_W-1:0] flush_voq_held;
  wire              ind_full;
  wire              ind_empty;
  wire              ind_pop;
  wire [ IND_W-1:0] ind_head_word;

  // Splices wait in a two-entry queue whose entries are both visible, because
  // an admission check counts the cells of buffered splices of its VOQ
  reg               spl_first_valid_reg;
  reg               spl_second_valid_reg;
  reg  [ SPL_W-1:0] spl_first_reg;
  reg  [ SPL_W-1:0] spl_second_reg;
  wire              spl_push = spl_valid && spl_ready;
  wire [ SPL_W-1:0] spl_word = {spl_voq, spl_tail[SIW-1:0], spl_head[SIW-1:0], spl_cells};

  always @(posedge clk) begin
    if (!rst_n) begin
      spl_first_valid_reg  <= 1'b0;
      spl_second_valid_reg <= 1'b0;
    end else if (spl_pop) begin
      spl_first_valid_reg  <= spl_second_valid_reg || spl_push;
      spl_second_valid_reg <= spl_second_valid_reg && spl_push;
    end else if (spl_push) begin
      spl_first_valid_reg  <= 1'b1;
      spl_second_valid_reg <= spl_first_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (spl_pop) begin
      spl_first_reg <= spl_second_valid_reg ? spl_second_reg : spl_word;
    end else if (spl_push && !spl_first_valid_reg) begin
      spl_first_reg <= spl_word;
    end
    if (spl_push && (spl_pop ? spl_second_valid_reg : spl_first_valid_reg)) begin
      spl_second_reg <= spl_word;
    end
  end

  assign spl_full      = spl_second_valid_reg;
  assign spl_empty     = !spl_first_valid_reg;
  assign spl_head_word = spl_first_reg;

  /* verilator lint_off PINCONNECTEMPTY */

  gsf_fifo #(
      .WIDTH(VOQ_W),
      .DEPTH(1)
  ) u_adm_buf (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (adm_req_valid && adm_req_ready),
      .push_data(adm_req_voq),
      .full     (adm_full),
      .pop      (adm_pop),
      .pop_data (adm_voq),
      .empty    (adm_empty),
      .count    ()
  );

  gsf_fifo #(
      .WIDTH(LNK_W),
      .DEPTH(2)
  ) u_lnk_buf (
      .clk(clk),
      .rst_n(rst_n),
      .push(lnk_wr_valid && lnk_wr_ready),
      .push_data({lnk_wr_crc, lnk_wr_bcnt, lnk_wr_pos, lnk_wr_next[SIW-1:0], lnk_wr_slot[SIW-1:0]}),
      .full(lnk_full),
      .pop(lnk_pop),
      .pop_data(lnk_head_word),
      .empty(lnk_empty),
      .count()
  );

  gsf_fifo #(
      .WIDTH(DROP_W),
      .DEPTH(1)
  ) u_drop_buf (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (drop_valid && drop_ready),
      .push_data({drop_tail[SIW-1:0], drop_head[SIW-1:0], drop_cells}),
      .full     (drop_full),
      .pop      (drop_pop),
      .pop_data (drop_head_word),
      .empty    (drop_empty),
      .count    ()
  );

  gsf_fifo #(
      .WIDTH(VOQ_W),
      .DEPTH(1)
  ) u_flush_buf (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (flush_valid && flush_ready),
      .push_data(flush_voq),
      .full     (flush_full),
      .pop      (flush_pop),
      .pop_data (flush_voq_held),
      .empty    (flush_empty),
      .count    ()
  );

  gsf_fifo #(
      .WIDTH(IND_W),
      .DEPTH(1)
  ) u_ind_buf (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (ind_req_valid && ind_req_ready),
      .push_data({ind_req_write, ind_req_voq, ind_req_wdata}),
      .full     (ind_full),
      .pop      (ind_pop),
      .pop_data (ind_head_word),
      .empty    (ind_empty),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign spl_ready     = init_done_reg && !spl_full;
  assign adm_req_ready = init_done_reg && !adm_full;
  assign lnk_wr_ready  = init_done_reg && !lnk_full;
  assign drop_ready    = init_done_reg && !drop_full;
  assign flush_ready   = init_done_reg && !flush_full;
  assign ind_req_ready = init_done_reg && !ind_full;

  wire [  VOQ_W-1:0] spl_q_voq = spl_head_word[PCELL_W+2*SIW+:VOQ_W];
  wire [    SIW-1:0] spl_q_tail = spl_head_word[PCELL_W+SIW+:SIW];
  wire [    SIW-1:0] spl_q_head = spl_head_word[PCELL_W+:SIW];
  wire [PCELL_W-1:0] spl_q_cells = spl_head_word[0+:PCELL_W];
  wire [    SIW-1:0] drop_q_head = drop_head_word[PCELL_W+:SIW];
  wire [    SIW-1:0] drop_q_tail = drop_head_word[PCELL_W+SIW+:SIW];
  wire [PCELL_W-1:0] drop_q_cells = drop_head_word[0+:PCELL_W];
  wire               ind_q_write = ind_head_word[VOQ_W+THR_W];
  wire [  VOQ_W-1:0] ind_q_voq = ind_head_word[THR_W+:VOQ_W];
  wire [  THR_W-1:0] ind_q_wdata = ind_head_word[0+:THR_W];

  // ----------------------------------------------------------------------------
  // Operation choice (S0)
  // ----------------------------------------------------------------------------
  wire               drop_take;
  wire               flush_link_pending;
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire               flush_link_full;
  /* verilator lint_on UNUSEDSIGNAL */
  reg                s1_valid_reg;
  reg  [   OP_W-1:0] s1_op_reg;
  reg  [  VOQ_W-1:0] s1_voq_reg;

  // An operation other than a dequeue waits one cycle behind a dequeue of its
  // VOQ, because that dequeue's new head and position are known only in S3.
  // A splice or drop also waits for the segmenter's link entries, buffered or
  // still offered, because they belong to cells of that packet.
  wire               s1_deq = s1_valid_reg && (s1_op_reg == OP_DEQ);
  wire               spl_behind = s1_deq && (s1_voq_reg == spl_q_voq);
  wire               adm_behind = s1_deq && (s1_voq_reg == adm_voq);
  wire               flush_behind = s1_deq && (s1_voq_reg == flush_voq_held);
  wire               ind_behind = s1_deq && (s1_voq_reg == ind_q_voq);
  wire               entries_out = !lnk_empty || lnk_wr_valid;

  wire               drop_offer = init_done_reg && !drop_empty && !entries_out;
  wire               s0_open = init_done_reg && !deq_valid;
  wire               spl_want = !spl_empty && !entries_out && !spl_behind;
  wire               adm_want = !adm_empty && !adm_behind;
  wire               flush_want = !flush_empty && !flush_link_pending && !flush_behind;
  wire               ind_want = !ind_empty && !ind_behind;
  wire               s0_deq = init_done_reg && deq_valid;
  wire               s0_spl = s0_open && spl_want;
  wire               s0_adm = s0_open && !spl_want && adm_want;
  wire               s0_flush = s0_open && !spl_want && !adm_want && flush_want;
  wire               s0_ind = s0_open && !spl_want && !adm_want && !flush_want && ind_want;
  wire               s0_go = s0_deq || s0_spl || s0_adm || s0_flush || s0_ind;

  assign spl_pop   = s0_spl;
  assign adm_pop   = s0_adm;
  assign flush_pop = s0_flush;
  assign ind_pop   = s0_ind;
  assign drop_pop  = drop_take;

  reg [ OP_W-1:0] s0_op;
  reg [VOQ_W-1:0] s0_voq;
  reg [ARG_W-1:0] s0_arg;

  always @(*) begin
    s0_op  = OP_ADM;
    s0_voq = adm_voq;
    s0_arg = {ARG_W{1'b0}};
    if (s0_deq) begin
      s0_op  = OP_DEQ;
      s0_voq = deq_voq;
    end else if (s0_spl) begin
      s0_op  = OP_SPL;
      s0_voq = spl_q_voq;
      s0_arg = {spl_q_tail, spl_q_head, spl_q_cells};
    end else if (s0_flush) begin
      s0_op  = OP_FLUSH;
      s0_voq = flush_voq_held;
    end else if (s0_ind) begin
      s0_op  = ind_q_write ? OP_IND_WR : OP_IND_RD;
      s0_voq = ind_q_voq;
      s0_arg = {{(ARG_W - THR_W) {1'b0}}, ind_q_wdata};
    end
  end

  // ----------------------------------------------------------------------------
  // VOQ state RAMs: head, tail, count and flags mirrored, threshold plain
  // ----------------------------------------------------------------------------
  wire              st_wr_req;
  wire              st_rd_req;
  wire [ VOQ_W-1:0] st_wr_addr;
  wire [WORD_W-1:0] st_wr_word;
  wire [ HDC_W-1:0] hdc_rdata;
  wire [ THR_W-1:0] thr_rdata;
  wire              hdc_corr;
  wire              hdc_uncorr;
  wire              hdc_repair;
  wire              thr_corr;
  wire              thr_uncorr;

  /* verilator lint_off PINCONNECTEMPTY */
  gsf_ram_mirror_2p #(
      .DEPTH (VOQS),
      .DATA_W(HDC_W)
  ) u_hdc (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd_req       (st_rd_req),
      .rd_addr      (s0_voq),
      .rvalid       (),
      .rdata        (hdc_rdata),
      .rd_err_corr  (),
      .rd_err_uncorr(),
      .wr_req       (st_wr_req),
      .wr_addr      (st_wr_addr),
      .wr_data      (st_wr_word[HDC_W-1:0]),
      .scrub_en     (scrub_en && init_done_reg),
      .err_corr     (hdc_corr),
      .err_uncorr   (hdc_uncorr),
      .err_repair   (hdc_repair)
  );

  gsf_ram_2p #(
      .DEPTH (VOQS),
      .DATA_W(THR_W)
  ) u_thr (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd_req       (st_rd_req),
      .rd_addr      (s0_voq),
      .rvalid       (),
      .rdata        (thr_rdata),
      .rd_err_corr  (),
      .rd_err_uncorr(),
      .wr_req       (st_wr_req),
      .wr_addr      (st_wr_addr),
      .wr_data      (st_wr_word[THR_LSB+:THR_W]),
      .scrub_en     (scrub_en && init_done_reg),
      .err_corr     (thr_corr),
      .err_uncorr   (thr_uncorr)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ----------------------------------------------------------------------------
  // Pipeline registers
  // ----------------------------------------------------------------------------
  reg  [       ARG_W-1:0] s1_arg_reg;

  reg                     s2_valid_reg;
  reg  [        OP_W-1:0] s2_op_reg;
  reg  [       VOQ_W-1:0] s2_voq_reg;
  reg  [      WORD_W-1:0] s2_word_reg;
  reg                     s2_real_reg;
  reg                     s2_more_reg;
  reg  [         SIW-1:0] s2_first_reg;
  reg  [       CNT_W-1:0] s2_aux_reg;

  reg                     s3_valid_reg;
  reg  [        OP_W-1:0] s3_op_reg;
  reg  [       VOQ_W-1:0] s3_voq_reg;
  reg  [      WORD_W-1:0] s3_word_reg;
  reg                     s3_real_reg;
  reg  [         SIW-1:0] s3_first_reg;
  reg  [       CNT_W-1:0] s3_aux_reg;

  reg                     s4_valid_reg;
  reg  [       VOQ_W-1:0] s4_voq_reg;
  reg  [      WORD_W-1:0] s4_word_reg;
  reg                     s4_ne_reg;

  // Link RAM read data, valid in S2 for a dequeue and registered into S3
  wire [         SIW-1:0] nxt_rdata;
  wire [  `GSF_POS_W-1:0] dsc_pos;
  wire [ `GSF_BCNT_W-1:0] dsc_bcnt;
  wire [`GSF_CRC16_W-1:0] dsc_crc;
  wire                    dsc_rd_uncorr;
  reg  [         SIW-1:0] s3_next_reg;
  reg  [      DESC_W-1:0] s3_desc_reg;
  reg                     s3_uncorr_reg;

  // ----------------------------------------------------------------------------
  // Dequeue results in S3
  // ----------------------------------------------------------------------------
  // The new head comes from the link RAM read issued in S1. A dequeue that
  // sends the last cell of its packet while a flush is pending removes the
  // rest of the list here. A list that runs out ends the packet as well, so
  // a position bit hit by an uncorrectable error can't hold a flush.
  wire                    s3_deq_real = s3_valid_reg && (s3_op_reg == OP_DEQ) && s3_real_reg;
  wire                    s3_pend = s3_word_reg[PEND_BIT];
  wire                    s3_pos_last = s3_desc_reg[`GSF_POS_LAST];
  wire                    s3_end = s3_pos_last || (s3_aux_reg == {CNT_W{1'b0}});
  wire                    deq_remove = s3_deq_real && s3_pend && s3_end;
  wire                    flush_remove = s3_valid_reg && (s3_op_reg == OP_FLUSH) && s3_real_reg;
  wire                    remove = deq_remove || flush_remove;
  reg  [      WORD_W-1:0] s3_final;

  always @(*) begin
    s3_final = s3_word_reg;
    if (s3_deq_real) begin
      s3_final[HEAD_LSB+:SIW] = s3_next_reg;
      s3_final[MID_BIT]       = !s3_end;
    end
    if (deq_remove) begin
      s3_final[CNT_LSB+:CNT_W] = {CNT_W{1'b0}};
      s3_final[MID_BIT]        = 1'b0;
      s3_final[PEND_BIT]       = 1'b0;
    end
  end

  // ne follows a splice onto an empty list, and a dequeue inside a packet
  // whose flush is pending, which had reported no cells left
  wire s3_ne = s3_valid_reg && (((s3_op_reg == OP_SPL) && !s3_real_reg) ||
      (s3_deq_real && s3_pend && !s3_end));

  // ----------------------------------------------------------------------------
  // Forwarding into S1
  // ----------------------------------------------------------------------------
  wire s2_match = s2_valid_reg && (s2_voq_reg == s1_voq_reg);
  wire s3_match = s3_valid_reg && (s3_voq_reg == s1_voq_reg);
  wire s4_match = s4_valid_reg && (s4_voq_reg == s1_voq_reg);

  reg [WORD_W-1:0] s1_word;

  always @(*) begin
    if (s2_match) begin
      s1_word = s2_word_reg;
    end else if (s3_match) begin
      s1_word = s3_final;
    end else if (s4_match) begin
      s1_word = s4_word_reg;
    end else begin
      s1_word = {thr_rdata, hdc_rdata};
    end
  end

  // ----------------------------------------------------------------------------
  // Operation in S1
  // ----------------------------------------------------------------------------
  wire [SIW-1:0] s1_tail = s1_word[TAIL_LSB+:SIW];
  wire [CNT_W-1:0] s1_cnt = s1_word[CNT_LSB+:CNT_W];
  wire [THR_W-1:0] s1_thr = s1_word[THR_LSB+:THR_W];
  wire s1_mid = s1_word[MID_BIT];
  wire s1_pend = s1_word[PEND_BIT];
  wire s1_empty = (s1_cnt == {CNT_W{1'b0}});
  wire [PCELL_W-1:0] s1_cells = s1_arg_reg[0+:PCELL_W];
  wire [SIW-1:0] s1_spl_head = s1_arg_reg[PCELL_W+:SIW];
  wire [SIW-1:0] s1_spl_tail = s1_arg_reg[PCELL_W+SIW+:SIW];

  // Cells accepted ahead of the check and not yet on the list: splices still
  // buffered and the segmenter's packet not yet handed over
  wire [PCELL_W-1:0] ahead_first = (spl_first_valid_reg &&
      (spl_first_reg[PCELL_W+2*SIW+:VOQ_W] == s1_voq_reg)) ? spl_first_reg[0+:PCELL_W] :
      {PCELL_W{1'b0}};
  wire [PCELL_W-1:0] ahead_second = (spl_second_valid_reg &&
      (spl_second_reg[PCELL_W+2*SIW+:VOQ_W] == s1_voq_reg)) ? spl_second_reg[0+:PCELL_W] :
      {PCELL_W{1'b0}};
  wire [PCELL_W-1:0] ahead_held = (held_valid && (held_voq == s1_voq_reg)) ? held_cells :
      {PCELL_W{1'b0}};
  wire [CNT_W:0] adm_ahead = {{(CNT_W + 1 - PCELL_W) {1'b0}}, ahead_first} +
      {{(CNT_W + 1 - PCELL_W) {1'b0}}, ahead_second} + {{(CNT_W + 1 - PCELL_W) {1'b0}}, ahead_held};

  reg [WORD_W-1:0] s1_next;
  reg s1_real;
  reg s1_more;
  reg [CNT_W-1:0] s1_aux;

  always @(*) begin
    s1_next = s1_word;
    s1_real = 1'b0;
    s1_more = 1'b0;
    s1_aux  = s1_cnt;
    case (s1_op_reg)
      OP_ADM: begin
        s1_real = {{(THR_W - CNT_W) {1'b0}}, s1_cnt} + {{(THR_W - CNT_W - 1) {1'b0}}, adm_ahead} <
            s1_thr;
      end
      OP_SPL: begin
        s1_real = !s1_empty;
        s1_aux = {{(CNT_W - PCELL_W) {1'b0}}, s1_cells};
        s1_next[TAIL_LSB+:SIW] = s1_spl_tail;
        s1_next[CNT_LSB+:CNT_W] = s1_cnt + {{(CNT_W - PCELL_W) {1'b0}}, s1_cells};
        if (s1_empty) begin
          s1_next[HEAD_LSB+:SIW] = s1_spl_head;
          s1_next[MID_BIT]       = 1'b0;
        end
      end
      // A dequeue of a VOQ with a flush pending reports no cells left, so
      // the scheduler waits for ne before it picks the VOQ again
      OP_DEQ: begin
        s1_real = !s1_empty;
        s1_more = !s1_empty && (s1_cnt != CNT_ONE) && !s1_pend;
        if (!s1_empty) begin
          s1_next[CNT_LSB+:CNT_W] = s1_cnt - CNT_ONE;
          s1_aux = s1_cnt - CNT_ONE;
        end
      end
      // Inside a packet the flush is held until its last cell has left
      OP_FLUSH: begin
        if (s1_mid && !s1_empty) begin
          s1_next[PEND_BIT] = 1'b1;
        end else begin
          s1_real = 1'b1;
          s1_next[CNT_LSB+:CNT_W] = {CNT_W{1'b0}};
        end
      end
      OP_IND_WR: begin
        s1_next[THR_LSB+:THR_W] = s1_arg_reg[0+:THR_W];
      end
      default: begin
      end
    endcase
  end

  // ----------------------------------------------------------------------------
  // Pipeline advance
  // ----------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
      s2_valid_reg <= 1'b0;
      s3_valid_reg <= 1'b0;
      s4_valid_reg <= 1'b0;
      s4_ne_reg    <= 1'b0;
    end else begin
      s1_valid_reg <= s0_go;
      s2_valid_reg <= s1_valid_reg;
      s3_valid_reg <= s2_valid_reg;
      s4_valid_reg <= s3_valid_reg;
      s4_ne_reg    <= s3_ne;
    end
  end

  always @(posedge clk) begin
    s1_op_reg    <= s0_op;
    s1_voq_reg   <= s0_voq;
    s1_arg_reg   <= s0_arg;

    s2_op_reg    <= s1_op_reg;
    s2_voq_reg   <= s1_voq_reg;
    s2_word_reg  <= s1_next;
    s2_real_reg  <= s1_real;
    s2_more_reg  <= s1_more;
    s2_first_reg <= s1_spl_head;
    s2_aux_reg   <= s1_aux;

    s3_op_reg    <= s2_op_reg;
    s3_voq_reg   <= s2_voq_reg;
    s3_word_reg  <= s2_word_reg;
    s3_real_reg  <= s2_real_reg;
    s3_first_reg <= s2_first_reg;
    s3_aux_reg   <= s2_aux_reg;
    s3_next_reg  <= nxt_rdata;
    s3_desc_reg  <= {dsc_crc, dsc_bcnt, dsc_pos};
    s3_uncorr_reg <= dsc_rd_uncorr;

    s4_voq_reg   <= s3_voq_reg;
    s4_word_reg  <= s3_final;
  end

  // ----------------------------------------------------------------------------
  // State write in S3
  // ----------------------------------------------------------------------------
  wire s3_writes = s3_valid_reg && ((s3_op_reg == OP_SPL) || s3_deq_real ||
      (s3_op_reg == OP_FLUSH) || (s3_op_reg == OP_IND_WR));
  wire [VOQ_W-1:0] init_voq = init_index_reg[VOQ_W-1:0];
  wire init_state = init_active && (init_index_reg < VOQS[SIW-1:0]);

  assign st_wr_req  = init_state || s3_writes;

  // The macros return garbage for a word read while it is written, and the
  // wrapper would flag it. S1 takes that word from S4 anyway, so the read is
  // skipped.
  assign st_rd_req  = s0_go && !(s3_writes && (s3_voq_reg == s0_voq));
  assign st_wr_addr = init_active ? init_voq : s3_voq_reg;
  assign st_wr_word = init_active ? {THR_INIT, {HDC_W{1'b0}}} : s3_final;

  // ----------------------------------------------------------------------------
  // Link RAMs, cursor port and chain walkers
  // ----------------------------------------------------------------------------
  wire             s2_deq_real = s2_valid_reg && (s2_op_reg == OP_DEQ) && s2_real_reg;
  wire             s2_spl = s2_valid_reg && (s2_op_reg == OP_SPL);
  wire             s1_spl = s1_valid_reg && (s1_op_reg == OP_SPL);
  wire [      1:0] walk_push_valid;
  wire [2*SIW-1:0] walk_push_slot;
  wire [      1:0] walk_push_ready;
  wire [  SIW-1:0] cur_rsp_next_short;
  wire             nxt_corr;
  wire             nxt_uncorr;
  wire             nxt_repair;
  wire             dsc_corr;
  wire             dsc_uncorr;
  wire             pcl_corr;
  wire             pcl_uncorr;
  wire             pnx_corr;
  wire             pnx_uncorr;
  wire             pnx_repair;

  gsf_voq_link #(
      .IBUF_CELLS(IBUF_CELLS),
      .SIW       (SIW),
      .CNT_W     (CNT_W)
  ) u_link (
      .clk               (clk),
      .rst_n             (rst_n),
      .scrub_en          (scrub_en),
      .init_active       (init_active),
      .init_index        (init_index_reg),
      .init_done         (init_done_reg),
      .deq_rd            (s1_deq),
      .deq_rd_slot       (s1_word[HEAD_LSB+:SIW]),
      .spl_use           (s1_spl),
      .spl_link          (s1_spl && !s1_empty),
      .spl_link_slot     (s1_tail),
      .spl_link_data     (s1_spl_head),
      .spl_pkt           (s2_spl),
      .spl_first         (s2_first_reg),
      .spl_cells         (s2_aux_reg[PCELL_W-1:0]),
      .nxt_rdata         (nxt_rdata),
      .dsc_pos           (dsc_pos),
      .dsc_bcnt          (dsc_bcnt),
      .dsc_crc           (dsc_crc),
      .dsc_rd_uncorr     (dsc_rd_uncorr),
      .lnk_wr_valid      (!lnk_empty),
      .lnk_wr_ready      (lnk_pop),
      .lnk_wr_slot       (lnk_head_word[0+:SIW]),
      .lnk_wr_next       (lnk_head_word[SIW+:SIW]),
      .lnk_wr_pos        (lnk_head_word[2*SIW+:`GSF_POS_W]),
      .lnk_wr_bcnt       (lnk_head_word[2*SIW+`GSF_POS_W+:`GSF_BCNT_W]),
      .lnk_wr_crc        (lnk_head_word[2*SIW+`GSF_POS_W+`GSF_BCNT_W+:`GSF_CRC16_W]),
      .cur_req_valid     (cur_req_valid),
      .cur_req_ready     (cur_req_ready),
      .cur_req_write     (cur_req_write),
      .cur_req_slot      (cur_req_slot[SIW-1:0]),
      .cur_req_next      (cur_req_next[SIW-1:0]),
      .cur_rsp_valid     (cur_rsp_valid),
      .cur_rsp_cells     (cur_rsp_cells),
      .cur_rsp_next      (cur_rsp_next_short),
      .drop_valid        (drop_offer),
      .drop_take         (drop_take),
      .drop_head         (drop_q_head),
      .drop_tail         (drop_q_tail),
      .drop_cells        (drop_q_cells),
      .flush_load        (remove),
      .flush_head        (s3_final[HEAD_LSB+:SIW]),
      .flush_tail        (s3_final[TAIL_LSB+:SIW]),
      .flush_cells       (s3_aux_reg),
      .flush_link_pending(flush_link_pending),
      .flush_link_full   (flush_link_full),
      .push_valid        (walk_push_valid),
      .push_slot         (walk_push_slot),
      .push_ready        (walk_push_ready),
      .nxt_corr          (nxt_corr),
      .nxt_uncorr        (nxt_uncorr),
      .nxt_repair        (nxt_repair),
      .dsc_corr          (dsc_corr),
      .dsc_uncorr        (dsc_uncorr),
      .pcl_corr          (pcl_corr),
      .pcl_uncorr        (pcl_uncorr),
      .pnx_corr          (pnx_corr),
      .pnx_uncorr        (pnx_uncorr),
      .pnx_repair        (pnx_repair)
  );

  assign cur_rsp_next      = {{PAD_W{1'b0}}, cur_rsp_next_short};

  // ----------------------------------------------------------------------------
  // S2 responses: count, admission, indirect access
  // ----------------------------------------------------------------------------
  assign deq_cnt_valid     = s2_valid_reg && (s2_op_reg == OP_DEQ);
  assign deq_cnt_voq       = s2_voq_reg;
  assign deq_cnt_more      = s2_more_reg;
  assign deq_real          = s2_deq_real;

  assign adm_rsp_valid     = s2_valid_reg && (s2_op_reg == OP_ADM);
  assign adm_rsp_accept    = s2_real_reg;

  assign ind_rsp_valid     = s2_valid_reg && ((s2_op_reg == OP_IND_RD) || (s2_op_reg == OP_IND_WR));
  assign ind_rsp_threshold = s2_word_reg[THR_LSB+:THR_W];
  assign ind_rsp_occupancy = {{(16 - CNT_W) {1'b0}}, s2_word_reg[CNT_LSB+:CNT_W]};

  // ----------------------------------------------------------------------------
  // S3 packet notice and position, S4 non-empty notice
  // ----------------------------------------------------------------------------
  assign pkt_valid         = s3_valid_reg && (s3_op_reg == OP_SPL);
  assign pkt_voq           = s3_voq_reg;
  assign pkt_first         = {{PAD_W{1'b0}}, s3_first_reg};
  assign pkt_cells         = s3_aux_reg[PCELL_W-1:0];
  assign deq_last          = s3_deq_real && s3_pos_last;

  assign ne_valid          = s4_ne_reg;
  assign ne_voq            = s4_voq_reg;

  // ----------------------------------------------------------------------------
  // S4 dequeue descriptor
  // ----------------------------------------------------------------------------
  reg              deq_rsp_valid_reg;
  reg [   SIW-1:0] deq_rsp_slot_reg;
  reg [DESC_W-1:0] deq_rsp_desc_reg;
  reg              deq_rsp_uncorr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      deq_rsp_valid_reg <= 1'b0;
    end else begin
      deq_rsp_valid_reg <= s3_valid_reg && (s3_op_reg == OP_DEQ);
    end
  end

  // An empty dequeue answers with a null descriptor (byte count zero)
  always @(posedge clk) begin
    if (s3_valid_reg && (s3_op_reg == OP_DEQ)) begin
      deq_rsp_slot_reg   <= s3_real_reg ? s3_word_reg[HEAD_LSB+:SIW] : {SIW{1'b0}};
      deq_rsp_desc_reg   <= s3_real_reg ? s3_desc_reg : {DESC_W{1'b0}};
      deq_rsp_uncorr_reg <= s3_real_reg && s3_uncorr_reg;
    end
  end

  assign deq_rsp_valid = deq_rsp_valid_reg;
  assign deq_rsp_slot = {{PAD_W{1'b0}}, deq_rsp_slot_reg};
  assign deq_rsp_pos = deq_rsp_desc_reg[0+:`GSF_POS_W];
  assign deq_rsp_bcnt = deq_rsp_desc_reg[`GSF_POS_W+:`GSF_BCNT_W];
  assign deq_rsp_crc = deq_rsp_desc_reg[`GSF_POS_W+`GSF_BCNT_W+:`GSF_CRC16_W];

  // The transmitter sends a cell with an unreliable payload CRC-16 as zeros
  assign deq_rsp_uncorr = deq_rsp_uncorr_reg;

  // ----------------------------------------------------------------------------
  // Flush completion, in order with packet notices
  // ----------------------------------------------------------------------------
  assign flush_done_valid = remove;
  assign flush_done_voq = s3_voq_reg;
  assign flush_done_cells = {{(16 - CNT_W) {1'b0}}, s3_aux_reg};

  // ----------------------------------------------------------------------------
  // Free FIFO and control pool
  // ----------------------------------------------------------------------------
  wire [SIW-1:0] free_slot_short;
  wire [SIW-1:0] free_second_short;
  wire [SIW-1:0] cpool_slot_short;
  wire [  SIW:0] free_count_short;
  wire           free_corr;
  wire           free_uncorr;
  wire           free_repair;

  gsf_voq_free #(
      .LINKS     (LINKS),
      .IBUF_CELLS(IBUF_CELLS),
      .CTRL_SLOTS(CTRL_SLOTS)
  ) u_free (
      .clk              (clk),
      .rst_n            (rst_n),
      .scrub_en         (scrub_en),
      .init_active      (init_active),
      .init_index       (init_index_reg),
      .init_done        (init_done_reg),
      .free_valid       (free_valid),
      .free_slot        (free_slot_short),
      .free_second_valid(free_second_valid),
      .free_second_slot (free_second_short),
      .free_pop         (free_pop),
      .walk_push_valid  (walk_push_valid),
      .walk_push_ready  (walk_push_ready),
      .walk_push_slot   (walk_push_slot),
      .rel_valid        (rel_valid),
      .rel_ready        (rel_ready),
      .rel_slot         (rel_slot),
      .rel_ctrl         (rel_ctrl),
      .cpool_valid      (cpool_valid),
      .cpool_slot       (cpool_slot_short),
      .cpool_pop        (cpool_pop),
      .free_count       (free_count_short),
      .err_corr         (free_corr),
      .err_uncorr       (free_uncorr),
      .err_repair       (free_repair)
  );

  assign free_slot = {{PAD_W{1'b0}}, free_slot_short};
  assign free_second_slot = {{PAD_W{1'b0}}, free_second_short};
  assign cpool_slot = {{PAD_W{1'b0}}, cpool_slot_short};
  assign free_count = {{PAD_W{1'b0}}, free_count_short};

  // Upper slot bits are zero in the small build
  generate
    if (PAD_W > 0) begin : gen_pad
      wire unused_slot_bits = ^{lnk_wr_slot[`GSF_SLOT_W-1:SIW], lnk_wr_next[`GSF_SLOT_W-1:SIW],
          spl_head[`GSF_SLOT_W-1:SIW], spl_tail[`GSF_SLOT_W-1:SIW], drop_head[`GSF_SLOT_W-1:SIW],
          drop_tail[`GSF_SLOT_W-1:SIW],
          cur_req_slot[`GSF_SLOT_W-1:SIW], cur_req_next[`GSF_SLOT_W-1:SIW]};
    end
  endgenerate

  // ----------------------------------------------------------------------------
  // ECC events
  // ----------------------------------------------------------------------------
  assign ecc_corr = hdc_corr || thr_corr || nxt_corr || dsc_corr || pcl_corr || pnx_corr ||
      free_corr;
  assign ecc_uncorr = hdc_uncorr || thr_uncorr || nxt_uncorr || dsc_uncorr || pcl_uncorr ||
      pnx_uncorr || free_uncorr;
  assign ecc_repair = hdc_repair || nxt_repair || pnx_repair || free_repair;

endmodule
