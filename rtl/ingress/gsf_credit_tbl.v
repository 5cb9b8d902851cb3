// ============================================================================
// gsf_credit_tbl.v
// Per-VOQ request cursor, demand and credit balance
// ============================================================================
`include "gsf_defs.vh"

module gsf_credit_tbl #(
    parameter NODES   = 16,
    parameter CLASSES = 4,
    parameter VOQ_W   = $clog2(NODES * CLASSES)
) (
    input  wire                   clk,
    input  wire                   rst_n,
    output wire                   init_done,
    input  wire                   scrub_en,
    input  wire [           15:0] cfg_age_time,
    input  wire [           15:0] cfg_refresh_time,
    input  wire                   pkt_valid,
    input  wire [      VOQ_W-1:0] pkt_voq,
    input  wire [`GSF_SLOT_W-1:0] pkt_first,
    input  wire [            7:0] pkt_cells,
    output wire                   cur_req_valid,
    input  wire                   cur_req_ready,
    output wire                   cur_req_write,
    output wire [`GSF_SLOT_W-1:0] cur_req_slot,
    output wire [`GSF_SLOT_W-1:0] cur_req_next,
    input  wire                   cur_rsp_valid,
    input  wire [            7:0] cur_rsp_cells,
    input  wire [`GSF_SLOT_W-1:0] cur_rsp_next,
    input  wire                   flush_done_valid,
    input  wire [      VOQ_W-1:0] flush_done_voq,
    input  wire [           15:0] flush_done_cells,
    input  wire                   cdq_valid,
    input  wire [      VOQ_W-1:0] cdq_voq,
    input  wire                   cdq_real,
    input  wire                   cdq_last,
    output wire                   cdq_rsp_valid,
    output wire [      VOQ_W-1:0] cdq_rsp_voq,
    output wire [`GSF_FSEQ_W-1:0] cdq_rsp_fseq,
    output wire                   cdq_rsp_more,
    output wire                   bal_valid,
    output wire [      VOQ_W-1:0] bal_voq,
    output wire                   bal_clr_valid,
    output wire [      VOQ_W-1:0] bal_clr_voq,
    output wire                   ce_out_valid,
    input  wire                   ce_out_ready,
    output wire [`GSF_CENT_W-1:0] ce_out,
    input  wire                   ce_in_valid,
    output wire                   ce_in_ready,
    input  wire [`GSF_CENT_W-1:0] ce_in,
    output wire [      NODES-1:0] dest_frozen,
    output wire                   resync_req_valid,
    output wire [`GSF_NODE_W-1:0] resync_req_peer,
    output wire                   ev_grant_late,
    output wire                   ecc_corr,
    output wire                   ecc_uncorr,
    output wire                   ecc_repair
);

  localparam VOQS = NODES * CLASSES;
  localparam CLASS_IW = CLASSES > 1 ? $clog2(CLASSES) : 1;
  localparam NODE_IW = NODES > 1 ? $clog2(NODES) : 1;
  localparam SW = `GSF_SLOT_W;
  localparam CW = `GSF_COUNT_W;
  localparam FW = `GSF_FSEQ_W;
  localparam TW = 16;
  localparam EW = `GSF_CENT_W;

  // Word widths, laid out in gsf_credit_upd. The cursor word is initialized
  // to at-end (bit 0) and the count word to zero.
  localparam CUR_W = 4 + 3 * SW + 8;
  localparam CNT_W = 4 * CW + FW + TW + 5;
  localparam [CUR_W-1:0] CUR_INIT = {{(CUR_W - 1) {1'b0}}, 1'b1};
  localparam N_IN_PACKET = CNT_W - 1;

  // Fields of a count word, for rebuilding one lost to a double-bit error
  localparam N_GRANTED = CW;
  localparam N_FSEQ = 4 * CW;
  localparam N_LAST_USE = N_FSEQ + FW;
  localparam N_FROZEN = N_LAST_USE + TW;

  // The cursor RAM also holds the count word's demand not yet used and its
  // inside-a-packet bit. They fill spare macro columns and are read back
  // only when the count word is uncorrectable.
  localparam COVER_W = 9;
  localparam BACKUP_W = COVER_W + 1;
  localparam CUR_RAM_W = CUR_W + BACKUP_W;
  localparam [CW-1:0] HALF_RANGE = 15'h4000;
  localparam [CW-1:0] COVER_MAX = 15'd511;

  // Operations
  localparam OP_W = 4;
  localparam [OP_W-1:0] OP_DEQ = 4'd0;
  localparam [OP_W-1:0] OP_PKT = 4'd1;
  localparam [OP_W-1:0] OP_FLUSH = 4'd2;
  localparam [OP_W-1:0] OP_GRANT = 4'd3;
  localparam [OP_W-1:0] OP_FREEZE = 4'd4;
  localparam [OP_W-1:0] OP_DONE = 4'd5;
  localparam [OP_W-1:0] OP_CURSOR = 4'd6;
  localparam [OP_W-1:0] OP_SCAN = 4'd7;

  // Queue depths and timing
  localparam EVQ_DEPTH = 4;
  localparam CE_DEPTH = 2;
  localparam CUR_DEPTH = 2;
  localparam RSP_DEPTH = 2;
  localparam RETRY_DEPTH = 2;
  localparam CE_IN_DEPTH = 2;

  // ----------------------------------------------------------------------------
  // Pipeline registers
  // ----------------------------------------------------------------------------
  // An op holds a ce token when an output queue entry is kept free for it,
  // and a cur token likewise for the cursor request queue.
  reg s1_valid_reg;
  reg [OP_W-1:0] s1_op_reg;
  reg [VOQ_W-1:0] s1_voq_reg;
  reg [CW-1:0] s1_count_reg;
  reg [7:0] s1_cells_reg;
  reg [SW-1:0] s1_slot_reg;
  reg [SW-1:0] s1_track_reg;
  reg s1_flag_reg;
  reg s1_visit_reg;
  reg s1_ce_tok_reg;
  reg s1_cur_tok_reg;

  reg s2_valid_reg;
  reg [OP_W-1:0] s2_op_reg;
  reg [VOQ_W-1:0] s2_voq_reg;
  reg [CW-1:0] s2_count_reg;
  reg [7:0] s2_cells_reg;
  reg [SW-1:0] s2_slot_reg;
  reg [SW-1:0] s2_track_reg;
  reg s2_flag_reg;
  reg s2_visit_reg;
  reg s2_ce_tok_reg;
  reg s2_cur_tok_reg;
  reg [CUR_W-1:0] s2_cur_ram_reg;
  reg [CNT_W-1:0] s2_cnt_ram_reg;
  reg [BACKUP_W-1:0] s2_backup_reg;

  reg s3_valid_reg;
  reg [VOQ_W-1:0] s3_voq_reg;
  reg [CUR_W-1:0] s3_cur_reg;
  reg [CNT_W-1:0] s3_cnt_reg;
  reg s3_ce_tok_reg;
  reg s3_cur_tok_reg;
  reg s3_cdq_reg;
  reg s3_deq_real_reg;
  reg [CNT_W-1:0] s3_cnt_final;
  reg [FW-1:0] s3_fseq_reg;
  reg s3_more_reg;
  reg s3_bal_reg;
  reg s3_bal_clr_reg;
  reg s3_ce_push_reg;
  reg [EW-1:0] s3_ce_data_reg;
  reg s3_cur_push_reg;
  reg s3_cur_write_reg;
  reg [SW-1:0] s3_cur_slot_reg;
  reg [SW-1:0] s3_cur_next_reg;
  reg s3_thaw_reg;
  reg s3_late_reg;
  reg s3_defer_reg;
  reg s3_lost_reg;

  // Flush announcement
  reg flush_note_reg;
  reg flush_noted_reg;

  // Words that S3 held in the last two cycles, newest first. The older one
  // is matched a cycle ahead, while it is still the newer one.
  reg hist0_valid_reg;
  reg [VOQ_W-1:0] hist0_voq_reg;
  reg [CUR_W-1:0] hist0_cur_reg;
  reg [CNT_W-1:0] hist0_cnt_reg;
  reg [CUR_W-1:0] hist1_cur_reg;
  reg [CNT_W-1:0] hist1_cnt_reg;

  // S2 operand source, one-hot. SRC_LOST is the RAM word with a count word
  // that failed its SECDED check.
  localparam SRC_W = 5;
  localparam SRC_S3 = 0;
  localparam SRC_HIST0 = 1;
  localparam SRC_HIST1 = 2;
  localparam SRC_RAM = 3;
  localparam SRC_LOST = 4;
  reg [SRC_W-1:0] s2_source_reg;

  // ----------------------------------------------------------------------------
  // Queues
  // ----------------------------------------------------------------------------
  localparam CE_CNT_W = $clog2(CE_DEPTH + 1);
  localparam CUR_CNT_W = $clog2(CUR_DEPTH + 1);

  wire [ CE_CNT_W-1:0] ce_count;
  wire [CUR_CNT_W-1:0] cur_count;
  wire                 rsp_ready;
  wire [    VOQ_W-1:0] rsp_voq;
  wire [       SW-1:0] rsp_track;
  wire [          7:0] rsp_cells;
  wire [       SW-1:0] rsp_next;
  wire                 rsp_pop;
  wire                 read_room;
  wire                 retry_valid;
  wire [    VOQ_W-1:0] retry_voq;
  wire                 retry_pop;
  wire                 init_done_src;
  wire                 ce_head_valid;
  wire [       EW-1:0] ce_head;
  wire                 ce_head_pop;

  gsf_credit_io #(
      .VOQ_W      (VOQ_W),
      .CE_DEPTH   (CE_DEPTH),
      .CUR_DEPTH  (CUR_DEPTH),
      .RSP_DEPTH  (RSP_DEPTH),
      .RETRY_DEPTH(RETRY_DEPTH),
      .CE_IN_DEPTH(CE_IN_DEPTH)
  ) u_io (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_done    (init_done_src),
      .ce_in_valid  (ce_in_valid),
      .ce_in_ready  (ce_in_ready),
      .ce_in        (ce_in),
      .ce_head_valid(ce_head_valid),
      .ce_head      (ce_head),
      .ce_head_pop  (ce_head_pop),
      .s3_voq       (s3_voq_reg),
      .s3_cur_push  (s3_cur_push_reg),
      .s3_cur_write (s3_cur_write_reg),
      .s3_cur_slot  (s3_cur_slot_reg),
      .s3_cur_next  (s3_cur_next_reg),
      .s3_ce_push   (s3_ce_push_reg),
      .s3_ce_data   (s3_ce_data_reg),
      .s3_defer     (s3_defer_reg),
      .cur_req_valid(cur_req_valid),
      .cur_req_ready(cur_req_ready),
      .cur_req_write(cur_req_write),
      .cur_req_slot (cur_req_slot),
      .cur_req_next (cur_req_next),
      .cur_count    (cur_count),
      .cur_rsp_valid(cur_rsp_valid),
      .cur_rsp_cells(cur_rsp_cells),
      .cur_rsp_next (cur_rsp_next),
      .rsp_ready    (rsp_ready),
      .rsp_voq      (rsp_voq),
      .rsp_track    (rsp_track),
      .rsp_cells    (rsp_cells),
      .rsp_next     (rsp_next),
      .rsp_pop      (rsp_pop),
      .read_room    (read_room),
      .ce_out_valid (ce_out_valid),
      .ce_out_ready (ce_out_ready),
      .ce_out       (ce_out),
      .ce_count     (ce_count),
      .retry_valid  (retry_valid),
      .retry_voq    (retry_voq),
      .retry_pop    (retry_pop)
  );

  // ----------------------------------------------------------------------------
  // Token accounting
  // ----------------------------------------------------------------------------
  wire [1:0] ce_tok_flight = {1'b0, s1_ce_tok_reg} + {1'b0, s2_ce_tok_reg} + {1'b0, s3_ce_tok_reg};
  wire [1:0] cur_tok_flight = {1'b0, s1_cur_tok_reg} + {1'b0, s2_cur_tok_reg}
      + {1'b0, s3_cur_tok_reg};
  wire ce_tok_free = ({1'b0, ce_count} + {1'b0, ce_tok_flight}) < CE_DEPTH;
  wire cur_tok_free = ({1'b0, cur_count} + {1'b0, cur_tok_flight}) < CUR_DEPTH;

  // ----------------------------------------------------------------------------
  // Credit entries in
  // ----------------------------------------------------------------------------
  reg [NODES-1:0] frozen_reg;

  wire [2:0] ce_type = ce_head[`GSF_CE_TYPE];
  // The epoch field is informative and the small build uses only the low
  // peer and class bits. A FREEZE brings its epoch stamp in the sequence
  // field instead, because the entry buffer keeps no epoch bits.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`GSF_NODE_W-1:0] ce_peer_field = ce_head[`GSF_CE_PEER];
  wire [`GSF_CLASS_W-1:0] ce_class_field = ce_head[`GSF_CE_CLASS];
  wire [`GSF_EPOCH_W-1:0] ce_epoch_field = ce_head[`GSF_CE_EPOCH];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [`GSF_CE_STAMP_W-1:0] ce_stamp_field = ce_head[`GSF_CE_SEQ_STAMP];
  wire [NODE_IW-1:0] ce_peer = ce_peer_field[NODE_IW-1:0];
  wire [CLASS_IW-1:0] ce_class = ce_class_field[CLASS_IW-1:0];
  wire [VOQ_W-1:0] ce_voq = {ce_peer, ce_class};
  wire ce_is_grant = (ce_type == `GSF_ET_GRANT);
  wire ce_is_done = (ce_type == `GSF_ET_DONE);
  wire ce_is_freeze = (ce_type == `GSF_ET_FREEZE);
  wire [CW-1:0] ce_value = ce_is_grant ? ce_head[`GSF_CE_COUNT] :
      {{(CW - FW) {1'b0}}, ce_head[`GSF_CE_SEQ]};

  // ----------------------------------------------------------------------------
  // Operation sources
  // ----------------------------------------------------------------------------
  wire init_active;
  wire [VOQ_W-1:0] init_index;
  wire [TW-1:0] now;
  wire evq_valid;
  wire evq_is_flush;
  wire [VOQ_W-1:0] evq_voq;
  wire [7:0] evq_cells;
  wire [SW-1:0] evq_slot;
  wire [CW-1:0] evq_flushed;
  wire evq_pop;
  wire fz_accept;
  wire fz_issue;
  wire fz_active;
  wire fz_ready;
  wire fz_again;
  wire [VOQ_W-1:0] fz_voq;
  wire [`GSF_CE_STAMP_W-1:0] fz_stamp;
  wire scan_issue;
  wire scan_want;
  wire [VOQ_W-1:0] scan_index;
  wire refresh_pass;

  gsf_credit_src #(
      .NODES    (NODES),
      .CLASSES  (CLASSES),
      .VOQ_W    (VOQ_W),
      .NODE_IW  (NODE_IW),
      .EVQ_DEPTH(EVQ_DEPTH)
  ) u_src (
      .clk             (clk),
      .rst_n           (rst_n),
      .init_active     (init_active),
      .init_index      (init_index),
      .init_done       (init_done_src),
      .now             (now),
      .pkt_valid       (pkt_valid),
      .pkt_voq         (pkt_voq),
      .pkt_first       (pkt_first),
      .pkt_cells       (pkt_cells),
      .flush_done_valid(flush_done_valid),
      .flush_done_voq  (flush_done_voq),
      .flush_done_cells(flush_done_cells),
      .evq_valid       (evq_valid),
      .evq_is_flush    (evq_is_flush),
      .evq_voq         (evq_voq),
      .evq_cells       (evq_cells),
      .evq_slot        (evq_slot),
      .evq_flushed     (evq_flushed),
      .evq_pop         (evq_pop),
      .fz_accept       (fz_accept),
      .fz_peer         (ce_peer),
      .fz_repeat       (ce_head[`GSF_CE_REPEAT_BIT]),
      .fz_epoch        (ce_stamp_field),
      .fz_again        (fz_again),
      .fz_issue        (fz_issue),
      .fz_active       (fz_active),
      .fz_ready        (fz_ready),
      .fz_voq          (fz_voq),
      .fz_stamp        (fz_stamp),
      .cfg_refresh_time(cfg_refresh_time),
      .scan_issue      (scan_issue),
      .scan_want       (scan_want),
      .scan_index      (scan_index),
      .refresh_pass    (refresh_pass)
  );

  assign init_done = init_done_src;

  // ----------------------------------------------------------------------------
  // S0: op select and read address
  // ----------------------------------------------------------------------------
  // Dequeue has a fixed response time, so it always takes the slot. The
  // rest follow in this order: VOQ manager events, freeze, credit entries
  // in, retries, cursor responses, scan.
  reg             s0_valid;
  reg [ OP_W-1:0] s0_op;
  reg [VOQ_W-1:0] s0_voq;
  reg [   CW-1:0] s0_count;
  reg [      7:0] s0_cells;
  reg [   SW-1:0] s0_slot;
  reg [   SW-1:0] s0_track;
  reg             s0_flag;
  reg             s0_visit;
  reg             s0_retry;
  reg             s0_ce_tok;
  reg             s0_cur_tok;
  reg             s0_evq_pop;
  reg             s0_ce_take;
  reg             s0_fz_issue;
  reg             s0_rsp_pop;
  reg             s0_scan;

  always @(*) begin
    s0_valid    = 1'b0;
    s0_op       = OP_DEQ;
    s0_voq      = cdq_voq;
    s0_count    = {CW{1'b0}};
    s0_cells    = 8'd0;
    s0_slot     = {SW{1'b0}};
    s0_track    = {SW{1'b0}};
    s0_flag     = 1'b0;
    s0_visit    = 1'b0;
    s0_retry    = 1'b0;
    s0_ce_tok   = 1'b0;
    s0_cur_tok  = 1'b0;
    s0_evq_pop  = 1'b0;
    s0_ce_take  = 1'b0;
    s0_fz_issue = 1'b0;
    s0_rsp_pop  = 1'b0;
    s0_scan     = 1'b0;
    if (!init_done_src) begin
      s0_valid = 1'b0;
    end else if (cdq_valid) begin
      s0_valid = 1'b1;
    end else if (evq_valid && (evq_is_flush ? flush_noted_reg : cur_tok_free)) begin
      s0_valid   = 1'b1;
      s0_op      = evq_is_flush ? OP_FLUSH : OP_PKT;
      s0_voq     = evq_voq;
      s0_cells   = evq_cells;
      s0_slot    = evq_slot;
      s0_count   = evq_flushed;
      s0_ce_tok  = ce_tok_free;
      s0_cur_tok = !evq_is_flush;
      s0_evq_pop = 1'b1;
    end else if (fz_ready && ce_tok_free) begin
      s0_valid    = 1'b1;
      s0_op       = OP_FREEZE;
      s0_voq      = fz_voq;
      s0_count    = {{(CW - `GSF_CE_STAMP_W) {1'b0}}, fz_stamp};
      s0_flag     = fz_again;
      s0_ce_tok   = 1'b1;
      s0_fz_issue = 1'b1;
    end else if (ce_head_valid && !fz_active && (ce_is_grant || (ce_is_done && ce_tok_free))) begin
      s0_valid   = 1'b1;
      s0_op      = ce_is_grant ? OP_GRANT : OP_DONE;
      s0_voq     = ce_voq;
      s0_count   = ce_value;
      s0_ce_tok  = ce_tok_free;
      s0_cur_tok = cur_tok_free;
      s0_ce_take = 1'b1;
    end else if (retry_valid && ce_tok_free) begin
      s0_valid   = 1'b1;
      s0_op      = OP_SCAN;
      s0_voq     = retry_voq;
      s0_ce_tok  = 1'b1;
      s0_cur_tok = cur_tok_free;
      s0_retry   = 1'b1;
    end else if (rsp_ready) begin
      s0_valid   = 1'b1;
      s0_op      = OP_CURSOR;
      s0_voq     = rsp_voq;
      s0_track   = rsp_track;
      s0_cells   = rsp_cells;
      s0_slot    = rsp_next;
      s0_cur_tok = cur_tok_free;
      s0_rsp_pop = 1'b1;
    end else if (scan_want) begin
      s0_valid   = 1'b1;
      s0_op      = OP_SCAN;
      s0_voq     = scan_index;
      s0_flag    = refresh_pass;
      s0_visit   = 1'b1;
      s0_ce_tok  = ce_tok_free;
      s0_cur_tok = cur_tok_free;
      s0_scan    = 1'b1;
    end
  end

  assign evq_pop = s0_evq_pop;
  assign rsp_pop = s0_rsp_pop;
  assign fz_issue = s0_fz_issue;
  assign scan_issue = s0_scan;
  assign retry_pop = s0_retry;

  // FREEZE never enters the pipeline itself, and other entry types are
  // dropped from the head. A FREEZE waits while a DONE is in S1 or S2,
  // because that DONE's thaw would clear dest_frozen after the FREEZE set it.
  wire done_ahead = (s1_valid_reg && (s1_op_reg == OP_DONE))
      || (s2_valid_reg && (s2_op_reg == OP_DONE));

  assign fz_accept = init_done_src && ce_head_valid && ce_is_freeze && !fz_active && !done_ahead;
  assign ce_head_pop = s0_ce_take || fz_accept
      || (init_done_src && ce_head_valid && !ce_is_grant && !ce_is_done && !ce_is_freeze);

  // ----------------------------------------------------------------------------
  // RAMs
  // ----------------------------------------------------------------------------
  // Backup of the count word written
  wire [CW-1:0] s3_demand = s3_cnt_final[0+:CW];
  wire [CW-1:0] s3_used = s3_cnt_final[2*CW+:CW];
  wire [CW-1:0] s3_covered_diff = s3_demand - s3_used;
  wire s3_covered_any = (s3_covered_diff != {CW{1'b0}}) && (s3_covered_diff < HALF_RANGE);
  wire [CW-1:0] s3_covered = s3_covered_any ? s3_covered_diff : {CW{1'b0}};
  wire [COVER_W-1:0] s3_cover_field = (s3_covered > COVER_MAX) ? {COVER_W{1'b1}} :
      s3_covered[COVER_W-1:0];
  wire [BACKUP_W-1:0] s3_backup = {s3_cnt_final[N_IN_PACKET], s3_cover_field};

  wire wr_req = init_active || s3_valid_reg;
  wire [VOQ_W-1:0] wr_addr = init_active ? init_index : s3_voq_reg;
  wire [CUR_RAM_W-1:0] wr_cur = init_active ? {{BACKUP_W{1'b0}}, CUR_INIT} :
      {s3_backup, s3_cur_reg};
  wire [CNT_W-1:0] wr_cnt = init_active ? {CNT_W{1'b0}} : s3_cnt_final;
  wire [CUR_RAM_W-1:0] rd_cur;
  wire [CNT_W-1:0] rd_cnt;
  wire cur_err_corr;
  wire cur_err_uncorr;
  wire cur_err_repair;
  wire cnt_rd_uncorr;
  wire cnt_err_corr;
  wire cnt_err_uncorr;

  /* verilator lint_off PINCONNECTEMPTY */
  gsf_ram_mirror_2p #(
      .DEPTH (VOQS),
      .DATA_W(CUR_RAM_W)
  ) u_cur_ram (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd_req       (s0_valid),
      .rd_addr      (s0_voq),
      .rvalid       (),
      .rdata        (rd_cur),
      .rd_err_corr  (),
      .rd_err_uncorr(),
      .wr_req       (wr_req),
      .wr_addr      (wr_addr),
      .wr_data      (wr_cur),
      .scrub_en     (scrub_en),
      .err_corr     (cur_err_corr),
      .err_uncorr   (cur_err_uncorr),
      .err_repair   (cur_err_repair)
  );

  gsf_ram_2p #(
      .DEPTH (VOQS),
      .DATA_W(CNT_W)
  ) u_cnt_ram (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd_req       (s0_valid),
      .rd_addr      (s0_voq),
      .rvalid       (),
      .rdata        (rd_cnt),
      .rd_err_corr  (),
      .rd_err_uncorr(cnt_rd_uncorr),
      .wr_req       (wr_req),
      .wr_addr      (wr_addr),
      .wr_data      (wr_cnt),
      .scrub_en     (scrub_en),
      .err_corr     (cnt_err_corr),
      .err_uncorr   (cnt_err_uncorr)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign ecc_corr   = cur_err_corr || cnt_err_corr;
  assign ecc_uncorr = cur_err_uncorr || cnt_err_uncorr;
  assign ecc_repair = cur_err_repair;

  // ----------------------------------------------------------------------------
  // S1: read data, registered after decode
  // ----------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg   <= 1'b0;
      s1_ce_tok_reg  <= 1'b0;
      s1_cur_tok_reg <= 1'b0;
      s2_valid_reg   <= 1'b0;
      s2_ce_tok_reg  <= 1'b0;
      s2_cur_tok_reg <= 1'b0;
    end else begin
      s1_valid_reg   <= s0_valid;
      s1_ce_tok_reg  <= s0_valid && s0_ce_tok;
      s1_cur_tok_reg <= s0_valid && s0_cur_tok;
      s2_valid_reg   <= s1_valid_reg;
      s2_ce_tok_reg  <= s1_ce_tok_reg;
      s2_cur_tok_reg <= s1_cur_tok_reg;
    end
  end

  always @(posedge clk) begin
    s1_op_reg      <= s0_op;
    s1_voq_reg     <= s0_voq;
    s1_count_reg   <= s0_count;
    s1_cells_reg   <= s0_cells;
    s1_slot_reg    <= s0_slot;
    s1_track_reg   <= s0_track;
    s1_flag_reg    <= s0_flag;
    s1_visit_reg   <= s0_visit;
    s2_op_reg      <= s1_op_reg;
    s2_voq_reg     <= s1_voq_reg;
    s2_count_reg   <= s1_count_reg;
    s2_cells_reg   <= s1_cells_reg;
    s2_slot_reg    <= s1_slot_reg;
    s2_track_reg   <= s1_track_reg;
    s2_flag_reg    <= s1_flag_reg;
    s2_visit_reg   <= s1_visit_reg;
    s2_cur_ram_reg <= rd_cur[CUR_W-1:0];
    s2_cnt_ram_reg <= rd_cnt;
    s2_backup_reg  <= rd_cur[CUR_RAM_W-1:CUR_W];
  end

  // ----------------------------------------------------------------------------
  // S2: operand forwarding
  // ----------------------------------------------------------------------------
  // The S3 word is newest, then the two history words, then the read data.
  // A word read in the cycle it was written is junk, and is always covered
  // by the second history entry. The source is chosen in S1 from the stages
  // that will hold those words a cycle later, so the wide operand mux is
  // steered by flops.
  wire s1_hit_s3 = s2_valid_reg && (s2_voq_reg == s1_voq_reg);
  wire s1_hit_hist0 = s3_valid_reg && (s3_voq_reg == s1_voq_reg);
  wire s1_hit_hist1 = hist0_valid_reg && (hist0_voq_reg == s1_voq_reg);
  reg [SRC_W-1:0] s1_source;

  always @(*) begin
    s1_source = {SRC_W{1'b0}};
    if (s1_hit_s3) begin
      s1_source[SRC_S3] = 1'b1;
    end else if (s1_hit_hist0) begin
      s1_source[SRC_HIST0] = 1'b1;
    end else if (s1_hit_hist1) begin
      s1_source[SRC_HIST1] = 1'b1;
    end else if (cnt_rd_uncorr) begin
      s1_source[SRC_LOST] = 1'b1;
    end else begin
      s1_source[SRC_RAM] = 1'b1;
    end
  end

  always @(posedge clk) begin
    s2_source_reg <= s1_source;
  end

  // Rebuilt count word
  // A count word that failed its check is replaced by one that holds no
  // balance, sends nothing and waits frozen for the resync that the table
  // asks for. Its demand not yet used and inside-a-packet bit come from the
  // cursor RAM. Counts restart from zero, because a resync zeroes them
  // anyway. Granted is one cell, for the one pick of the VOQ that can
  // already be on its way when the balance bit is cleared.
  wire s2_lost = s2_source_reg[SRC_LOST];
  reg [CNT_W-1:0] lost_cnt;

  always @(*) begin
    lost_cnt                 = {CNT_W{1'b0}};
    lost_cnt[0+:COVER_W]     = s2_backup_reg[COVER_W-1:0];
    lost_cnt[N_GRANTED]      = 1'b1;
    lost_cnt[N_FSEQ+:FW]     = s2_cnt_ram_reg[N_FSEQ+:FW];
    lost_cnt[N_LAST_USE+:TW] = s2_cnt_ram_reg[N_LAST_USE+:TW];
    lost_cnt[N_FROZEN]       = 1'b1;
    lost_cnt[N_IN_PACKET]    = s2_backup_reg[COVER_W];
  end

  wire [CUR_W-1:0] op_cur = ({CUR_W{s2_source_reg[SRC_S3]}} & s3_cur_reg)
      | ({CUR_W{s2_source_reg[SRC_HIST0]}} & hist0_cur_reg)
      | ({CUR_W{s2_source_reg[SRC_HIST1]}} & hist1_cur_reg)
      | ({CUR_W{s2_source_reg[SRC_RAM] || s2_lost}} & s2_cur_ram_reg);
  wire [CNT_W-1:0] op_cnt = ({CNT_W{s2_source_reg[SRC_S3]}} & s3_cnt_final)
      | ({CNT_W{s2_source_reg[SRC_HIST0]}} & hist0_cnt_reg)
      | ({CNT_W{s2_source_reg[SRC_HIST1]}} & hist1_cnt_reg)
      | ({CNT_W{s2_source_reg[SRC_RAM]}} & s2_cnt_ram_reg)
      | ({CNT_W{s2_lost}} & lost_cnt);

  // ----------------------------------------------------------------------------
  // S2: modify
  // ----------------------------------------------------------------------------
  wire [CUR_W-1:0] new_cur;
  wire [CNT_W-1:0] new_cnt;
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CW-1:0] bal_before;
  /* verilator lint_on UNUSEDSIGNAL */
  wire cdq_out;
  wire [FW-1:0] fseq_out;
  wire more_out;
  wire bal_out;
  wire bal_clr_out;
  wire ce_out_push;
  wire [EW-1:0] ce_entry;
  wire cur_out_push;
  wire cur_out_write;
  wire [SW-1:0] cur_out_slot;
  wire [SW-1:0] cur_out_next;
  wire thaw_out;
  wire late_out;
  wire defer_out;

  gsf_credit_upd #(
      .NODES  (NODES),
      .CLASSES(CLASSES),
      .VOQ_W  (VOQ_W),
      .CUR_W  (CUR_W),
      .CNT_W  (CNT_W)
  ) u_upd (
      .op           (s2_op_reg),
      .deq_real     (cdq_real),
      .voq          (s2_voq_reg),
      .cur_in       (op_cur),
      .cnt_in       (op_cnt),
      .arg_count    (s2_count_reg),
      .arg_cells    (s2_cells_reg),
      .arg_slot     (s2_slot_reg),
      .arg_track    (s2_track_reg),
      .refresh      (s2_flag_reg),
      .visit        (s2_visit_reg),
      .ce_tok       (s2_ce_tok_reg),
      .cur_tok      (s2_cur_tok_reg),
      .read_room    (read_room),
      .now          (now),
      .cfg_age_time (cfg_age_time),
      .new_cur      (new_cur),
      .new_cnt      (new_cnt),
      .bal_now      (bal_before),
      .cdq_pulse    (cdq_out),
      .cdq_fseq     (fseq_out),
      .cdq_more     (more_out),
      .bal_pulse    (bal_out),
      .bal_clr_pulse(bal_clr_out),
      .ce_valid     (ce_out_push),
      .ce_data      (ce_entry),
      .cur_valid    (cur_out_push),
      .cur_is_write (cur_out_write),
      .cur_addr     (cur_out_slot),
      .cur_link     (cur_out_next),
      .thaw_pulse   (thaw_out),
      .late_pulse   (late_out),
      .retry        (defer_out)
  );

  // ----------------------------------------------------------------------------
  // S3: write and outputs
  // ----------------------------------------------------------------------------

  always @(posedge clk) begin
    if (!rst_n) begin
      s3_valid_reg    <= 1'b0;
      s3_ce_tok_reg   <= 1'b0;
      s3_cur_tok_reg  <= 1'b0;
      s3_cdq_reg      <= 1'b0;
      s3_deq_real_reg <= 1'b0;
      s3_bal_reg      <= 1'b0;
      s3_bal_clr_reg  <= 1'b0;
      s3_ce_push_reg  <= 1'b0;
      s3_cur_push_reg <= 1'b0;
      s3_thaw_reg     <= 1'b0;
      s3_late_reg     <= 1'b0;
      s3_defer_reg    <= 1'b0;
      s3_lost_reg     <= 1'b0;
    end else begin
      s3_valid_reg    <= s2_valid_reg;
      s3_ce_tok_reg   <= s2_valid_reg && s2_ce_tok_reg;
      s3_cur_tok_reg  <= s2_valid_reg && s2_cur_tok_reg;
      s3_cdq_reg      <= s2_valid_reg && cdq_out;
      s3_deq_real_reg <= s2_valid_reg && cdq_out && cdq_real;
      s3_bal_reg      <= s2_valid_reg && bal_out;
      s3_bal_clr_reg  <= s2_valid_reg && (bal_clr_out || s2_lost);
      s3_ce_push_reg  <= s2_valid_reg && ce_out_push;
      s3_cur_push_reg <= s2_valid_reg && cur_out_push;
      s3_thaw_reg     <= s2_valid_reg && thaw_out;
      s3_late_reg     <= s2_valid_reg && late_out;
      s3_defer_reg    <= s2_valid_reg && defer_out;
      s3_lost_reg     <= s2_valid_reg && s2_lost && (s2_op_reg != OP_DONE);
    end
  end

  always @(posedge clk) begin
    s3_voq_reg <= s2_voq_reg;
    s3_cur_reg <= new_cur;
    s3_cnt_reg <= new_cnt;
    s3_fseq_reg <= fseq_out;
    s3_more_reg <= more_out;
    s3_ce_data_reg <= ce_entry;
    s3_cur_write_reg <= cur_out_write;
    s3_cur_slot_reg <= cur_out_slot;
    s3_cur_next_reg <= cur_out_next;
  end

  // The VOQ manager reads the dequeued cell's position in the same cycle, so
  // the inside bit of a dequeue is set here rather than in S2
  always @(*) begin
    s3_cnt_final = s3_cnt_reg;
    if (s3_deq_real_reg) begin
      s3_cnt_final[N_IN_PACKET] = !cdq_last;
    end
  end

  // History shifts every cycle, so its data flops need no enable. The
  // junk read is always two cycles behind its write, so two cycles of S3
  // cover it with or without bubbles.
  always @(posedge clk) begin
    if (!rst_n) begin
      hist0_valid_reg <= 1'b0;
    end else begin
      hist0_valid_reg <= s3_valid_reg;
    end
  end

  always @(posedge clk) begin
    hist0_voq_reg <= s3_voq_reg;
    hist0_cur_reg <= s3_cur_reg;
    hist0_cnt_reg <= s3_cnt_final;
    hist1_cur_reg <= hist0_cur_reg;
    hist1_cnt_reg <= hist0_cnt_reg;
  end

  // Resync request for a lost count word. A DONE that reads the word
  // rebuilds all of it, so it asks for nothing.
  reg [`GSF_NODE_W-1:0] lost_peer;

  always @(*) begin
    lost_peer              = {`GSF_NODE_W{1'b0}};
    lost_peer[NODE_IW-1:0] = s3_voq_reg[VOQ_W-1:CLASS_IW];
  end

  // Frozen destinations
  always @(posedge clk) begin
    if (!rst_n) begin
      frozen_reg <= {NODES{1'b0}};
    end else begin
      if (s3_thaw_reg) begin
        frozen_reg[s3_voq_reg[VOQ_W-1:CLASS_IW]] <= 1'b0;
      end
      if (fz_accept && !ce_head[`GSF_CE_REPEAT_BIT]) begin
        frozen_reg[ce_peer] <= 1'b1;
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Flush announcement
  // ----------------------------------------------------------------------------
  // The scheduler picks from a registered balance bitmap, so a flush that
  // zeroed the balance in S2 could still be followed by a pick of the VOQ,
  // and with a packet queued after the flush that dequeue would send a cell
  // without credit. The flush at the head of the event queue therefore
  // clears the bit first and issues no earlier than the next cycle, so every
  // pick that saw the bit set is ahead of it in the pipeline. The note waits
  // for a cycle in which S3 drives neither balance output.
  wire flush_head = evq_valid && evq_is_flush;
  wire s3_bal_next = s2_valid_reg && (bal_out || bal_clr_out || s2_lost);

  always @(posedge clk) begin
    if (!rst_n) begin
      flush_note_reg  <= 1'b0;
      flush_noted_reg <= 1'b0;
    end else begin
      flush_note_reg <= flush_head && !flush_noted_reg && !flush_note_reg && !s3_bal_next;
      if (flush_note_reg) begin
        flush_noted_reg <= 1'b1;
      end else if (s0_evq_pop && evq_is_flush) begin
        flush_noted_reg <= 1'b0;
      end
    end
  end

  // A balance that an op ahead of an announced flush raises is not
  // reported, because the flush takes it away again
  wire flush_wait_hit = flush_noted_reg && (evq_voq == s3_voq_reg);
  wire flush_s1_hit = s1_valid_reg && (s1_op_reg == OP_FLUSH) && (s1_voq_reg == s3_voq_reg);
  wire flush_s2_hit = s2_valid_reg && (s2_op_reg == OP_FLUSH) && (s2_voq_reg == s3_voq_reg);
  wire bal_held = flush_wait_hit || flush_s1_hit || flush_s2_hit;

  assign dest_frozen      = frozen_reg;
  assign resync_req_valid = s3_lost_reg;
  assign resync_req_peer  = lost_peer;
  assign cdq_rsp_valid    = s3_cdq_reg;
  assign cdq_rsp_voq      = s3_voq_reg;
  assign cdq_rsp_fseq     = s3_fseq_reg;
  assign cdq_rsp_more     = s3_more_reg;
  assign bal_valid        = s3_bal_reg && !bal_held;
  assign bal_voq          = s3_voq_reg;
  assign bal_clr_valid    = s3_bal_clr_reg || flush_note_reg;
  assign bal_clr_voq      = flush_note_reg ? evq_voq : s3_voq_reg;
  assign ev_grant_late    = s3_late_reg;

endmodule
