// ============================================================================
// gsf_egr_sched.v
// Egress credit scheduler: reservation, shaper, grants
// ============================================================================
`include "gsf_defs.vh"

module gsf_egr_sched #(
    parameter NODES      = 16,
    parameter CLASSES    = 4,
    parameter EBUF_CELLS = 1024,
    parameter FLOW_W     = $clog2(NODES * CLASSES)
) (
    input  wire clk,
    input  wire rst_n,
    output wire init_done,
    input  wire scrub_en,

    // Configuration
    input wire                 cfg_enable,
    input wire [         15:0] cfg_shaper_rate,
    input wire [         15:0] cfg_shaper_burst,
    input wire [CLASSES*8-1:0] cfg_class_weight,
    input wire [         15:0] cfg_refresh_time,

    // Credit entries from and to the peer controller
    input  wire                   ce_in_valid,
    output wire                   ce_in_ready,
    input  wire [`GSF_CENT_W-1:0] ce_in,
    output wire                   ce_out_valid,
    input  wire                   ce_out_ready,
    output wire [`GSF_CENT_W-1:0] ce_out,

    // Accounting events from the resequencer
    input  wire              acct_valid,
    input  wire [FLOW_W-1:0] acct_flow,
    input  wire              acct_lost,
    input  wire              leave_valid,
    input  wire [FLOW_W-1:0] leave_flow,
    output wire              leave_ready,

    // Data slots freed by output or discard, and a free entry lost to ECC
    input wire [1:0] space_cells,
    input wire       space_lost,

    // Cells granted and not accounted, answered for every state entry
    output wire                   mark_valid,
    output wire [     FLOW_W-1:0] mark_flow,
    output wire [`GSF_FSEQ_W-1:0] mark_cells,

    // Status and events
    output wire [`GSF_SLOT_W:0] unreserved,
    output wire                 ev_reserve_wait,
    output wire                 ecc_corr,
    output wire                 ecc_uncorr,
    output wire                 ecc_repair
);

  localparam FLOWS = NODES * CLASSES;
  localparam NODE_IW = (NODES > 1) ? $clog2(NODES) : 1;
  localparam CLASS_IW = (CLASSES > 1) ? $clog2(CLASSES) : 1;
  localparam integer NODE_COUNT = NODES;
  localparam [`GSF_NODE_W:0] NODE_LIMIT = NODE_COUNT[`GSF_NODE_W:0];
  localparam integer CLASS_COUNT = CLASSES;
  localparam [`GSF_CLASS_W:0] CLASS_LIMIT = CLASS_COUNT[`GSF_CLASS_W:0];
  localparam CW = `GSF_COUNT_W;
  localparam SEQ_W = `GSF_FSEQ_W;
  localparam EPOCH_W = `GSF_EPOCH_W;
  localparam UNRES_W = `GSF_SLOT_W + 1;
  localparam integer DATA_CELLS = EBUF_CELLS - `GSF_CTRL_SLOTS;
  localparam LOST_W = 3;

  // Every reservation leaves two unreserved slots for takes it cannot see or
  // that come before the next slot is freed: free entries lost in both
  // copies and cells that arrive past their reservation.
  localparam [CW:0] LOST_GUARD = 2;
  localparam [UNRES_W:0] RETRY_GUARD = 2;
  localparam integer LAST_FLOW = FLOWS - 1;

  // Grant RAM word: six counts, epoch, sequence base, frozen, no state
  localparam WORD_W = 6 * CW + EPOCH_W + SEQ_W + 2;

  // Pipeline operations, the same codes as in gsf_esched_update
  localparam OP_W = 4;
  localparam [OP_W-1:0] OP_ACCT = 4'd0;
  localparam [OP_W-1:0] OP_LEAVE = 4'd1;
  localparam [OP_W-1:0] OP_REQUEST = 4'd2;
  localparam [OP_W-1:0] OP_RETURN = 4'd3;
  localparam [OP_W-1:0] OP_RESERVE = 4'd4;
  localparam [OP_W-1:0] OP_GRANT = 4'd5;
  localparam [OP_W-1:0] OP_REFRESH = 4'd6;
  localparam [OP_W-1:0] OP_FREEZE = 4'd7;
  localparam [OP_W-1:0] OP_STATE = 4'd8;
  localparam [OP_W-1:0] OP_DONE = 4'd9;
  localparam [OP_W-1:0] OP_NONE = 4'd15;

  // Shaper bucket in cells with sixteen fraction bits and a sign bit
  localparam FRAC_W = 16;
  localparam BUCKET_W = 17 + FRAC_W;
  localparam [CW-1:0] CREDIT_CELLS = `GSF_CREDIT_CELLS;
  localparam [CW-1:0] WINDOW_CELLS = `GSF_WINDOW;

  localparam OUT_DEPTH = 2;
  localparam OUT_W = FLOW_W + CW + EPOCH_W;
  localparam EVQ_COUNT_W = 7;
  localparam EVQ_DEPTH = 4;
  localparam CE_DEPTH = 2;

  // ----------------------------------------------------------------------------
  // Helpers
  // ----------------------------------------------------------------------------
  function automatic [FLOWS-1:0] onehot;
    input [FLOW_W-1:0] flow;
    begin
      onehot       = {FLOWS{1'b0}};
      onehot[flow] = 1'b1;
    end
  endfunction

  // Space after one cycle's counts, stopped at zero, as {seen, floor, owed,
  // sum}. Seen is the space that the next cycle's reservation sees. Cells
  // taken that find no space stay owed, at most all ones. Cells are owed
  // only when the sum is stopped at zero, and then nothing is seen, so seen
  // is formed from the counts in one three-way difference beside the sum.
  localparam SPACE_W = 2 * (CW + 1) + LOST_W + 1;

  function automatic [SPACE_W-1:0] space_step;
    input [CW:0] up;
    input [CW:0] down_kept;
    input lost;
    input [CW:0] ahead;
    reg [CW:0] down;
    reg floor;
    reg [CW:0] sum;
    reg [CW:0] shortfall;
    reg [LOST_W-1:0] owed_next;
    reg [CW+2:0] left;
    reg [CW:0] seen;
    begin
      down = down_kept + {{CW{1'b0}}, lost};
      floor = (up < down);
      sum = floor ? {(CW + 1) {1'b0}} : (up - down);
      shortfall = down - up;
      owed_next = !floor ? {LOST_W{1'b0}} :
          (|shortfall[CW:LOST_W]) ? {LOST_W{1'b1}} : shortfall[LOST_W-1:0];
      left = {2'b00, up} - {2'b00, down} - {2'b00, ahead};
      seen = (floor || left[CW+2]) ? {(CW + 1) {1'b0}} : left[CW:0];
      space_step = {seen, floor, owed_next, sum};
    end
  endfunction

  // ----------------------------------------------------------------------------
  // Initialization
  // ----------------------------------------------------------------------------
  reg              init_done_reg;
  reg [FLOW_W-1:0] init_flow_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      init_done_reg <= 1'b0;
      init_flow_reg <= {FLOW_W{1'b0}};
    end else if (!init_done_reg) begin
      init_flow_reg <= init_flow_reg + 1'b1;
      if (init_flow_reg == LAST_FLOW[FLOW_W-1:0]) begin
        init_done_reg <= 1'b1;
      end
    end
  end

  assign init_done = init_done_reg;

  // ----------------------------------------------------------------------------
  // Configuration registers
  // ----------------------------------------------------------------------------
  reg        enable_reg;
  reg [15:0] shaper_rate_reg;
  reg [15:0] shaper_burst_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      enable_reg       <= 1'b0;
      shaper_rate_reg  <= 16'd0;
      shaper_burst_reg <= 16'd0;
    end else begin
      enable_reg       <= cfg_enable;
      shaper_rate_reg  <= cfg_shaper_rate;
      shaper_burst_reg <= cfg_shaper_burst;
    end
  end

  // ----------------------------------------------------------------------------
  // Accounting events
  // ----------------------------------------------------------------------------
  // An arrival takes the pipeline slot of the next cycle ahead of every
  // other op, so one register holds it. A declared loss comes with the leave
  // pulse of its flow and is counted in that flow's leave entry.
  wire                   arrive_valid = acct_valid && !acct_lost;
  wire                   leave_lost = acct_valid && acct_lost;
  reg                    arrive_valid_reg;
  reg  [     FLOW_W-1:0] arrive_flow_reg;
  wire                   acct_take;
  wire                   leave_head_valid;
  wire [     FLOW_W-1:0] leave_head_flow;
  wire [EVQ_COUNT_W-1:0] leave_head_count;
  wire [EVQ_COUNT_W-1:0] leave_head_lost;
  wire                   leave_take;
  wire                   leave_overflow;

  always @(posedge clk) begin
    if (!rst_n) begin
      arrive_valid_reg <= 1'b0;
    end else if (arrive_valid) begin
      arrive_valid_reg <= 1'b1;
    end else if (acct_take) begin
      arrive_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (arrive_valid) begin
      arrive_flow_reg <= acct_flow;
    end
  end

  wire arrive_overflow = arrive_valid && arrive_valid_reg && !acct_take;

  gsf_esched_evq #(
      .FLOW_W (FLOW_W),
      .COUNT_W(EVQ_COUNT_W),
      .DEPTH  (EVQ_DEPTH)
  ) u_leave_q (
      .clk       (clk),
      .rst_n     (rst_n),
      .ev_valid  (leave_valid),
      .ev_flow   (leave_flow),
      .ev_lost   (leave_lost),
      .ev_ready  (leave_ready),
      .head_valid(leave_head_valid),
      .head_flow (leave_head_flow),
      .head_count(leave_head_count),
      .head_lost (leave_head_lost),
      .take      (leave_take),
      .overflow  (leave_overflow)
  );

  // ----------------------------------------------------------------------------
  // Credit entry input buffer
  // ----------------------------------------------------------------------------
  wire                   ce_full;
  wire                   ce_empty;
  wire [`GSF_CENT_W-1:0] ce_head;
  wire                   ce_pop;

  /* verilator lint_off PINCONNECTEMPTY */
  gsf_fifo #(
      .WIDTH(`GSF_CENT_W),
      .DEPTH(CE_DEPTH)
  ) u_ce_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (ce_in_valid && ce_in_ready),
      .push_data(ce_in),
      .full     (ce_full),
      .pop      (ce_pop),
      .pop_data (ce_head),
      .empty    (ce_empty),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign ce_in_ready = init_done_reg && !ce_full;

  wire ce_head_valid = !ce_empty;

  // ----------------------------------------------------------------------------
  // State registers
  // ----------------------------------------------------------------------------
  reg [FLOWS-1:0] want_reserve_reg;
  reg [FLOWS-1:0] want_grant_reg;
  reg [UNRES_W-1:0] unreserved_reg;
  reg [LOST_W-1:0] lost_owed_reg;
  reg [BUCKET_W-1:0] bucket_reg;
  reg blocked_reg;
  reg [FLOW_W-1:0] blocked_flow_reg;
  reg [7:0] blocked_need_reg;
  reg [CLASS_IW-1:0] expand_class_reg;
  reg [15:0] refresh_timer_reg;
  reg scan_active_reg;
  reg [FLOW_W-1:0] scan_flow_reg;

  // Pipeline S1 and S2
  reg s1_valid_reg;
  reg [OP_W-1:0] s1_op_reg;
  reg [FLOW_W-1:0] s1_flow_reg;
  reg [CW-1:0] s1_count_reg;
  reg [SEQ_W-1:0] s1_seq_reg;
  reg [EPOCH_W-1:0] s1_epoch_reg;
  reg s1_flag_reg;
  reg s2_valid_reg;
  reg [OP_W-1:0] s2_op_reg;
  reg [FLOW_W-1:0] s2_flow_reg;
  reg [CW-1:0] s2_count_reg;
  reg [SEQ_W-1:0] s2_seq_reg;
  reg [EPOCH_W-1:0] s2_epoch_reg;
  reg s2_flag_reg;
  reg [WORD_W-1:0] s2_word_reg;
  reg [CW-1:0] s2_lent_reg;

  // Stage S3: the written word, the flow wants and the blocked reservation
  reg last_valid_reg;
  reg [FLOW_W-1:0] last_flow_reg;
  reg [WORD_W-1:0] last_word_reg;
  reg last_grant_reg;
  reg last_reserve_op_reg;
  reg last_block_reg;
  reg [7:0] last_need_reg;
  reg [7:0] last_reserve_reg;
  reg [CW-1:0] last_taken_reg;
  reg [CW-1:0] last_release_reg;
  reg [CW-1:0] last_shaper_reg;
  reg [CW-1:0] last_lent_reg;

  // Grant output FIFO
  wire out_full;
  wire out_empty;
  wire [OUT_W-1:0] out_head;
  wire [$clog2(OUT_DEPTH+1)-1:0] out_count;
  reg out_push;
  reg [OUT_W-1:0] out_push_data;

  // ----------------------------------------------------------------------------
  // Stage S0: operation choice and RAM read
  // ----------------------------------------------------------------------------
  // A flow in S3 still shows its old wants, so it counts as in flight
  wire [FLOWS-1:0] in_flight = (s1_valid_reg ? onehot(
      s1_flow_reg
  ) : {FLOWS{1'b0}}) | (s2_valid_reg ? onehot(
      s2_flow_reg
  ) : {FLOWS{1'b0}}) | (last_valid_reg ? onehot(
      last_flow_reg
  ) : {FLOWS{1'b0}});

  wire s1_out = s1_valid_reg && ((s1_op_reg == OP_GRANT) || (s1_op_reg == OP_REFRESH));
  wire s2_out = s2_valid_reg && ((s2_op_reg == OP_GRANT) || (s2_op_reg == OP_REFRESH));
  wire out_room = ({1'b0, out_count} + {1'b0, s1_out} + {1'b0, s2_out}) < OUT_DEPTH;

  // A bucket below one credit grants one credit from zero tokens up and
  // goes negative by the excess, refilling to zero before the next grant
  wire shaper_on = (shaper_rate_reg != 16'd0);
  wire small_bucket = (shaper_burst_reg < 16'd8);
  wire bucket_negative = bucket_reg[BUCKET_W-1];
  wire [15:0] tokens = bucket_negative ? 16'd0 : bucket_reg[BUCKET_W-2:FRAC_W];
  wire tokens_ok = !shaper_on || (!bucket_negative && (small_bucket || (tokens >= 16'd8)));

  // A grant op takes the tokens it may use out of the bucket in S1 and
  // gives back the part not granted in S3, so the bucket is below its cap
  // while the op is in flight and keeps every token that arrives. A bucket
  // below one credit lends a whole credit and can go negative by the excess.
  wire s1_grant = s1_valid_reg && (s1_op_reg == OP_GRANT);
  wire [CW-1:0] token_cells = (tokens > {1'b0, WINDOW_CELLS}) ? WINDOW_CELLS : tokens[CW-1:0];
  wire [CW-1:0] shaper_lent = (!s1_grant || !shaper_on) ? {CW{1'b0}}
                            : small_bucket ? CREDIT_CELLS : token_cells;

  // Credit entry decode
  wire [`GSF_NODE_W-1:0] in_peer = ce_head[`GSF_CE_PEER];
  wire [`GSF_CLASS_W-1:0] in_class = ce_head[`GSF_CE_CLASS];
  wire [2:0] in_type = ce_head[`GSF_CE_TYPE];
  wire [CW-1:0] in_count = ce_head[`GSF_CE_COUNT];
  wire in_peer_ok = ({1'b0, in_peer} < NODE_LIMIT);
  wire in_class_ok = ({1'b0, in_class} < CLASS_LIMIT);
  wire in_freeze = (in_type == `GSF_ET_FREEZE);
  wire [FLOW_W-1:0] in_flow = {
    in_peer[NODE_IW-1:0], in_freeze ? expand_class_reg : in_class[CLASS_IW-1:0]
  };
  reg [OP_W-1:0] in_op;

  always @(*) begin
    case (in_type)
      `GSF_ET_REQUEST: in_op = OP_REQUEST;
      `GSF_ET_RETURN:  in_op = OP_RETURN;
      `GSF_ET_FREEZE:  in_op = OP_FREEZE;
      `GSF_ET_STATE:   in_op = OP_STATE;
      `GSF_ET_DONE:    in_op = OP_DONE;
      default:         in_op = OP_NONE;
    endcase
    if (!in_peer_ok || (!in_freeze && !in_class_ok)) begin
      in_op = OP_NONE;
    end
  end

  wire in_last = !in_freeze || (expand_class_reg == CLASSES[CLASS_IW-1:0] - 1'b1);

  // Pickers
  wire reserve_pick_valid;
  wire [FLOW_W-1:0] reserve_pick_flow;
  wire grant_pick_valid;
  wire [FLOW_W-1:0] grant_pick_flow;
  wire [7:0] reserve_credits;
  wire [7:0] grant_credits_left;
  wire [7:0] grant_credits;
  reg reserve_charge;
  reg grant_charge;

  wire events_pending = arrive_valid_reg || leave_head_valid;
  wire take_acct = arrive_valid_reg;
  wire take_leave = leave_head_valid && !take_acct;
  wire take_ce = init_done_reg && !events_pending && ce_head_valid;
  wire slot_free = init_done_reg && !events_pending && !ce_head_valid;
  wire retry_go = slot_free && blocked_reg && enable_reg && !in_flight[blocked_flow_reg]
               && (({5'd0, blocked_need_reg} + RETRY_GUARD) <= {1'b0, unreserved_reg});
  // One reservation op at a time, so a pick sees the wants and any block
  // left by the op ahead. A flow busy with another op stays a candidate,
  // because skipping it would let a source of its class reserve twice first.
  wire reserve_busy = (s1_valid_reg && (s1_op_reg == OP_RESERVE))
                   || (s2_valid_reg && (s2_op_reg == OP_RESERVE)) || last_reserve_op_reg;
  wire reserve_enable = slot_free && !blocked_reg && enable_reg && !reserve_busy;
  // One grant op at a time, so a pick never finds its tokens taken by the
  // op ahead and the source pointer only moves for a real grant chance
  wire grant_busy = (s1_valid_reg && (s1_op_reg == OP_GRANT))
                  || (s2_valid_reg && (s2_op_reg == OP_GRANT)) || last_grant_reg;
  wire grant_enable = slot_free && !retry_go && !reserve_pick_valid && enable_reg && out_room
                   && tokens_ok && !grant_busy;
  wire refresh_go = slot_free && !retry_go && !reserve_pick_valid && !grant_pick_valid
                 && scan_active_reg && out_room && !in_flight[scan_flow_reg];

  gsf_esched_pick #(
      .NODES  (NODES),
      .CLASSES(CLASSES),
      .FLOWS  (FLOWS),
      .FLOW_W (FLOW_W)
  ) u_reserve_pick (
      .clk         (clk),
      .rst_n       (rst_n),
      .cand        (want_reserve_reg),
      .weight      (cfg_class_weight),
      .enable      (reserve_enable),
      .pick_valid  (reserve_pick_valid),
      .pick_flow   (reserve_pick_flow),
      .credits     (reserve_credits),
      .charge_valid(reserve_pick_valid),
      .charge_units(8'd1)
  );

  gsf_esched_pick #(
      .NODES  (NODES),
      .CLASSES(CLASSES),
      .FLOWS  (FLOWS),
      .FLOW_W (FLOW_W)
  ) u_grant_pick (
      .clk         (clk),
      .rst_n       (rst_n),
      .cand        (want_grant_reg),
      .weight      (cfg_class_weight),
      .enable      (grant_enable),
      .pick_valid  (grant_pick_valid),
      .pick_flow   (grant_pick_flow),
      .credits     (grant_credits_left),
      .charge_valid(grant_charge),
      .charge_units(grant_credits)
  );

  reg               s0_valid;
  reg [   OP_W-1:0] s0_op;
  reg [ FLOW_W-1:0] s0_flow;
  reg [     CW-1:0] s0_count;
  reg [  SEQ_W-1:0] s0_seq;
  reg [EPOCH_W-1:0] s0_epoch;
  reg               s0_flag;

  always @(*) begin
    s0_valid = 1'b0;
    s0_op    = OP_NONE;
    s0_flow  = {FLOW_W{1'b0}};
    s0_count = {CW{1'b0}};
    s0_seq   = {SEQ_W{1'b0}};
    s0_epoch = {EPOCH_W{1'b0}};
    s0_flag  = 1'b0;
    if (init_done_reg) begin
      if (take_acct) begin
        s0_valid = 1'b1;
        s0_op    = OP_ACCT;
        s0_flow  = arrive_flow_reg;
        s0_count = {{(CW - 1) {1'b0}}, 1'b1};
      end else if (take_leave) begin
        s0_valid = 1'b1;
        s0_op    = OP_LEAVE;
        s0_flow  = leave_head_flow;
        s0_count = {{(CW - EVQ_COUNT_W) {1'b0}}, leave_head_count};
        // The lost cells of a leave entry ride in the sequence field
        s0_seq   = {{(SEQ_W - EVQ_COUNT_W) {1'b0}}, leave_head_lost};
      end else if (take_ce) begin
        s0_valid = (in_op != OP_NONE);
        s0_op    = in_op;
        s0_flow  = in_flow;
        s0_count = in_count;
        s0_seq   = ce_head[`GSF_CE_SEQ];
        s0_epoch = ce_head[`GSF_CE_EPOCH];
        s0_flag  = in_count[CW-1];
      end else if (retry_go) begin
        s0_valid = 1'b1;
        s0_op    = OP_RESERVE;
        s0_flow  = blocked_flow_reg;
      end else if (reserve_pick_valid) begin
        s0_valid = 1'b1;
        s0_op    = OP_RESERVE;
        s0_flow  = reserve_pick_flow;
      end else if (grant_pick_valid) begin
        s0_valid = 1'b1;
        s0_op    = OP_GRANT;
        s0_flow  = grant_pick_flow;
      end else if (refresh_go) begin
        s0_valid = 1'b1;
        s0_op    = OP_REFRESH;
        s0_flow  = scan_flow_reg;
      end
    end
  end

  assign acct_take  = init_done_reg && take_acct;
  assign leave_take = init_done_reg && take_leave;
  assign ce_pop     = take_ce && in_last;

  // ----------------------------------------------------------------------------
  // Grant RAM
  // ----------------------------------------------------------------------------
  wire              ram_rvalid;
  wire [WORD_W-1:0] ram_rdata;
  wire              ram_rd_corr;
  wire              ram_rd_uncorr;
  reg               write_req;
  reg  [FLOW_W-1:0] write_flow;
  reg  [WORD_W-1:0] write_word;
  wire              ram_wr_req;
  wire [FLOW_W-1:0] ram_wr_addr;
  wire [WORD_W-1:0] ram_wr_data;
  wire              ram_err_corr;
  wire              ram_err_uncorr;

  gsf_ram_2p #(
      .DEPTH (FLOWS),
      .DATA_W(WORD_W)
  ) u_grant_ram (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd_req       (s0_valid),
      .rd_addr      (s0_flow),
      .rvalid       (ram_rvalid),
      .rdata        (ram_rdata),
      .rd_err_corr  (ram_rd_corr),
      .rd_err_uncorr(ram_rd_uncorr),
      .wr_req       (ram_wr_req),
      .wr_addr      (ram_wr_addr),
      .wr_data      (ram_wr_data),
      .scrub_en     (scrub_en && init_done_reg),
      .err_corr     (ram_err_corr),
      .err_uncorr   (ram_err_uncorr)
  );

  assign ecc_corr   = ram_err_corr;
  assign ecc_uncorr = ram_err_uncorr;
  assign ecc_repair = 1'b0;

  // ----------------------------------------------------------------------------
  // Stage S1: read data with forwarding
  // ----------------------------------------------------------------------------
  // The RAM is written from S3, a cycle after the compute stage. The op one
  // ahead has not written yet and the op two ahead writes in this cycle, so
  // their words come from the compute stage and from S3. The op three ahead
  // wrote while this op read the same address, which the macro does not
  // resolve, so its word comes from the register behind S3.
  wire [WORD_W-1:0] s2_new_word;
  wire              s2_writes = s2_valid_reg;
  reg  [WORD_W-1:0] s1_word;
  reg               prev_valid_reg;
  reg  [FLOW_W-1:0] prev_flow_reg;
  reg  [WORD_W-1:0] prev_word_reg;

  always @(*) begin
    if (s2_writes && (s2_flow_reg == s1_flow_reg)) begin
      s1_word = s2_new_word;
    end else if (last_valid_reg && (last_flow_reg == s1_flow_reg)) begin
      s1_word = last_word_reg;
    end else if (prev_valid_reg && (prev_flow_reg == s1_flow_reg)) begin
      s1_word = prev_word_reg;
    end else begin
      s1_word = ram_rdata;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
      s2_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= s0_valid;
      s2_valid_reg <= s1_valid_reg;
    end
  end

  always @(posedge clk) begin
    s1_op_reg    <= s0_op;
    s1_flow_reg  <= s0_flow;
    s1_count_reg <= s0_count;
    s1_seq_reg   <= s0_seq;
    s1_epoch_reg <= s0_epoch;
    s1_flag_reg  <= s0_flag;
    s2_op_reg    <= s1_op_reg;
    s2_flow_reg  <= s1_flow_reg;
    s2_count_reg <= s1_count_reg;
    s2_seq_reg   <= s1_seq_reg;
    s2_epoch_reg <= s1_epoch_reg;
    s2_flag_reg  <= s1_flag_reg;
    s2_word_reg  <= s1_word;
    s2_lent_reg  <= shaper_lent;
  end

  // ----------------------------------------------------------------------------
  // Stage S2: compute and write back
  // ----------------------------------------------------------------------------
  wire [CW-1:0] need;
  wire [CW-1:0] new_reserved;
  wire [CW-1:0] new_granted;
  wire [CW-1:0] new_left;
  wire [EPOCH_W-1:0] new_epoch;
  wire [CW-1:0] reserve_cells;
  wire [CW-1:0] release_cells;
  wire [CW-1:0] shaper_cells;
  wire [CW-1:0] taken_cells;
  wire block_now;
  wire grant_out;
  wire [SEQ_W-1:0] owed_cells;
  wire [CW-1:0] after_need;
  wire after_want_reserve;
  wire after_want_grant;
  wire [CW:0] unreserved_left;
  wire [CW:0] reservable = (unreserved_left > LOST_GUARD) ? (unreserved_left - LOST_GUARD)
                                                          : {(CW + 1) {1'b0}};

  // A reservation blocked one stage ahead already holds back the others
  wire block_ahead = last_valid_reg && last_block_reg;
  wire held_back = (blocked_reg && (blocked_flow_reg != s2_flow_reg)) ||
      (block_ahead && (last_flow_reg != s2_flow_reg));

  gsf_esched_update #(
      .WORD_W(WORD_W)
  ) u_update (
      .op           (s2_op_reg),
      .word         (s2_word_reg),
      .count        (s2_count_reg),
      .seq          (s2_seq_reg),
      .epoch        (s2_epoch_reg),
      .flag         (s2_flag_reg),
      .held_back    (held_back),
      .unreserved   (reservable[UNRES_W-1:0]),
      .shaper_on    (shaper_on),
      .tokens       ({1'b0, s2_lent_reg}),
      .class_credits(grant_credits_left),
      .new_word     (s2_new_word),
      .need         (need),
      .new_reserved (new_reserved),
      .new_granted  (new_granted),
      .new_left     (new_left),
      .new_epoch    (new_epoch),
      .reserve_cells(reserve_cells),
      .release_cells(release_cells),
      .taken_cells  (taken_cells),
      .shaper_cells (shaper_cells),
      .grant_credits(grant_credits),
      .block_now    (block_now),
      .grant_out    (grant_out),
      .owed_cells   (owed_cells)
  );

  reg              mark_valid_reg;
  reg [FLOW_W-1:0] mark_flow_reg;
  reg [ SEQ_W-1:0] mark_cells_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      mark_valid_reg <= 1'b0;
    end else begin
      mark_valid_reg <= s2_valid_reg && (s2_op_reg == OP_STATE);
    end
  end

  always @(posedge clk) begin
    mark_flow_reg  <= s2_flow_reg;
    mark_cells_reg <= owed_cells;
  end

  assign mark_valid = mark_valid_reg;
  assign mark_flow  = mark_flow_reg;
  assign mark_cells = mark_cells_reg;

  always @(*) begin
    out_push      = grant_out && s2_valid_reg;
    out_push_data = {s2_flow_reg, new_granted, new_epoch};
  end

  // Word written per flow as the compute stage sees it, for the checker
  always @(*) begin
    write_req  = 1'b0;
    write_flow = s2_flow_reg;
    write_word = s2_new_word;
    if (!init_done_reg) begin
      write_req  = 1'b1;
      write_flow = init_flow_reg;
      write_word = {WORD_W{1'b0}};
    end else if (s2_writes) begin
      write_req = 1'b1;
    end
  end

  always @(*) begin
    reserve_charge = s2_valid_reg && (reserve_cells != {CW{1'b0}});
    grant_charge   = s2_valid_reg && (shaper_cells != {CW{1'b0}});
  end

  // ----------------------------------------------------------------------------
  // Stage S3: flow wants and blocked reservation
  // ----------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      last_valid_reg <= 1'b0;
      last_grant_reg <= 1'b0;
      last_reserve_op_reg <= 1'b0;
      last_block_reg <= 1'b0;
    end else begin
      last_valid_reg <= s2_writes;
      last_grant_reg <= s2_valid_reg && (s2_op_reg == OP_GRANT);
      last_reserve_op_reg <= s2_valid_reg && (s2_op_reg == OP_RESERVE);
      last_block_reg <= s2_valid_reg && block_now;
    end
  end

  always @(posedge clk) begin
    last_flow_reg <= s2_flow_reg;
    last_word_reg <= s2_new_word;
    last_need_reg <= need[7:0];
  end

  // Grant RAM write from S3, so the compute stage ends in a register and
  // the SECDED encoder starts from one
  assign ram_wr_req  = !init_done_reg || last_valid_reg;
  assign ram_wr_addr = init_done_reg ? last_flow_reg : init_flow_reg;
  assign ram_wr_data = init_done_reg ? last_word_reg : {WORD_W{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      prev_valid_reg <= 1'b0;
    end else begin
      prev_valid_reg <= last_valid_reg;
    end
  end

  always @(posedge clk) begin
    prev_flow_reg <= last_flow_reg;
    prev_word_reg <= last_word_reg;
  end

  gsf_esched_status #(
      .WORD_W(WORD_W)
  ) u_status (
      .word        (last_word_reg),
      .need        (after_need),
      .want_reserve(after_want_reserve),
      .want_grant  (after_want_grant)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      want_reserve_reg <= {FLOWS{1'b0}};
      want_grant_reg   <= {FLOWS{1'b0}};
    end else if (last_valid_reg) begin
      want_reserve_reg[last_flow_reg] <= after_want_reserve;
      want_grant_reg[last_flow_reg]   <= after_want_grant;
    end
  end

  // The blocked flow alone may reserve until its whole request fits
  reg block_start;

  always @(posedge clk) begin
    if (!rst_n) begin
      blocked_reg      <= 1'b0;
      blocked_flow_reg <= {FLOW_W{1'b0}};
      blocked_need_reg <= 8'd0;
    end else if (last_valid_reg) begin
      if (last_block_reg) begin
        blocked_reg      <= 1'b1;
        blocked_flow_reg <= last_flow_reg;
        blocked_need_reg <= last_need_reg;
      end else if (blocked_reg && (blocked_flow_reg == last_flow_reg)) begin
        if (!after_want_reserve) begin
          blocked_reg <= 1'b0;
        end else begin
          blocked_need_reg <= after_need[7:0];
        end
      end
    end
  end

  always @(*) begin
    block_start = block_ahead && !blocked_reg;
  end

  // ----------------------------------------------------------------------------
  // Free space, shaper and refresh
  // ----------------------------------------------------------------------------
  // The space counts of an op are applied in S3. Until then the op behind
  // it sees unreserved space less the cells that S3 takes, so a reservation
  // never counts the same space twice.
  wire [7:0] reserve_next = s2_valid_reg ? reserve_cells[7:0] : 8'd0;
  wire [CW-1:0] taken_next = s2_valid_reg ? taken_cells : {CW{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      last_reserve_reg <= 8'd0;
      last_taken_reg   <= {CW{1'b0}};
      last_release_reg <= {CW{1'b0}};
      last_shaper_reg  <= {CW{1'b0}};
      last_lent_reg    <= {CW{1'b0}};
    end else begin
      last_reserve_reg <= reserve_next;
      last_taken_reg   <= taken_next;
      last_release_reg <= s2_valid_reg ? release_cells : {CW{1'b0}};
      last_shaper_reg  <= s2_valid_reg ? shaper_cells : {CW{1'b0}};
      last_lent_reg    <= (s2_valid_reg && (s2_op_reg == OP_GRANT)) ? s2_lent_reg : {CW{1'b0}};
    end
  end

  // Freed slots are counted a cycle late, from a register, to keep the
  // input delay of space_cells off the space update. Counting them late
  // only makes the reservations more cautious.
  reg [1:0] space_cells_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      space_cells_reg <= 2'd0;
    end else begin
      space_cells_reg <= space_cells;
    end
  end

  // A free entry lost in both copies and a cell that arrives past its
  // flow's reservation both take a slot from unreserved space. When the
  // count is at zero the slot is owed and taken from the next slots freed,
  // and reservations wait until then. Only a reservation reserves and only
  // an arrival or a return takes, so the cells reserved and taken by one op
  // never meet and are merged with an OR rather than an adder.
  wire [CW:0] unreserved_up = {{(CW + 1 - UNRES_W) {1'b0}}, unreserved_reg}
                            + {{(CW - 1) {1'b0}}, space_cells_reg} + {1'b0, last_release_reg};
  wire [CW:0] unreserved_down = ({{(CW - 7) {1'b0}}, last_reserve_reg} | {1'b0, last_taken_reg})
                              + {{(CW + 1 - LOST_W) {1'b0}}, lost_owed_reg};
  wire [CW:0] unreserved_held = {{(CW + 1 - UNRES_W) {1'b0}}, unreserved_reg};
  wire unreserved_short = (unreserved_held < unreserved_down);

  // The reservation does not see the loss on space_lost in its own cycle,
  // nor the entry the free FIFO reads in that cycle, which reaches
  // space_lost a cycle later. The two guard slots cover both.
  assign unreserved_left = unreserved_short ? {(CW + 1) {1'b0}}
                                            : (unreserved_held - unreserved_down);

  // Next counts, worked out with and without a loss in this cycle and
  // chosen by space_lost last, because it is a unit input
  wire [CW:0] space_ahead = {{(CW - 7) {1'b0}}, reserve_next} | {1'b0, taken_next};
  wire [SPACE_W-1:0] kept_step = space_step(unreserved_up, unreserved_down, 1'b0, space_ahead);
  wire [SPACE_W-1:0] lost_step = space_step(unreserved_up, unreserved_down, 1'b1, space_ahead);
  wire [SPACE_W-1:0] space_next = space_lost ? lost_step : kept_step;
  wire [CW:0] unreserved_next = space_next[SPACE_W-1-:CW+1];
  wire unreserved_floor = space_next[CW+1+LOST_W];
  wire [LOST_W-1:0] lost_owed_next = space_next[CW+1+:LOST_W];
  wire [CW:0] unreserved_sum = space_next[CW:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      unreserved_reg <= DATA_CELLS[UNRES_W-1:0];
      lost_owed_reg  <= {LOST_W{1'b0}};
    end else begin
      unreserved_reg <= unreserved_sum[UNRES_W-1:0];
      lost_owed_reg  <= lost_owed_next;
    end
  end

  // The output is the space that the reservation of the next cycle sees
  reg [UNRES_W-1:0] unreserved_out_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      unreserved_out_reg <= DATA_CELLS[UNRES_W-1:0];
    end else begin
      unreserved_out_reg <= unreserved_next[UNRES_W-1:0];
    end
  end

  assign unreserved = unreserved_out_reg;

  wire [CW-1:0] shaper_back = last_lent_reg;

  // While a flow waits for a grant the cap is one credit higher, so the
  // tokens that arrive while the grant op waits for its turn are held
  wire shaper_hold = enable_reg && (|want_grant_reg);

  // A depth of zero is taken as one, because a bucket capped at zero drops
  // tokens before every grant
  wire [15:0] burst_cells = (shaper_burst_reg == 16'd0) ? 16'd1 : shaper_burst_reg;
  wire [16:0] held_cells = {1'b0, burst_cells} + {13'd0, shaper_hold, 3'b000};
  wire [15:0] cap_cells = held_cells[16] ? 16'hffff : held_cells[15:0];
  wire [BUCKET_W-1:0] bucket_cap = {1'b0, cap_cells, {FRAC_W{1'b0}}};
  wire [BUCKET_W-1:0] bucket_floor = {{(BUCKET_W - FRAC_W - 3) {1'b1}}, 3'b000, {FRAC_W{1'b0}}};
  wire [CW-1:0] shaper_taken = last_shaper_reg;
  wire [BUCKET_W:0] bucket_fill = {bucket_reg[BUCKET_W-1], bucket_reg}
                                + {{(BUCKET_W - 15) {1'b0}}, shaper_rate_reg}
                                + {3'b000, shaper_back, {FRAC_W{1'b0}}}
                                - {3'b000, shaper_taken, {FRAC_W{1'b0}}}
                                - {3'b000, shaper_lent, {FRAC_W{1'b0}}};
  wire bucket_over = !bucket_fill[BUCKET_W] && (bucket_fill[BUCKET_W-1:0] > bucket_cap);

  // Clamp at one credit below zero, which no grant goes under. After an
  // upset of the sign bit grants then stall for one credit of refill rather
  // than 65,536 cells.
  wire bucket_under = bucket_fill[BUCKET_W] && !(&bucket_fill[BUCKET_W:FRAC_W+3]);

  always @(posedge clk) begin
    if (!rst_n) begin
      bucket_reg <= {BUCKET_W{1'b0}};
    end else if (!shaper_on) begin
      bucket_reg <= bucket_cap;
    end else if (bucket_over) begin
      bucket_reg <= bucket_cap;
    end else if (bucket_under) begin
      bucket_reg <= bucket_floor;
    end else begin
      bucket_reg <= bucket_fill[BUCKET_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      refresh_timer_reg <= 16'd0;
      scan_active_reg   <= 1'b0;
      scan_flow_reg     <= {FLOW_W{1'b0}};
    end else begin
      if ((cfg_refresh_time == 16'd0) || (refresh_timer_reg >= cfg_refresh_time)) begin
        refresh_timer_reg <= 16'd0;
      end else begin
        refresh_timer_reg <= refresh_timer_reg + 16'd1;
      end
      if ((cfg_refresh_time != 16'd0) && (refresh_timer_reg >= cfg_refresh_time)
          && init_done_reg) begin
        scan_active_reg <= 1'b1;
      end
      if (refresh_go) begin
        scan_flow_reg <= scan_flow_reg + 1'b1;
        if (scan_flow_reg == LAST_FLOW[FLOW_W-1:0]) begin
          scan_active_reg <= 1'b0;
          scan_flow_reg   <= {FLOW_W{1'b0}};
        end
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Input sequencing
  // ----------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      expand_class_reg <= {CLASS_IW{1'b0}};
    end else if (take_ce && in_freeze) begin
      expand_class_reg <= in_last ? {CLASS_IW{1'b0}} : expand_class_reg + 1'b1;
    end
  end

  // ----------------------------------------------------------------------------
  // Grant output
  // ----------------------------------------------------------------------------
  gsf_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (out_push),
      .push_data(out_push_data),
      .full     (out_full),
      .pop      (ce_out_valid && ce_out_ready),
      .pop_data (out_head),
      .empty    (out_empty),
      .count    (out_count)
  );

  wire [  FLOW_W-1:0] out_flow = out_head[OUT_W-1-:FLOW_W];
  wire [ NODE_IW-1:0] out_source = out_flow[FLOW_W-1-:NODE_IW];
  wire [CLASS_IW-1:0] out_class = out_flow[CLASS_IW-1:0];

  assign ce_out_valid = !out_empty;
  assign ce_out = {
    `GSF_ET_GRANT,
    out_head[EPOCH_W-1:0],
    {SEQ_W{1'b0}},
    out_head[EPOCH_W+:CW],
    {{(`GSF_CLASS_W - CLASS_IW) {1'b0}}, out_class},
    {{(`GSF_NODE_W - NODE_IW) {1'b0}}, out_source}
  };

  assign ev_reserve_wait = block_start;

  // Kept for the bound checker
  wire ram_read_error = ram_rvalid && ram_rd_uncorr;
  wire queue_overflow = arrive_overflow || leave_overflow;
  wire unreserved_wrap = (unreserved_up < {{(CW - 7) {1'b0}}, last_reserve_reg}) ||
      (|unreserved_sum[CW:UNRES_W]);

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_checked = &{
    1'b0, ram_read_error, queue_overflow, unreserved_wrap, unreserved_floor, new_reserved, new_left,
    reserve_charge, write_req, write_flow, write_word
  };

  // Needs are capped at 192 cells, so their upper bits are zero
  wire unused_need = &{1'b0, need[CW-1:8], after_need[CW-1:8]};

  // Reservation visits are charged per pick, so their credit count is not used
  wire unused_credits = &{1'b0, reserve_credits};
  wire unused_ok = &{
    1'b0, ram_rd_corr, out_full, unused_checked, unused_need, unused_credits,
    unreserved_left[CW:UNRES_W], reservable[CW:UNRES_W], unreserved_next[CW:UNRES_W]
  };
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
