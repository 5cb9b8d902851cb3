// ============================================================================
// gsf_reseq.v
// Egress resequencer: per-flow windows and loss timers
// ============================================================================
`include "gsf_defs.vh"

module gsf_reseq #(
    parameter NODES   = 16,
    parameter CLASSES = 4,
    parameter LINKS   = 4,
    parameter FLOW_W  = $clog2(NODES * CLASSES)
) (
    input  wire clk,
    input  wire rst_n,
    output wire init_done,
    input  wire scrub_en,

    // Configuration
    input wire [15:0] cfg_loss_timeout,

    // Data descriptors from the link receivers
    input  wire [             LINKS-1:0] s_data_valid,
    output wire [             LINKS-1:0] s_data_ready,
    input  wire [LINKS*`GSF_EDESC_W-1:0] s_data_desc,

    // In-order release to reassembly
    output wire                    m_rel_valid,
    input  wire                    m_rel_ready,
    output wire [`GSF_RDESC_W-1:0] m_rel_desc,

    // Slots of dropped cells
    output wire                   free_valid,
    input  wire                   free_ready,
    output wire [`GSF_SLOT_W-1:0] free_slot,

    // Accounting events, to the egress scheduler
    output wire              acct_valid,
    output wire [FLOW_W-1:0] acct_flow,
    output wire              acct_lost,
    output wire              leave_valid,
    output wire [FLOW_W-1:0] leave_flow,

    // Loss timer arming and next-expected query from the peer controller
    input  wire                   arm_valid,
    output wire                   arm_ready,
    input  wire [     FLOW_W-1:0] arm_flow,
    input  wire [`GSF_FSEQ_W-1:0] arm_seq,
    input  wire                   nxt_req_valid,
    output wire                   nxt_req_ready,
    input  wire [     FLOW_W-1:0] nxt_req_flow,
    output wire                   nxt_rsp_valid,
    output wire [`GSF_FSEQ_W-1:0] nxt_rsp_seq,
    output wire                   nxt_rsp_idle,

    // Status and events
    output wire ev_duplicate,
    output wire ev_stale,
    output wire ev_beyond,
    output wire ev_lost,
    output wire ecc_corr,
    output wire ecc_uncorr,
    output wire ecc_repair
);

  // ----------------------------------------------------------------------------
  // Sizes and fields
  // ----------------------------------------------------------------------------
  localparam FLOWS = NODES * CLASSES;
  localparam NODE_IW = $clog2(NODES);
  localparam CLASS_IW = $clog2(CLASSES);
  localparam SEQ_W = `GSF_FSEQ_W;
  localparam SW = `GSF_SLOT_W;
  localparam EDW = `GSF_EDESC_W;
  localparam LINK_IW = LINKS > 1 ? $clog2(LINKS) : 1;

  // Window entry {byte count, position, slot}
  localparam WIN_W = 6;
  localparam ENT_W = SW + `GSF_POS_W + `GSF_BCNT_W;

  // Flow state word {timer sequence, armed, map, next}. Map bit i is set
  // while the cell with sequence next + 1 + i is held in the window. The
  // timer sequence is set back to next once next passes it, so it never
  // aliases after the sequence wraps.
  localparam MAP_W = `GSF_WINDOW - 1;
  localparam FS_NEXT_LSB = 0;
  localparam FS_MAP_LSB = SEQ_W;
  localparam FS_ARMED = FS_MAP_LSB + MAP_W;
  localparam FS_TSEQ_LSB = FS_ARMED + 1;
  localparam FS_W = FS_TSEQ_LSB + SEQ_W;

  // Pipeline operations
  localparam [1:0] OP_ARRIVE = 2'd0;
  localparam [1:0] OP_EXPIRE = 2'd1;
  localparam [1:0] OP_ARM = 2'd2;
  localparam [1:0] OP_NEXT = 2'd3;

  // Loss timer entry {flow, arm time}
  localparam TIME_W = 16;
  localparam TM_W = FLOW_W + TIME_W;

  // Release run {lossy, length, first sequence, flow}. An expiry can span
  // up to 1,023 sequences.
  localparam LEN_W = 10;
  localparam RUN_W = FLOW_W + SEQ_W + LEN_W + 1;
  localparam RUN_DEPTH = 4;
  localparam RUN_CW = $clog2(RUN_DEPTH + 1);
  localparam FREE_DEPTH = 4;
  localparam FREE_CW = $clog2(FREE_DEPTH + 1);

  localparam [SEQ_W-1:0] WINDOW = `GSF_WINDOW;
  localparam [SEQ_W-1:0] SEQ_HALF = 1 << (SEQ_W - 1);
  localparam [SEQ_W-1:0] SEQ_ONE = 1;
  localparam integer LAST_FLOW = FLOWS - 1;
  localparam integer NODE_LIMIT = NODES;
  localparam integer CLASS_LIMIT = CLASSES;
  localparam [LEN_W-1:0] LEN_ONE = 1;

  // Count of consecutive ones from bit 0
  function [LEN_W-1:0] ones_run;
    input [MAP_W-1:0] bits;
    integer index;
    reg open;
    begin
      ones_run = {LEN_W{1'b0}};
      open     = 1'b1;
      for (index = 0; index < MAP_W; index = index + 1) begin
        if (open && bits[index]) begin
          ones_run = ones_run + 1'b1;
        end else begin
          open = 1'b0;
        end
      end
    end
  endfunction

  // ----------------------------------------------------------------------------
  // Initialization
  // ----------------------------------------------------------------------------
  reg [FLOW_W:0] init_index_reg;
  reg            init_done_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      init_index_reg <= {(FLOW_W + 1) {1'b0}};
      init_done_reg  <= 1'b0;
    end else if (!init_done_reg) begin
      init_index_reg <= init_index_reg + 1'b1;
      init_done_reg  <= (init_index_reg == LAST_FLOW[FLOW_W:0]);
    end
  end

  assign init_done = init_done_reg;

  // ----------------------------------------------------------------------------
  // Free-running time
  // ----------------------------------------------------------------------------
  reg [TIME_W-1:0] now_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      now_reg <= {TIME_W{1'b0}};
    end else begin
      now_reg <= now_reg + 1'b1;
    end
  end

  // ----------------------------------------------------------------------------
  // Pipeline registers
  // ----------------------------------------------------------------------------
  reg                s1_valid_reg;
  reg  [        1:0] s1_op_reg;
  reg  [ FLOW_W-1:0] s1_flow_reg;
  reg  [  SEQ_W-1:0] s1_seq_reg;
  reg  [  ENT_W-1:0] s1_ent_reg;
  reg                s1_foreign_reg;

  reg                s2_valid_reg;
  reg  [        1:0] s2_op_reg;
  reg  [ FLOW_W-1:0] s2_flow_reg;
  reg  [  SEQ_W-1:0] s2_seq_reg;
  reg  [  ENT_W-1:0] s2_ent_reg;
  reg                s2_foreign_reg;
  reg  [   FS_W-1:0] s2_word_reg;

  wire               s2_write = s2_valid_reg && (s2_op_reg != OP_NEXT);
  wire [   FS_W-1:0] s2_wdata;

  // ----------------------------------------------------------------------------
  // Queues behind the pipeline
  // ----------------------------------------------------------------------------
  wire               run_push;
  wire [  RUN_W-1:0] run_push_data;
  wire [ RUN_CW-1:0] run_count;
  /* verilator lint_off UNUSEDSIGNAL */
  wire               drop_full;
  /* verilator lint_on UNUSEDSIGNAL */

  wire               drop_push;
  wire               drop_empty;
  wire [FREE_CW-1:0] drop_count;

  gsf_fifo #(
      .WIDTH(SW),
      .DEPTH(FREE_DEPTH)
  ) u_drop_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (drop_push),
      .push_data(s2_ent_reg[SW-1:0]),
      .full     (drop_full),
      .pop      (free_valid && free_ready),
      .pop_data (free_slot),
      .empty    (drop_empty),
      .count    (drop_count)
  );

  assign free_valid = !drop_empty;

  // ----------------------------------------------------------------------------
  // Loss timer FIFO
  // ----------------------------------------------------------------------------
  wire tm_push;
  reg [FLOW_W:0] tm_count_reg;
  reg [FLOW_W-1:0] tm_wr_reg;
  reg [FLOW_W-1:0] tm_rd_reg;
  reg tm_fetch_reg;
  reg tm_head_valid_reg;
  reg [TM_W-1:0] tm_head_reg;
  wire tm_pop;

  wire tm_fetch = !tm_push && !tm_head_valid_reg && !tm_fetch_reg && (tm_count_reg != 0);
  wire tm_rvalid;
  wire [TM_W-1:0] tm_rdata;
  /* verilator lint_off UNUSEDSIGNAL */
  wire tm_rd_corr;
  wire tm_rd_uncorr;
  /* verilator lint_on UNUSEDSIGNAL */
  wire tm_err_corr;
  wire tm_err_uncorr;

  gsf_ram_1p #(
      .DEPTH (FLOWS),
      .DATA_W(TM_W)
  ) u_timer_ram (
      .clk          (clk),
      .rst_n        (rst_n),
      .req          (tm_push || tm_fetch),
      .we           (tm_push),
      .addr         (tm_push ? tm_wr_reg : tm_rd_reg),
      .wdata        ({s2_flow_reg, now_reg}),
      .rvalid       (tm_rvalid),
      .rdata        (tm_rdata),
      .rd_err_corr  (tm_rd_corr),
      .rd_err_uncorr(tm_rd_uncorr),
      .scrub_en     (scrub_en),
      .err_corr     (tm_err_corr),
      .err_uncorr   (tm_err_uncorr)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      tm_count_reg      <= {(FLOW_W + 1) {1'b0}};
      tm_wr_reg         <= {FLOW_W{1'b0}};
      tm_rd_reg         <= {FLOW_W{1'b0}};
      tm_fetch_reg      <= 1'b0;
      tm_head_valid_reg <= 1'b0;
    end else begin
      tm_fetch_reg <= tm_fetch;
      if (tm_push) begin
        tm_wr_reg <= tm_wr_reg + 1'b1;
      end
      if (tm_fetch) begin
        tm_rd_reg <= tm_rd_reg + 1'b1;
      end
      if (tm_push && !tm_fetch) begin
        tm_count_reg <= tm_count_reg + 1'b1;
      end else if (tm_fetch && !tm_push) begin
        tm_count_reg <= tm_count_reg - 1'b1;
      end
      if (tm_rvalid) begin
        tm_head_valid_reg <= 1'b1;
      end else if (tm_pop) begin
        tm_head_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (tm_rvalid) begin
      tm_head_reg <= tm_rdata;
    end
  end

  wire [ TIME_W-1:0] tm_head_time = tm_head_reg[TIME_W-1:0];
  wire [ FLOW_W-1:0] tm_head_flow = tm_head_reg[TIME_W+:FLOW_W];
  wire [ TIME_W-1:0] tm_elapsed = now_reg - tm_head_time;
  wire               tm_expired = tm_head_valid_reg && (tm_elapsed >= cfg_loss_timeout);

  // ----------------------------------------------------------------------------
  // Issue
  // ----------------------------------------------------------------------------
  wire [  LINKS-1:0] in_grant;
  wire [LINK_IW-1:0] in_index;
  wire               issue_arrive;
  wire               issue_expire;
  wire               issue_arm;
  wire               issue_next;
  reg                lossy_busy_reg;

  gsf_rr_arb #(
      .N(LINKS)
  ) u_in_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (s_data_valid),
      .grant    (in_grant),
      .grant_idx(in_index),
      .accept   (issue_arrive)
  );

  wire [EDW-1:0] in_desc = s_data_desc[in_index*EDW+:EDW];
  // Wire fields are wider than the flow index in the small build
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`GSF_NODE_W-1:0] in_src = in_desc[`GSF_ED_SRC];
  wire [`GSF_CLASS_W-1:0] in_class = in_desc[`GSF_ED_CLASS];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [FLOW_W-1:0] in_flow = {in_src[NODE_IW-1:0], in_class[CLASS_IW-1:0]};

  // A source or class outside the build can't have been granted
  wire in_foreign = ({1'b0, in_src} >= NODE_LIMIT[`GSF_NODE_W:0]) ||
                    ({1'b0, in_class} >= CLASS_LIMIT[`GSF_CLASS_W:0]);

  // Operations that may push a run or a dropped slot hold a place for it
  wire s1_makes_run = s1_valid_reg && ((s1_op_reg == OP_ARRIVE) || (s1_op_reg == OP_EXPIRE));
  wire s2_makes_run = s2_valid_reg && ((s2_op_reg == OP_ARRIVE) || (s2_op_reg == OP_EXPIRE));
  wire s1_arrive = s1_valid_reg && (s1_op_reg == OP_ARRIVE);
  wire s2_arrive = s2_valid_reg && (s2_op_reg == OP_ARRIVE);
  wire [RUN_CW:0] run_claim = {1'b0, run_count} + {{RUN_CW{1'b0}}, s1_makes_run} +
                              {{RUN_CW{1'b0}}, s2_makes_run};
  wire [FREE_CW:0] drop_claim = {1'b0, drop_count} + {{FREE_CW{1'b0}}, s1_arrive} +
                                {{FREE_CW{1'b0}}, s2_arrive};
  wire run_room = run_claim < RUN_DEPTH;
  wire drop_room = drop_claim < FREE_DEPTH;

  // A write-back owns the single port, so nothing issues in that cycle
  wire issue_open = init_done_reg && !s2_write;

  assign issue_arrive = issue_open && (|s_data_valid) && run_room && drop_room;
  assign issue_expire = issue_open && !issue_arrive && tm_expired && !lossy_busy_reg && run_room;
  assign issue_arm = issue_open && !issue_arrive && !issue_expire && arm_valid;
  assign issue_next = issue_open && !issue_arrive && !issue_expire && !issue_arm && nxt_req_valid;
  wire issue = issue_arrive || issue_expire || issue_arm || issue_next;
  assign tm_pop = issue_expire;

  assign s_data_ready = in_grant & {LINKS{issue_arrive}};
  assign arm_ready = issue_arm;
  assign nxt_req_ready = issue_next;

  reg [1:0] s0_op;
  reg [FLOW_W-1:0] s0_flow;
  reg [SEQ_W-1:0] s0_seq;

  always @(*) begin
    if (issue_arrive) begin
      s0_op   = OP_ARRIVE;
      s0_flow = in_flow;
      s0_seq  = in_desc[`GSF_ED_FSEQ];
    end else if (issue_expire) begin
      s0_op   = OP_EXPIRE;
      s0_flow = tm_head_flow;
      s0_seq  = {SEQ_W{1'b0}};
    end else if (issue_arm) begin
      s0_op   = OP_ARM;
      s0_flow = arm_flow;
      s0_seq  = arm_seq;
    end else begin
      s0_op   = OP_NEXT;
      s0_flow = nxt_req_flow;
      s0_seq  = {SEQ_W{1'b0}};
    end
  end

  // ----------------------------------------------------------------------------
  // Flow state RAM
  // ----------------------------------------------------------------------------
  wire fs_req = !init_done_reg || issue || s2_write;
  wire fs_we = !init_done_reg || s2_write;
  wire [FLOW_W-1:0] fs_addr = !init_done_reg ? init_index_reg[FLOW_W-1:0] :
                              s2_write ? s2_flow_reg : s0_flow;
  wire [FS_W-1:0] fs_wdata = !init_done_reg ? {FS_W{1'b0}} : s2_wdata;
  /* verilator lint_off UNUSEDSIGNAL */
  wire fs_rvalid;
  wire fs_rd_corr;
  wire fs_rd_uncorr;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [FS_W-1:0] fs_rdata;
  wire fs_err_corr;
  wire fs_err_uncorr;

  gsf_ram_1p #(
      .DEPTH (FLOWS),
      .DATA_W(FS_W)
  ) u_flow_ram (
      .clk          (clk),
      .rst_n        (rst_n),
      .req          (fs_req),
      .we           (fs_we),
      .addr         (fs_addr),
      .wdata        (fs_wdata),
      .rvalid       (fs_rvalid),
      .rdata        (fs_rdata),
      .rd_err_corr  (fs_rd_corr),
      .rd_err_uncorr(fs_rd_uncorr),
      .scrub_en     (scrub_en),
      .err_corr     (fs_err_corr),
      .err_uncorr   (fs_err_uncorr)
  );

  // ----------------------------------------------------------------------------
  // Stage registers with forwarding
  // ----------------------------------------------------------------------------
  // The word read for S1 is one write behind when S2 holds the same flow.
  wire forward = s2_write && (s2_flow_reg == s1_flow_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
      s2_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= issue;
      s2_valid_reg <= s1_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      s1_op_reg <= s0_op;
      s1_flow_reg <= s0_flow;
      s1_seq_reg <= s0_seq;
      s1_ent_reg <= {in_desc[`GSF_ED_BCNT], in_desc[`GSF_ED_POS], in_desc[`GSF_ED_SLOT]};
      s1_foreign_reg <= issue_arrive && in_foreign;
    end
    if (s1_valid_reg) begin
      s2_op_reg <= s1_op_reg;
      s2_flow_reg <= s1_flow_reg;
      s2_seq_reg <= s1_seq_reg;
      s2_ent_reg <= s1_ent_reg;
      s2_foreign_reg <= s1_foreign_reg;
      s2_word_reg <= forward ? s2_wdata : fs_rdata;
    end
  end

  // ----------------------------------------------------------------------------
  // Update
  // ----------------------------------------------------------------------------
  wire [SEQ_W-1:0] s2_next = s2_word_reg[FS_NEXT_LSB+:SEQ_W];
  wire [MAP_W-1:0] s2_map = s2_word_reg[FS_MAP_LSB+:MAP_W];
  wire s2_armed = s2_word_reg[FS_ARMED];
  wire [SEQ_W-1:0] s2_tseq = s2_word_reg[FS_TSEQ_LSB+:SEQ_W];

  wire s2_arrive_op = s2_valid_reg && (s2_op_reg == OP_ARRIVE);
  wire s2_expire_op = s2_valid_reg && (s2_op_reg == OP_EXPIRE);
  wire s2_arm_op = s2_valid_reg && (s2_op_reg == OP_ARM);
  wire s2_next_op = s2_valid_reg && (s2_op_reg == OP_NEXT);

  // Distance ahead of the next expected sequence: 1..63 inside the window,
  // up to 1,023 ahead, and the upper half of the sequence space behind. An
  // expiry measures the timer sequence instead of a cell.
  wire [SEQ_W-1:0] s2_target = (s2_op_reg == OP_EXPIRE) ? s2_tseq : s2_seq_reg;
  wire [SEQ_W-1:0] s2_dist = s2_target - s2_next;
  wire s2_in_order = (s2_dist == {SEQ_W{1'b0}});
  wire s2_behind = s2_dist[SEQ_W-1];
  wire s2_ahead = !s2_in_order && (s2_dist < WINDOW);
  wire s2_reach = !s2_in_order && !s2_behind;
  wire [WIN_W-1:0] s2_bit = s2_dist[WIN_W-1:0] - 1'b1;
  wire s2_present = s2_map[s2_bit];
  wire [MAP_W-1:0] s2_bit_mask = {{(MAP_W - 1) {1'b0}}, 1'b1} << s2_bit;

  // Release span: an in-order cell starts it at the cell, an expiry at the
  // first missing sequence, and both run on over present cells.
  wire [LEN_W-1:0] span_base = (s2_op_reg == OP_EXPIRE) ? s2_dist[LEN_W-1:0] - 1'b1 : {LEN_W{1'b0}};
  wire [MAP_W-1:0] span_tail = s2_map >> span_base;
  wire [LEN_W-1:0] span_len = span_base + LEN_ONE + ones_run(span_tail);
  wire [SEQ_W-1:0] span_next = s2_next + {{(SEQ_W - LEN_W) {1'b0}}, span_len};
  wire [MAP_W-1:0] span_map = s2_map >> span_len;
  wire [SEQ_W-1:0] span_tseq_dist = s2_tseq - span_next;
  wire span_tseq_live = (span_tseq_dist != {SEQ_W{1'b0}}) && (span_tseq_dist < SEQ_HALF);
  wire [SEQ_W-1:0] span_tseq = span_tseq_live ? s2_tseq : span_next;

  wire arrive_foreign = s2_arrive_op && s2_foreign_reg;
  wire arrive_release = s2_arrive_op && !s2_foreign_reg && s2_in_order;
  wire arrive_store = s2_arrive_op && !s2_foreign_reg && s2_ahead && !s2_present;
  wire arrive_dup = s2_arrive_op && !s2_foreign_reg && s2_ahead && s2_present;
  wire arrive_stale = s2_arrive_op && !s2_foreign_reg && !s2_in_order && s2_behind;
  wire arrive_beyond = arrive_foreign || (s2_arrive_op && !s2_in_order && !s2_behind && !s2_ahead);
  wire expire_release = s2_expire_op && s2_reach;
  wire arm_take = s2_arm_op && s2_reach && !s2_armed;

  // After an expiry a new timer takes the lowest cell still stored
  wire [MAP_W-1:0] left_bits = expire_release ? span_map : s2_map;
  wire left_map = (left_bits != {MAP_W{1'b0}});
  wire [SEQ_W-1:0] left_next = expire_release ? span_next : s2_next;
  wire [LEN_W-1:0] left_gap = ones_run(~left_bits);
  wire [SEQ_W-1:0] left_seq = left_next + {{(SEQ_W - LEN_W) {1'b0}}, left_gap} + SEQ_ONE;


  reg [SEQ_W-1:0] new_next;
  reg [MAP_W-1:0] new_map;
  reg new_armed;
  reg [SEQ_W-1:0] new_tseq;
  reg timer_start;

  always @(*) begin
    new_next    = s2_next;
    new_map     = s2_map;
    new_armed   = s2_armed;
    new_tseq    = s2_tseq;
    timer_start = 1'b0;
    if (arrive_release) begin
      new_next = span_next;
      new_map  = span_map;
      new_tseq = span_tseq;
    end
    if (arrive_store) begin
      new_map = s2_map | s2_bit_mask;
    end
    if ((arrive_store && !s2_armed) || arm_take) begin
      new_armed   = 1'b1;
      new_tseq    = s2_seq_reg;
      timer_start = 1'b1;
    end
    if (s2_expire_op) begin
      if (expire_release) begin
        new_next = span_next;
        new_map  = span_map;
      end
      new_armed   = left_map;
      new_tseq    = left_map ? left_seq : left_next;
      timer_start = left_map;
    end
  end

  assign s2_wdata      = {new_tseq, new_armed, new_map, new_next};

  assign tm_push       = timer_start;

  assign run_push      = arrive_release || expire_release;
  assign run_push_data = {expire_release, span_len, s2_next, s2_flow_reg};

  assign drop_push     = arrive_dup || arrive_stale || arrive_beyond;

  assign ev_duplicate  = arrive_dup;
  assign ev_stale      = arrive_stale;
  assign ev_beyond     = arrive_beyond;

  assign nxt_rsp_valid = s2_next_op;
  assign nxt_rsp_seq   = s2_next;
  assign nxt_rsp_idle  = (s2_map == {MAP_W{1'b0}}) && !s2_armed;

  // ----------------------------------------------------------------------------
  // Window and release runs
  // ----------------------------------------------------------------------------
  wire rel_declared;
  wire rel_lossy_done;
  wire rel_corr;
  wire rel_uncorr;

  gsf_reseq_rel #(
      .NODES    (NODES),
      .CLASSES  (CLASSES),
      .FLOW_W   (FLOW_W),
      .LEN_W    (LEN_W),
      .RUN_DEPTH(RUN_DEPTH)
  ) u_rel (
      .clk          (clk),
      .rst_n        (rst_n),
      .scrub_en     (scrub_en),
      .run_push     (run_push),
      .run_push_data(run_push_data),
      .run_count    (run_count),
      .mask_load    (expire_release),
      .mask_data    ({s2_map, 1'b0}),
      .win_we       (arrive_release || arrive_store),
      .win_flow     (s2_flow_reg),
      .win_index    (s2_seq_reg[WIN_W-1:0]),
      .win_ent      (s2_ent_reg),
      .hold_lost    (s1_arrive),
      .m_rel_valid  (m_rel_valid),
      .m_rel_ready  (m_rel_ready),
      .m_rel_desc   (m_rel_desc),
      .leave_valid  (leave_valid),
      .leave_flow   (leave_flow),
      .declared     (rel_declared),
      .lossy_done   (rel_lossy_done),
      .ecc_corr     (rel_corr),
      .ecc_uncorr   (rel_uncorr)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      lossy_busy_reg <= 1'b0;
    end else if (issue_expire) begin
      lossy_busy_reg <= 1'b1;
    end else if (rel_lossy_done || (s2_expire_op && !expire_release)) begin
      lossy_busy_reg <= 1'b0;
    end
  end

  // ----------------------------------------------------------------------------
  // Accounting and errors
  // ----------------------------------------------------------------------------
  assign acct_valid = arrive_release || arrive_store || rel_declared;
  assign acct_flow  = rel_declared ? leave_flow : s2_flow_reg;
  assign acct_lost  = rel_declared;
  assign ev_lost    = rel_declared;

  assign ecc_corr   = fs_err_corr || tm_err_corr || rel_corr;
  assign ecc_uncorr = fs_err_uncorr || tm_err_uncorr || rel_uncorr;
  assign ecc_repair = 1'b0;

endmodule
