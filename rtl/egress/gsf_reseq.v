// ============================================================================
// gsf_reseq.v
// Egress resequencer: per-flow windows and loss timers
// ============================================================================
`include "gsf_defs.vh"

module gsf_reseq #(
    parameter NODES        = 16,
    parameter CLASSES      = 4,
    parameter LINKS        = 4,
    parameter FLOW_W       = $clog2(NODES * CLASSES),
    parameter WINDOW_CLEAR = 1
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
    input  wire              leave_ready,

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
    output wire                   nxt_rsp_owed,

    // Next expected sequence set by resync
    input  wire                   seta_valid,
    output wire                   seta_ready,
    input  wire [     FLOW_W-1:0] seta_flow,
    input  wire [`GSF_FSEQ_W-1:0] seta_seq,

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

  // Map bits lined up from the first sequence a span can end on
  localparam TAIL_W = `GSF_WINDOW;

  // Pipeline operations
  localparam OP_W = 3;
  localparam [OP_W-1:0] OP_ARRIVE = 3'd0;
  localparam [OP_W-1:0] OP_EXPIRE = 3'd1;
  localparam [OP_W-1:0] OP_ARM = 3'd2;
  localparam [OP_W-1:0] OP_NEXT = 3'd3;
  localparam [OP_W-1:0] OP_SETA = 3'd4;
  localparam [OP_W-1:0] OP_REPAIR = 3'd5;

  // Release run {lossy, length, first sequence, flow}. An expiry can span
  // up to 1,023 sequences.
  localparam LEN_W = 10;
  localparam FREE_DEPTH = 6;
  localparam FREE_CW = $clog2(FREE_DEPTH + 1);
  localparam CLAIM_W = 6;

  localparam [SEQ_W-1:0] WINDOW = `GSF_WINDOW;
  localparam [SEQ_W-1:0] SEQ_HALF = 1 << (SEQ_W - 1);
  localparam [SEQ_W-1:0] SEQ_ONE = 1;
  localparam integer NODE_LIMIT = NODES;
  localparam integer CLASS_LIMIT = CLASSES;
  localparam [LEN_W-1:0] LEN_ONE = 1;
  localparam [CLAIM_W-1:0] FREE_LIMIT = FREE_DEPTH;

  // Bit i set while bits 0 to i are all set (prefix AND, log depth)
  function [TAIL_W-1:0] low_run;
    input [TAIL_W-1:0] bits;
    integer span;
    integer index;
    reg [TAIL_W-1:0] acc;
    begin
      acc = bits;
      for (span = 1; span < TAIL_W; span = span * 2) begin
        for (index = TAIL_W - 1; index >= span; index = index - 1) begin
          acc[index] = acc[index] & acc[index-span];
        end
      end
      low_run = acc;
    end
  endfunction

  // Length of a thermometer code below 64
  function [WIN_W-1:0] therm_count;
    input [TAIL_W-1:0] therm;
    integer weight;
    integer low;
    reg [WIN_W-1:0] count;
    begin
      count = {WIN_W{1'b0}};
      for (weight = 0; weight < WIN_W; weight = weight + 1) begin
        for (low = (1 << weight) - 1; low < TAIL_W - 1; low = low + (2 << weight)) begin
          count[weight] = count[weight] | (therm[low] & ~therm[low+(1<<weight)]);
        end
      end
      therm_count = count;
    end
  endfunction

  // ----------------------------------------------------------------------------
  // Initialization
  // ----------------------------------------------------------------------------
  // The window banks take longest to clear, so their walk in u_rel paces the
  // flow state and loss timer RAMs here as well
  wire              rel_init_done;
  wire [FLOW_W-1:0] init_flow;
  wire              scrub_on = scrub_en && rel_init_done;

  assign init_done = rel_init_done;

  // ----------------------------------------------------------------------------
  // Pipeline registers
  // ----------------------------------------------------------------------------
  // S0 issues and reads, S1 takes the read word, S2 and S3 compute the new
  // word, S4 writes it back and raises the events.
  reg                s1_valid_reg;
  reg  [   OP_W-1:0] s1_op_reg;
  reg  [ FLOW_W-1:0] s1_flow_reg;
  reg  [  SEQ_W-1:0] s1_seq_reg;
  reg  [  ENT_W-1:0] s1_ent_reg;
  reg                s1_foreign_reg;

  reg                s2_valid_reg;
  reg  [   OP_W-1:0] s2_op_reg;
  reg  [ FLOW_W-1:0] s2_flow_reg;
  reg  [  SEQ_W-1:0] s2_seq_reg;
  reg  [  ENT_W-1:0] s2_ent_reg;
  reg                s2_foreign_reg;
  reg  [   FS_W-1:0] s2_word_reg;
  reg                s2_late_reg;
  reg                s2_far_reg;
  reg                s2_owed_reg;

  reg                s3_valid_reg;
  reg  [ FLOW_W-1:0] s3_flow_reg;
  reg  [  SEQ_W-1:0] s3_seq_reg;
  reg  [  ENT_W-1:0] s3_ent_reg;
  reg  [  SEQ_W-1:0] s3_next_seq_reg;
  reg                s3_armed_reg;
  reg  [  SEQ_W-1:0] s3_tseq_reg;
  reg                s3_release_reg;
  reg                s3_store_reg;
  reg                s3_dup_reg;
  reg                s3_stale_reg;
  reg                s3_beyond_reg;
  reg                s3_expire_reg;
  reg                s3_reach_reg;
  reg                s3_arm_reg;
  reg                s3_seta_reg;
  reg                s3_query_reg;
  reg                s3_owed_reg;
  reg                s3_repair_reg;
  reg  [  WIN_W-1:0] s3_bit_reg;
  reg  [ TAIL_W-1:0] s3_tail_reg;
  reg  [  SEQ_W-1:0] s3_origin_reg;
  reg  [  LEN_W-1:0] s3_len_reg;
  reg  [  SEQ_W-1:0] s3_tseq_gap_reg;

  reg                s4_valid_reg;
  reg  [ FLOW_W-1:0] s4_flow_reg;
  reg  [   FS_W-1:0] s4_word_reg;
  reg                s4_write_reg;
  reg                s4_next_reg;
  reg                s4_acct_reg;
  reg                s4_win_we_reg;
  reg  [  WIN_W-1:0] s4_win_index_reg;
  reg  [  ENT_W-1:0] s4_ent_reg;
  reg                s4_drop_reg;
  reg                s4_dup_reg;
  reg                s4_stale_reg;
  reg                s4_beyond_reg;
  reg                s4_timer_reg;
  reg                s4_run_reg;
  reg                s4_repair_reg;
  reg                s4_lossy_reg;
  reg                s4_expire_idle_reg;
  reg  [  LEN_W-1:0] s4_len_reg;
  reg  [  SEQ_W-1:0] s4_first_reg;
  reg                s4_idle_reg;
  reg                s4_owed_reg;

  wire               s4_write = s4_valid_reg && s4_write_reg;

  // ----------------------------------------------------------------------------
  // Queues behind the pipeline
  // ----------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */
  wire               drop_full;
  /* verilator lint_on UNUSEDSIGNAL */
  wire               drop_empty;
  wire [FREE_CW-1:0] drop_count;

  gsf_fifo #(
      .WIDTH(SW),
      .DEPTH(FREE_DEPTH)
  ) u_drop_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (s4_valid_reg && s4_drop_reg),
      .push_data(s4_ent_reg[SW-1:0]),
      .full     (drop_full),
      .pop      (free_valid && free_ready),
      .pop_data (free_slot),
      .empty    (drop_empty),
      .count    (drop_count)
  );

  assign free_valid = !drop_empty;

  // ----------------------------------------------------------------------------
  // Loss timers
  // ----------------------------------------------------------------------------
  wire              tm_push = s4_valid_reg && s4_timer_reg;
  wire              tm_pop;
  wire              tm_expired;
  wire [FLOW_W-1:0] tm_head_flow;
  wire              tm_err_corr;
  wire              tm_err_uncorr;

  gsf_reseq_timer #(
      .FLOWS (FLOWS),
      .FLOW_W(FLOW_W)
  ) u_timer (
      .clk             (clk),
      .rst_n           (rst_n),
      .init_busy       (!rel_init_done),
      .init_flow       (init_flow),
      .scrub_en        (scrub_on),
      .cfg_loss_timeout(cfg_loss_timeout),
      .push            (tm_push),
      .push_flow       (s4_flow_reg),
      .pop             (tm_pop),
      .expired         (tm_expired),
      .head_flow       (tm_head_flow),
      .ecc_corr        (tm_err_corr),
      .ecc_uncorr      (tm_err_uncorr)
  );

  // ----------------------------------------------------------------------------
  // Issue
  // ----------------------------------------------------------------------------
  // An operation on the flow that S1 holds would need the S3 result before
  // its own S2, so it waits one cycle. Older operations are forwarded.
  //
  // The issue slot of each cycle is given one cycle ahead to one port, and
  // that port's ready is its turn register, so no input reaches a ready.
  // A turn goes only to a request that was already waiting and was checked
  // against the operation issued beside it. Every port holds its request
  // and payload until taken, so the request taken is the one checked. A
  // repair run or a loss expiry takes a slot that no port was given.
  reg  [  LINKS-1:0] turn_link_reg;
  reg  [LINK_IW-1:0] turn_index_reg;
  reg                turn_seta_reg;
  reg                turn_arm_reg;
  reg                turn_next_reg;
  reg                lossy_busy_reg;

  wire [  LINKS-1:0] link_clash;
  wire [  LINKS-1:0] in_req;
  wire [  LINKS-1:0] in_grant;
  wire [LINK_IW-1:0] in_index;
  wire               issue_arrive;
  wire               issue_expire;
  wire               issue_repair;
  wire               issue_seta;
  wire               issue_arm;
  wire               issue_next;
  wire               issue;
  reg  [ FLOW_W-1:0] s0_flow;

  genvar link;
  generate
    for (link = 0; link < LINKS; link = link + 1) begin : g_link
      /* verilator lint_off UNUSEDSIGNAL */
      wire [EDW-1:0] desc = s_data_desc[link*EDW+:EDW];
      wire [`GSF_NODE_W-1:0] src = desc[`GSF_ED_SRC];
      wire [`GSF_CLASS_W-1:0] class_id = desc[`GSF_ED_CLASS];
      /* verilator lint_on UNUSEDSIGNAL */
      wire [FLOW_W-1:0] flow = {src[NODE_IW-1:0], class_id[CLASS_IW-1:0]};
      assign link_clash[link] = issue && (flow == s0_flow);
    end
  endgenerate

  // Operation taken in this cycle
  wire [EDW-1:0] in_desc = s_data_desc[turn_index_reg*EDW+:EDW];
  // Wire fields are wider than the flow index in the small build
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`GSF_NODE_W-1:0] in_src = in_desc[`GSF_ED_SRC];
  wire [`GSF_CLASS_W-1:0] in_class = in_desc[`GSF_ED_CLASS];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [FLOW_W-1:0] in_flow = {in_src[NODE_IW-1:0], in_class[CLASS_IW-1:0]};

  // A source or class outside the build can't have been granted
  wire in_foreign = ({1'b0, in_src} >= NODE_LIMIT[`GSF_NODE_W:0]) ||
                    ({1'b0, in_class} >= CLASS_LIMIT[`GSF_CLASS_W:0]);

  wire port_turn = (|turn_link_reg) || turn_seta_reg || turn_arm_reg || turn_next_reg;
  wire issue_open = rel_init_done && !s4_write;
  wire expire_clash = s1_valid_reg && (tm_head_flow == s1_flow_reg);
  wire rel_repair_soon;
  wire repair_valid;
  wire [FLOW_W-1:0] repair_flow;
  wire repair_clash = s1_valid_reg && (repair_flow == s1_flow_reg);

  assign issue_arrive = |(turn_link_reg & s_data_valid);
  assign issue_seta = turn_seta_reg && seta_valid;
  assign issue_arm = turn_arm_reg && arm_valid;
  assign issue_next = turn_next_reg && nxt_req_valid;
  assign issue_repair = issue_open && !port_turn && repair_valid && !repair_clash;
  assign issue_expire = issue_open && !port_turn && !issue_repair && tm_expired && !expire_clash &&
                        !lossy_busy_reg;
  assign issue = issue_arrive || issue_repair || issue_expire || issue_seta || issue_arm ||
                 issue_next;
  assign tm_pop = issue_expire;

  assign s_data_ready = turn_link_reg;
  assign seta_ready = turn_seta_reg;
  assign arm_ready = turn_arm_reg;
  assign nxt_req_ready = turn_next_reg;

  // Arrivals that may drop a cell hold a place for its slot from issue until
  // the push
  wire s1_arrive = s1_valid_reg && (s1_op_reg == OP_ARRIVE);
  wire s2_arrive = s2_valid_reg && (s2_op_reg == OP_ARRIVE);
  wire s3_arrive = s3_valid_reg && (s3_release_reg || s3_store_reg || s3_dup_reg ||
                                    s3_stale_reg || s3_beyond_reg);
  wire s4_drops = s4_valid_reg && s4_drop_reg;
  wire [CLAIM_W-1:0] drop_claim = {{(CLAIM_W - FREE_CW) {1'b0}}, drop_count} +
      {{(CLAIM_W - 1) {1'b0}}, s1_arrive} + {{(CLAIM_W - 1) {1'b0}}, s2_arrive} +
      {{(CLAIM_W - 1) {1'b0}}, s3_arrive} + {{(CLAIM_W - 1) {1'b0}}, s4_drops};

  // Next cycle's claim can't pass this one's plus the arrival now issued,
  // as every claimed place moves on or becomes a push
  wire [CLAIM_W-1:0] drop_claim_next = drop_claim + {{(CLAIM_W - 1) {1'b0}}, issue_arrive};

  // A new next sequence must not join a release still owed to the flow, so
  // the set waits until no run of the flow is queued or on its way. These
  // terms look one cycle ahead and hold every operation that can reach S2
  // or later by then.
  wire rel_queued;
  wire s1_run_seta = s1_valid_reg && ((s1_op_reg == OP_ARRIVE) || (s1_op_reg == OP_EXPIRE)) &&
                     (s1_flow_reg == seta_flow);
  wire s2_run_seta = s2_valid_reg && ((s2_op_reg == OP_ARRIVE) || (s2_op_reg == OP_EXPIRE)) &&
                     (s2_flow_reg == seta_flow);
  wire s3_run_seta = s3_valid_reg && (s3_release_reg || s3_expire_reg) &&
                     (s3_flow_reg == seta_flow);
  wire s4_run_seta = s4_valid_reg && s4_run_reg && (s4_flow_reg == seta_flow);
  wire seta_owed = rel_queued || s1_run_seta || s2_run_seta || s3_run_seta || s4_run_seta;

  // ----------------------------------------------------------------------------
  // Turns for the next cycle
  // ----------------------------------------------------------------------------
  // A write-back owns the single port, so no turn is given for its cycle
  wire s4_write_next = s3_valid_reg && (s3_release_reg || s3_store_reg || s3_expire_reg ||
                                        s3_arm_reg || s3_seta_reg);
  wire open_next = rel_init_done && !s4_write_next;
  wire arrive_open = open_next && (drop_claim_next < FREE_LIMIT);
  wire seta_clash = issue && (seta_flow == s0_flow);
  wire arm_clash = issue && (arm_flow == s0_flow);
  wire next_clash = issue && (nxt_req_flow == s0_flow);

  // A waiting repair is given the next slot ahead of every port, so a flow
  // that lost its queue word or run end is queued again within a fixed
  // number of cycles however busy the links are. Repairs are rare, so the
  // ports lose at most one slot to each.
  wire repair_next = open_next && repair_valid && !issue_repair &&
                     !(issue && (repair_flow == s0_flow));

  wire link_open = arrive_open && !repair_next && !rel_repair_soon;

  assign in_req = s_data_valid & ~turn_link_reg & ~link_clash & {LINKS{link_open}};

  gsf_rr_arb #(
      .N(LINKS)
  ) u_in_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (in_req),
      .grant    (in_grant),
      .grant_idx(in_index),
      .accept   (1'b1)
  );

  wire link_next = |in_req;
  wire port_open = open_next && !repair_next;
  wire seta_next = port_open && !link_next && seta_valid && !turn_seta_reg && !seta_clash &&
                   !seta_owed;
  wire arm_next = port_open && !link_next && !seta_next && arm_valid && !turn_arm_reg && !arm_clash;
  wire query_next = port_open && !link_next && !seta_next && !arm_next && nxt_req_valid &&
                    !turn_next_reg && !next_clash;

  always @(posedge clk) begin
    if (!rst_n) begin
      turn_link_reg  <= {LINKS{1'b0}};
      turn_index_reg <= {LINK_IW{1'b0}};
      turn_seta_reg  <= 1'b0;
      turn_arm_reg   <= 1'b0;
      turn_next_reg  <= 1'b0;
    end else begin
      turn_link_reg  <= in_grant;
      turn_index_reg <= in_index;
      turn_seta_reg  <= seta_next;
      turn_arm_reg   <= arm_next;
      turn_next_reg  <= query_next;
    end
  end

  reg [ OP_W-1:0] s0_op;
  reg [SEQ_W-1:0] s0_seq;

  always @(*) begin
    if (issue_arrive) begin
      s0_op   = OP_ARRIVE;
      s0_flow = in_flow;
      s0_seq  = in_desc[`GSF_ED_FSEQ];
    end else if (issue_repair) begin
      s0_op   = OP_REPAIR;
      s0_flow = repair_flow;
      s0_seq  = {SEQ_W{1'b0}};
    end else if (issue_expire) begin
      s0_op   = OP_EXPIRE;
      s0_flow = tm_head_flow;
      s0_seq  = {SEQ_W{1'b0}};
    end else if (issue_seta) begin
      s0_op   = OP_SETA;
      s0_flow = seta_flow;
      s0_seq  = seta_seq;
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
  wire fs_req = !rel_init_done || issue || s4_write;
  wire fs_we = !rel_init_done || s4_write;
  wire [FLOW_W-1:0] fs_addr = !rel_init_done ? init_flow : s4_write ? s4_flow_reg : s0_flow;
  wire [FS_W-1:0] fs_wdata = !rel_init_done ? {FS_W{1'b0}} : s4_word_reg;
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
      .scrub_en     (scrub_on),
      .err_corr     (fs_err_corr),
      .err_uncorr   (fs_err_uncorr)
  );

  // ----------------------------------------------------------------------------
  // S1: read word and forwarding
  // ----------------------------------------------------------------------------
  // The word read at S0 misses the writes of the operations then in S2 and
  // S3. The one now in S4 is taken here, and the one now in S3 is taken
  // from S4 in the next cycle.
  wire s1_from_s4 = s4_valid_reg && (s4_flow_reg == s1_flow_reg);
  wire s1_from_s3 = s3_valid_reg && (s3_flow_reg == s1_flow_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
      s2_valid_reg <= 1'b0;
      s3_valid_reg <= 1'b0;
      s4_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= issue;
      s2_valid_reg <= s1_valid_reg;
      s3_valid_reg <= s2_valid_reg;
      s4_valid_reg <= s3_valid_reg;
    end
  end

  // An arrival is measured from the oldest sequence still owed to its flow,
  // so that it never takes a window entry that a release has yet to read.
  // Runs already pushed are searched in u_rel. The runs of the operations
  // now in S3 and S4 are younger and are pushed before this one stores.
  wire rel_owed_hit;
  wire rel_owed_far;
  wire s1_owed_s4 = s4_valid_reg && s4_run_reg && (s4_flow_reg == s1_flow_reg);
  wire s1_owed_s3 = s3_valid_reg && (s3_release_reg || (s3_expire_reg && s3_reach_reg) ||
                                     s3_repair_reg) && (s3_flow_reg == s1_flow_reg);
  // A query also reports a release still owed to its flow, the runs of S2
  // included, so a resync discard can wait for the flow's lost markers
  wire s1_owed_s2 = s2_valid_reg && (s2_flow_reg == s1_flow_reg) &&
                    ((s2_op_reg == OP_ARRIVE) || (s2_op_reg == OP_EXPIRE) ||
                     (s2_op_reg == OP_REPAIR));
  wire s1_owed = rel_owed_hit || s1_owed_s4 || s1_owed_s3 || s1_owed_s2;
  wire s1_far = rel_owed_hit ? rel_owed_far :
                s1_owed_s4 ? ((s1_seq_reg - s4_first_reg) >= WINDOW) :
                s1_owed_s3 && ((s1_seq_reg - s3_next_seq_reg) >= WINDOW);

  always @(posedge clk) begin
    if (issue) begin
      s1_op_reg      <= s0_op;
      s1_flow_reg    <= s0_flow;
      s1_seq_reg     <= s0_seq;
      s1_ent_reg     <= {in_desc[`GSF_ED_BCNT], in_desc[`GSF_ED_POS], in_desc[`GSF_ED_SLOT]};
      s1_foreign_reg <= issue_arrive && in_foreign;
    end
    if (s1_valid_reg) begin
      s2_op_reg      <= s1_op_reg;
      s2_flow_reg    <= s1_flow_reg;
      s2_seq_reg     <= s1_seq_reg;
      s2_ent_reg     <= s1_ent_reg;
      s2_foreign_reg <= s1_foreign_reg;
      s2_word_reg    <= s1_from_s4 ? s4_word_reg : fs_rdata;
      s2_late_reg    <= s1_from_s3;
      s2_far_reg     <= s1_far;
      s2_owed_reg    <= s1_owed;
    end
  end

  // ----------------------------------------------------------------------------
  // S2: distance, outcome and span start
  // ----------------------------------------------------------------------------
  wire [FS_W-1:0] s2_word = s2_late_reg ? s4_word_reg : s2_word_reg;
  wire [SEQ_W-1:0] s2_next = s2_word[FS_NEXT_LSB+:SEQ_W];
  wire [MAP_W-1:0] s2_map = s2_word[FS_MAP_LSB+:MAP_W];
  wire s2_armed = s2_word[FS_ARMED];
  wire [SEQ_W-1:0] s2_tseq = s2_word[FS_TSEQ_LSB+:SEQ_W];

  wire s2_arrive_op = (s2_op_reg == OP_ARRIVE);
  wire s2_expire_op = (s2_op_reg == OP_EXPIRE);

  // Distance ahead of the next expected sequence: 1..63 inside the window,
  // up to 1,023 ahead, and the upper half of the sequence space behind. An
  // expiry measures the timer sequence instead of a cell.
  wire [SEQ_W-1:0] s2_target = s2_expire_op ? s2_tseq : s2_seq_reg;
  wire [SEQ_W-1:0] s2_dist = s2_target - s2_next;
  wire [SEQ_W-1:0] s2_skip = s2_target + ~s2_next;
  wire s2_in_order = (s2_dist == {SEQ_W{1'b0}});
  wire s2_behind = s2_dist[SEQ_W-1];
  wire s2_ahead = !s2_in_order && (s2_dist < WINDOW);
  wire s2_reach = !s2_in_order && !s2_behind;
  wire [TAIL_W-1:0] s2_hit = {{(TAIL_W - 1) {1'b0}}, 1'b1} << s2_dist[WIN_W-1:0];
  wire s2_present = |({s2_map, 1'b0} & s2_hit);

  // A cell that would take the entry of one still owed to a release run
  // is beyond the window as well
  wire s2_owed_clash = s2_far_reg && (s2_in_order || (s2_ahead && !s2_present));

  // Span tail: map bits from the first sequence the span can end on. An
  // in-order cell starts the span at itself, a reaching expiry at the timer
  // sequence, and an expiry with nothing to declare at the next sequence.
  wire s2_cut = s2_skip[SEQ_W-1:WIN_W] != {(SEQ_W - WIN_W) {1'b0}};
  wire [MAP_W-1:0] s2_shifted = s2_cut ? {MAP_W{1'b0}} : s2_map >> s2_skip[WIN_W-1:0];
  reg [TAIL_W-1:0] s2_tail;
  reg [SEQ_W-1:0] s2_origin;
  reg [LEN_W-1:0] s2_len;

  always @(*) begin
    if (!s2_expire_op) begin
      s2_tail   = {1'b0, s2_map};
      s2_origin = s2_seq_reg + SEQ_ONE;
      s2_len    = LEN_ONE;
    end else if (s2_reach) begin
      s2_tail   = {1'b0, s2_shifted};
      s2_origin = s2_tseq;
      s2_len    = s2_dist[LEN_W-1:0];
    end else begin
      s2_tail   = {s2_map, 1'b0};
      s2_origin = s2_next;
      s2_len    = {LEN_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (s2_valid_reg) begin
      s3_flow_reg <= s2_flow_reg;
      s3_seq_reg <= s2_seq_reg;
      s3_ent_reg <= s2_ent_reg;
      s3_next_seq_reg <= s2_next;
      s3_armed_reg <= s2_armed;
      s3_tseq_reg <= s2_tseq;
      s3_release_reg <= s2_arrive_op && !s2_foreign_reg && s2_in_order && !s2_far_reg;
      s3_store_reg <= s2_arrive_op && !s2_foreign_reg && s2_ahead && !s2_present && !s2_far_reg;
      s3_dup_reg <= s2_arrive_op && !s2_foreign_reg && s2_ahead && s2_present;
      s3_stale_reg <= s2_arrive_op && !s2_foreign_reg && !s2_in_order && s2_behind;
      s3_beyond_reg   <= s2_arrive_op && (s2_foreign_reg || (!s2_in_order && !s2_behind &&
                                                             !s2_ahead) || s2_owed_clash);
      s3_expire_reg <= s2_expire_op;
      s3_reach_reg <= s2_reach;
      s3_arm_reg <= (s2_op_reg == OP_ARM) && s2_reach && !s2_armed;
      s3_seta_reg <= (s2_op_reg == OP_SETA);
      s3_query_reg <= (s2_op_reg == OP_NEXT);
      s3_owed_reg <= s2_owed_reg;
      s3_repair_reg <= (s2_op_reg == OP_REPAIR);
      s3_bit_reg <= s2_dist[WIN_W-1:0];
      s3_tail_reg <= s2_tail;
      s3_origin_reg <= s2_origin;
      s3_len_reg <= s2_len;
      s3_tseq_gap_reg <= s2_tseq - s2_origin;
    end
  end

  // ----------------------------------------------------------------------------
  // S3: span end, lowest held cell and new word
  // ----------------------------------------------------------------------------
  // The tail holds the whole map except after a reaching expiry, which
  // replaces the map with the span map anyway
  wire [SEQ_W-1:0] s3_next = s3_next_seq_reg;
  wire [MAP_W-1:0] s3_map = s3_expire_reg ? s3_tail_reg[TAIL_W-1:1] : s3_tail_reg[MAP_W-1:0];
  wire s3_armed = s3_armed_reg;
  wire [SEQ_W-1:0] s3_tseq = s3_tseq_reg;

  // Present cells that continue the span, then the first held cell past it
  wire [TAIL_W-1:0] s3_run = low_run(s3_tail_reg);
  wire [WIN_W-1:0] s3_run_len = therm_count(s3_run);
  wire [TAIL_W-1:0] s3_rest = s3_tail_reg & ~s3_run;
  wire [WIN_W-1:0] s3_rest_gap = therm_count(low_run(~s3_rest));
  wire s3_left = (s3_rest != {TAIL_W{1'b0}});

  wire [SEQ_W-1:0] s3_span_next = s3_origin_reg + {{(SEQ_W - WIN_W) {1'b0}}, s3_run_len};
  wire [LEN_W-1:0] s3_span_len = s3_len_reg + {{(LEN_W - WIN_W) {1'b0}}, s3_run_len};
  wire [SEQ_W-1:0] s3_left_seq = s3_origin_reg + {{(SEQ_W - WIN_W) {1'b0}}, s3_rest_gap};
  wire [MAP_W-1:0] s3_span_map = s3_tail_reg[TAIL_W-1:1] >> s3_run_len;
  wire [SEQ_W-1:0] s3_tseq_ahead = s3_tseq_gap_reg - {{(SEQ_W - WIN_W) {1'b0}}, s3_run_len};
  wire s3_tseq_live = (s3_tseq_ahead != {SEQ_W{1'b0}}) && (s3_tseq_ahead < SEQ_HALF);
  wire [MAP_W-1:0] s3_store_mask = {{(MAP_W - 1) {1'b0}}, 1'b1} << (s3_bit_reg - 1'b1);

  reg [SEQ_W-1:0] s3_new_next;
  reg [MAP_W-1:0] s3_new_map;
  reg s3_new_armed;
  reg [SEQ_W-1:0] s3_new_tseq;
  reg s3_timer;

  always @(*) begin
    s3_new_next  = s3_next;
    s3_new_map   = s3_map;
    s3_new_armed = s3_armed;
    s3_new_tseq  = s3_tseq;
    s3_timer     = 1'b0;
    if (s3_release_reg) begin
      s3_new_next = s3_span_next;
      s3_new_map  = s3_span_map;
      s3_new_tseq = s3_tseq_live ? s3_tseq : s3_span_next;
    end
    if (s3_store_reg) begin
      s3_new_map = s3_map | s3_store_mask;
    end
    if ((s3_store_reg && !s3_armed) || s3_arm_reg) begin
      s3_new_armed = 1'b1;
      s3_new_tseq  = s3_seq_reg;
      s3_timer     = 1'b1;
    end
    // After an expiry a new timer takes the lowest cell still held
    if (s3_expire_reg) begin
      s3_new_next  = s3_span_next;
      s3_new_map   = s3_span_map;
      s3_new_armed = s3_left;
      s3_new_tseq  = s3_left ? s3_left_seq : s3_span_next;
      s3_timer     = s3_left;
    end
    if (s3_seta_reg) begin
      s3_new_next = s3_seq_reg;
      s3_new_tseq = s3_seq_reg;
    end
  end

  wire s3_expire_release = s3_expire_reg && s3_reach_reg;

  always @(posedge clk) begin
    if (s3_valid_reg) begin
      s4_flow_reg <= s3_flow_reg;
      s4_word_reg <= {s3_new_tseq, s3_new_armed, s3_new_map, s3_new_next};
      s4_write_reg <= s3_release_reg || s3_store_reg || s3_expire_reg || s3_arm_reg || s3_seta_reg;
      s4_next_reg <= s3_query_reg;
      s4_acct_reg <= s3_release_reg || s3_store_reg;
      s4_win_we_reg <= s3_release_reg || s3_store_reg;
      s4_win_index_reg <= s3_seq_reg[WIN_W-1:0];
      s4_ent_reg <= s3_ent_reg;
      s4_drop_reg <= s3_dup_reg || s3_stale_reg || s3_beyond_reg;
      s4_dup_reg <= s3_dup_reg;
      s4_stale_reg <= s3_stale_reg;
      s4_beyond_reg <= s3_beyond_reg;
      s4_timer_reg <= s3_timer;
      s4_run_reg <= s3_release_reg || s3_expire_release || s3_repair_reg;
      s4_repair_reg <= s3_repair_reg;
      s4_lossy_reg <= s3_expire_release;
      s4_expire_idle_reg <= s3_expire_reg && !s3_reach_reg;
      s4_len_reg <= s3_repair_reg ? {LEN_W{1'b0}} : s3_span_len;
      s4_first_reg <= s3_next;
      s4_idle_reg <= (s3_tail_reg[MAP_W-1:0] == {MAP_W{1'b0}}) && !s3_armed_reg;
      s4_owed_reg <= s3_owed_reg;
    end
  end

  // ----------------------------------------------------------------------------
  // S4: write-back and events
  // ----------------------------------------------------------------------------
  assign ev_duplicate = s4_valid_reg && s4_dup_reg;
  assign ev_stale = s4_valid_reg && s4_stale_reg;
  assign ev_beyond = s4_valid_reg && s4_beyond_reg;

  assign nxt_rsp_valid = s4_valid_reg && s4_next_reg;
  assign nxt_rsp_seq = s4_word_reg[FS_NEXT_LSB+:SEQ_W];
  assign nxt_rsp_idle = s4_idle_reg;
  assign nxt_rsp_owed = s4_owed_reg;

  wire s4_acct = s4_valid_reg && s4_acct_reg;

  // ----------------------------------------------------------------------------
  // Window and release runs
  // ----------------------------------------------------------------------------
  wire rel_declared;
  wire rel_lossy_done;
  wire rel_corr;
  wire rel_uncorr;
  wire rel_repair;

  gsf_reseq_rel #(
      .NODES       (NODES),
      .CLASSES     (CLASSES),
      .FLOW_W      (FLOW_W),
      .LEN_W       (LEN_W),
      .WINDOW_CLEAR(WINDOW_CLEAR)
  ) u_rel (
      .clk          (clk),
      .rst_n        (rst_n),
      .scrub_en     (scrub_en),
      .init_done    (rel_init_done),
      .init_flow    (init_flow),
      .run_push     (s4_valid_reg && s4_run_reg),
      .run_push_data({s4_lossy_reg, s4_len_reg, s4_first_reg, s4_flow_reg}),
      .run_repair   (s4_valid_reg && s4_repair_reg),
      .mask_load    (s2_valid_reg && s2_expire_op && s2_reach),
      .mask_data    ({s2_map, 1'b0}),
      .probe_flow   (seta_flow),
      .probe_queued (rel_queued),
      .start_read   (issue_arrive),
      .start_flow   (s0_flow),
      .owed_check   (s1_arrive),
      .owed_flow    (s1_flow_reg),
      .owed_seq     (s1_seq_reg),
      .owed_hit     (rel_owed_hit),
      .owed_far     (rel_owed_far),
      .repair_soon  (rel_repair_soon),
      .repair_valid (repair_valid),
      .repair_taken (issue_repair),
      .repair_flow  (repair_flow),
      .win_we       (s4_valid_reg && s4_win_we_reg),
      .win_flow     (s4_flow_reg),
      .win_index    (s4_win_index_reg),
      .win_ent      (s4_ent_reg),
      .hold_lost    (s3_valid_reg && (s3_release_reg || s3_store_reg)),
      .m_rel_valid  (m_rel_valid),
      .m_rel_ready  (m_rel_ready),
      .m_rel_desc   (m_rel_desc),
      .leave_valid  (leave_valid),
      .leave_flow   (leave_flow),
      .leave_ready  (leave_ready),
      .declared     (rel_declared),
      .lossy_done   (rel_lossy_done),
      .ecc_corr     (rel_corr),
      .ecc_uncorr   (rel_uncorr),
      .ecc_repair   (rel_repair)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      lossy_busy_reg <= 1'b0;
    end else if (issue_expire) begin
      lossy_busy_reg <= 1'b1;
    end else if (rel_lossy_done || (s4_valid_reg && s4_expire_idle_reg)) begin
      lossy_busy_reg <= 1'b0;
    end
  end

  // ----------------------------------------------------------------------------
  // Accounting and errors
  // ----------------------------------------------------------------------------
  assign acct_valid = s4_acct || rel_declared;
  assign acct_flow  = rel_declared ? leave_flow : s4_flow_reg;
  assign acct_lost  = rel_declared;
  assign ev_lost    = rel_declared;

  // The error events of every RAM here are merged into one register each, so
  // the ports leave from flops. The counters see them one cycle later.
  reg ecc_corr_reg;
  reg ecc_uncorr_reg;
  reg ecc_repair_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ecc_corr_reg   <= 1'b0;
      ecc_uncorr_reg <= 1'b0;
      ecc_repair_reg <= 1'b0;
    end else begin
      ecc_corr_reg   <= fs_err_corr || tm_err_corr || rel_corr;
      ecc_uncorr_reg <= fs_err_uncorr || tm_err_uncorr || rel_uncorr;
      ecc_repair_reg <= rel_repair;
    end
  end

  assign ecc_corr   = ecc_corr_reg;
  assign ecc_uncorr = ecc_uncorr_reg;
  assign ecc_repair = ecc_repair_reg;

endmodule
