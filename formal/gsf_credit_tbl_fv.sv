// ============================================================================
// gsf_credit_tbl_fv.sv
// Source credit balance proof harness
// ============================================================================
`include "gsf_defs.vh"

module gsf_credit_tbl_fv #(
    parameter NODES   = 4,
    parameter CLASSES = 2,
    parameter VOQ_W   = $clog2(NODES * CLASSES)
) (
    input wire clk,
    input wire rst_n,

    // Free choices of the environment
    input wire [                15:0] env_age_time,
    input wire [                15:0] env_refresh_time,
    input wire                        env_pkt,
    input wire [           VOQ_W-1:0] env_pkt_voq,
    input wire [     `GSF_SLOT_W-1:0] env_pkt_first,
    input wire [                 7:0] env_pkt_cells,
    input wire                        env_flush,
    input wire [           VOQ_W-1:0] env_flush_voq,
    input wire [                15:0] env_flush_cells,
    input wire                        env_cur_ready,
    input wire                        env_cur_rsp,
    input wire [                 7:0] env_cur_cells,
    input wire [     `GSF_SLOT_W-1:0] env_cur_next,
    input wire                        env_pick,
    input wire [           VOQ_W-1:0] env_pick_voq,
    input wire                        env_last,
    input wire                        env_ce_out_ready,
    input wire                        env_ce_in,
    input wire [                 1:0] env_ce_kind,
    input wire [   `GSF_NODE_W-1:0] env_ce_peer,
    input wire [  `GSF_CLASS_W-1:0] env_ce_class,
    input wire [                 7:0] env_ce_behind,
    input wire [     `GSF_FSEQ_W-1:0] env_ce_seq,
    input wire                        env_scrub
);

  // ----------------------------------------------------------------------------
  // Sizes and fields
  // ----------------------------------------------------------------------------
  localparam VOQS = NODES * CLASSES;
  localparam NODE_IW = $clog2(NODES);
  localparam CLASS_IW = $clog2(CLASSES);
  localparam CW = `GSF_COUNT_W;
  localparam EW = `GSF_CENT_W;
  localparam CNT_W = 4 * CW + `GSF_FSEQ_W + 16 + 5;
  localparam EVQ_DEPTH = 4;

  localparam [CW-1:0] HALF = 1 << (CW - 1);

  // Count word fields, as laid out by gsf_credit_upd
  localparam N_GRANTED = CW;
  localparam N_USED = 2 * CW;
  localparam N_FROZEN = 4 * CW + `GSF_FSEQ_W + 16;
  localparam N_AGING = N_FROZEN + 3;

  // Credit entry kinds offered
  localparam [1:0] KIND_GRANT = 2'd0;
  localparam [1:0] KIND_FREEZE = 2'd1;
  localparam [1:0] KIND_DONE = 2'd2;
  localparam [1:0] KIND_OTHER = 2'd3;

  // ----------------------------------------------------------------------------
  // Device under test
  // ----------------------------------------------------------------------------
  wire                   init_done;
  wire                   pkt_valid;
  wire                   flush_valid;
  wire                   cur_req_valid;
  wire                   cur_req_write;
  wire [`GSF_SLOT_W-1:0] cur_req_slot;
  wire [`GSF_SLOT_W-1:0] cur_req_next;
  wire                   cur_rsp_valid;
  wire                   cdq_valid;
  wire                   cdq_rsp_valid;
  wire [      VOQ_W-1:0] cdq_rsp_voq;
  wire [`GSF_FSEQ_W-1:0] cdq_rsp_fseq;
  wire                   cdq_rsp_more;
  wire                   bal_valid;
  wire [      VOQ_W-1:0] bal_voq;
  wire                   bal_clr_valid;
  wire [      VOQ_W-1:0] bal_clr_voq;
  wire                   ce_out_valid;
  wire [         EW-1:0] ce_out;
  wire                   ce_in_valid;
  wire                   ce_in_ready;
  wire [         EW-1:0] ce_in;
  wire [      NODES-1:0] dest_frozen;
  wire                   ev_grant_late;
  wire                   ecc_corr;
  wire                   ecc_uncorr;
  wire                   ecc_repair;
  reg  [      VOQ_W-1:0] pick_voq;
  wire                   deq_real;

  gsf_credit_tbl #(
      .NODES  (NODES),
      .CLASSES(CLASSES)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .init_done       (init_done),
      .scrub_en        (env_scrub),
      .cfg_age_time    (env_age_time),
      .cfg_refresh_time(env_refresh_time),
      .pkt_valid       (pkt_valid),
      .pkt_voq         (env_pkt_voq),
      .pkt_first       (env_pkt_first),
      .pkt_cells       (env_pkt_cells),
      .cur_req_valid   (cur_req_valid),
      .cur_req_ready   (env_cur_ready),
      .cur_req_write   (cur_req_write),
      .cur_req_slot    (cur_req_slot),
      .cur_req_next    (cur_req_next),
      .cur_rsp_valid   (cur_rsp_valid),
      .cur_rsp_cells   (env_cur_cells),
      .cur_rsp_next    (env_cur_next),
      .flush_done_valid(flush_valid),
      .flush_done_voq  (env_flush_voq),
      .flush_done_cells(env_flush_cells),
      .cdq_valid       (cdq_valid),
      .cdq_voq         (pick_voq),
      .cdq_real        (deq_real),
      .cdq_last        (env_last),
      .cdq_rsp_valid   (cdq_rsp_valid),
      .cdq_rsp_voq     (cdq_rsp_voq),
      .cdq_rsp_fseq    (cdq_rsp_fseq),
      .cdq_rsp_more    (cdq_rsp_more),
      .bal_valid       (bal_valid),
      .bal_voq         (bal_voq),
      .bal_clr_valid   (bal_clr_valid),
      .bal_clr_voq     (bal_clr_voq),
      .ce_out_valid    (ce_out_valid),
      .ce_out_ready    (env_ce_out_ready),
      .ce_out          (ce_out),
      .ce_in_valid     (ce_in_valid),
      .ce_in_ready     (ce_in_ready),
      .ce_in           (ce_in),
      .dest_frozen     (dest_frozen),
      .resync_req_valid(),
      .resync_req_peer (),
      .ev_grant_late   (ev_grant_late),
      .ecc_corr        (ecc_corr),
      .ecc_uncorr      (ecc_uncorr),
      .ecc_repair      (ecc_repair)
  );

  // Count word writes, the one place where balances become visible
  wire             word_write = u_dut.wr_req && init_done;
  wire [VOQ_W-1:0] word_voq = u_dut.wr_addr;
  wire [CNT_W-1:0] word_data = u_dut.wr_cnt;

  // ----------------------------------------------------------------------------
  // VOQ manager side
  // ----------------------------------------------------------------------------
  // Packet and flush events have no ready. The VOQ manager's rate keeps the
  // event queue from overflowing, so the harness holds events back when the
  // queue could not take them.
  wire evq_room = u_dut.u_src.evq_count_reg < EVQ_DEPTH - 1;

  assign pkt_valid   = init_done && env_pkt && evq_room && (env_pkt_cells != 8'd0) &&
                       (env_pkt_cells <= 8'd165);
  assign flush_valid = init_done && env_flush && evq_room && !pkt_valid;

  // Cursor reads are answered in order, one per cycle, after a cycle or more
  reg [2:0] reads_reg;

  wire read_taken = cur_req_valid && env_cur_ready && !cur_req_write;
  assign cur_rsp_valid = env_cur_rsp && (reads_reg != 3'd0);

  always @(posedge clk) begin
    if (!rst_n) begin
      reads_reg <= 3'd0;
    end else begin
      reads_reg <= reads_reg + {2'b00, read_taken} - {2'b00, cur_rsp_valid};
    end
  end

  // ----------------------------------------------------------------------------
  // Transmit scheduler side
  // ----------------------------------------------------------------------------
  // The balance bitmap follows the transmit scheduler's rules: set by bal,
  // cleared by bal_clr or by a dequeue answer with no balance left. A VOQ
  // picked in the last three cycles is not picked. The scheduler registers
  // the bitmap and the frozen destinations, so a pick sees both as they were
  // in the cycle before. Queued cells are counted from the packet events, so a
  // pick finds a cell unless a flush came after it.
  localparam QW = 10;

  reg [   VOQS-1:0] bal_map_reg;
  reg [   VOQS-1:0] bal_map_next;
  reg [  NODES-1:0] frozen_before_reg;
  reg [     QW-1:0] queued_reg     [0:VOQS-1];
  reg               pick1_valid_reg;
  reg [  VOQ_W-1:0] pick1_voq_reg;
  reg               pick1_real_reg;
  reg               pick2_valid_reg;
  reg [  VOQ_W-1:0] pick2_voq_reg;
  reg               pick2_real_reg;
  reg               pick3_valid_reg;
  reg [  VOQ_W-1:0] pick3_voq_reg;
  reg               pick3_real_reg;

  always @(*) begin
    bal_map_next = bal_map_reg;
    if (cdq_rsp_valid && !cdq_rsp_more) begin
      bal_map_next[cdq_rsp_voq] = 1'b0;
    end
    if (bal_clr_valid) begin
      bal_map_next[bal_clr_voq] = 1'b0;
    end
    if (bal_valid) begin
      bal_map_next[bal_voq] = 1'b1;
    end
  end

  always @(*) begin
    pick_voq = env_pick_voq;
  end

  wire [NODE_IW-1:0] pick_dest = pick_voq[VOQ_W-1:CLASS_IW];

  assign cdq_valid = init_done && env_pick && bal_map_reg[pick_voq] && !frozen_before_reg[pick_dest] &&
                     (queued_reg[pick_voq] != {QW{1'b0}}) &&
                     !(pick1_valid_reg && (pick1_voq_reg == pick_voq)) &&
                     !(pick2_valid_reg && (pick2_voq_reg == pick_voq)) &&
                     !(pick3_valid_reg && (pick3_voq_reg == pick_voq));

  wire flush_hits_pick = flush_valid && (env_flush_voq == pick_voq);
  wire flush_hits_pick1 = flush_valid && (env_flush_voq == pick1_voq_reg);

  integer index;
  always @(posedge clk) begin
    if (!rst_n) begin
      bal_map_reg       <= {VOQS{1'b0}};
      frozen_before_reg <= {NODES{1'b0}};
      pick1_valid_reg   <= 1'b0;
      pick1_real_reg  <= 1'b0;
      pick2_valid_reg <= 1'b0;
      pick2_real_reg  <= 1'b0;
      pick3_valid_reg <= 1'b0;
      pick3_real_reg  <= 1'b0;
      for (index = 0; index < VOQS; index = index + 1) begin
        queued_reg[index] <= {QW{1'b0}};
      end
    end else begin
      bal_map_reg       <= bal_map_next;
      frozen_before_reg <= dest_frozen;
      pick1_valid_reg   <= cdq_valid;
      pick1_real_reg  <= cdq_valid && !flush_hits_pick;
      pick2_valid_reg <= pick1_valid_reg;
      pick2_real_reg  <= pick1_real_reg && !flush_hits_pick1;
      pick3_valid_reg <= pick2_valid_reg;
      pick3_real_reg  <= pick2_real_reg;
      if (cdq_valid) begin
        queued_reg[pick_voq] <= queued_reg[pick_voq] - 1'b1;
      end
      if (pkt_valid) begin
        queued_reg[env_pkt_voq] <= queued_reg[env_pkt_voq] +
            ((cdq_valid && (pick_voq == env_pkt_voq)) ? {2'b00, env_pkt_cells} - 1'b1 :
                                                        {2'b00, env_pkt_cells});
      end
      if (flush_valid) begin
        queued_reg[env_flush_voq] <= {QW{1'b0}};
      end
    end
  end

  always @(posedge clk) begin
    pick1_voq_reg <= pick_voq;
    pick2_voq_reg <= pick1_voq_reg;
    pick3_voq_reg <= pick2_voq_reg;
  end

  assign deq_real = pick2_real_reg;

  // ----------------------------------------------------------------------------
  // Egress side
  // ----------------------------------------------------------------------------
  // A grant never passes the demand last requested for its VOQ. It may lag
  // behind it by any amount, which also gives late and repeated grants.
  reg [CW-1:0] asked_reg[0:VOQS-1];
  reg          ce_hold_reg;
  reg [EW-1:0] ce_hold_data_reg;
  reg [EW-1:0] ce_offer;

  wire [VOQ_W-1:0] offer_voq = {env_ce_peer[NODE_IW-1:0], env_ce_class[CLASS_IW-1:0]};
  wire ce_out_taken = ce_out_valid && env_ce_out_ready;
  wire [`GSF_NODE_W-1:0] out_peer = ce_out[`GSF_CE_PEER];
  wire [`GSF_CLASS_W-1:0] out_class = ce_out[`GSF_CE_CLASS];
  wire [VOQ_W-1:0] out_voq = {out_peer[NODE_IW-1:0], out_class[CLASS_IW-1:0]};
  wire return_sent = ce_out_taken && (ce_out[`GSF_CE_TYPE] == `GSF_ET_RETURN);

  always @(*) begin
    ce_offer = {EW{1'b0}};
    ce_offer[`GSF_CE_PEER] = env_ce_peer;
    ce_offer[`GSF_CE_CLASS] = env_ce_class;
    ce_offer[`GSF_CE_SEQ] = env_ce_seq;
    case (env_ce_kind)
      KIND_GRANT: begin
        ce_offer[`GSF_CE_TYPE]  = `GSF_ET_GRANT;
        ce_offer[`GSF_CE_COUNT] = asked_reg[offer_voq] - {{(CW - 8) {1'b0}}, env_ce_behind};
      end
      KIND_FREEZE: ce_offer[`GSF_CE_TYPE] = `GSF_ET_FREEZE;
      KIND_DONE:   ce_offer[`GSF_CE_TYPE] = `GSF_ET_DONE;
      default:     ce_offer[`GSF_CE_TYPE] = `GSF_ET_MASK_ACK;
    endcase
  end

  assign ce_in_valid = ce_hold_reg || (init_done && env_ce_in);
  assign ce_in       = ce_hold_reg ? ce_hold_data_reg : ce_offer;

  always @(posedge clk) begin
    if (!rst_n) begin
      ce_hold_reg <= 1'b0;
      for (index = 0; index < VOQS; index = index + 1) begin
        asked_reg[index] <= {CW{1'b0}};
      end
    end else begin
      ce_hold_reg      <= ce_in_valid && !ce_in_ready;
      ce_hold_data_reg <= ce_in;
      if (ce_out_taken && (ce_out[`GSF_CE_TYPE] == `GSF_ET_REQUEST)) begin
        asked_reg[out_voq] <= ce_out[`GSF_CE_COUNT];
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Shadow of the count words
  // ----------------------------------------------------------------------------
  reg [CW-1:0] granted_reg[0:VOQS-1];
  reg [CW-1:0] used_reg   [0:VOQS-1];

  wire [CW-1:0] word_granted = word_data[N_GRANTED+:CW];
  wire [CW-1:0] word_used = word_data[N_USED+:CW];
  wire [CW-1:0] word_balance = word_granted - word_used;
  wire [CW-1:0] prior_granted = granted_reg[word_voq];
  wire [CW-1:0] prior_used = used_reg[word_voq];
  wire [CW-1:0] prior_balance = prior_granted - prior_used;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (index = 0; index < VOQS; index = index + 1) begin
        granted_reg[index] <= {CW{1'b0}};
        used_reg[index]    <= {CW{1'b0}};
      end
    end else if (word_write) begin
      granted_reg[word_voq] <= word_granted;
      used_reg[word_voq]    <= word_used;
    end
  end

  // ----------------------------------------------------------------------------
  // Properties
  // ----------------------------------------------------------------------------
  wire sent = cdq_rsp_valid && pick3_real_reg;

  // Balance is granted less used, and never negative in modular order
  wire prop_balance_sign = !word_write || (word_balance < HALF);

  // A cell is sent only from a positive balance, and takes exactly one
  wire prop_send_balance = !sent ||
                           (word_write && (word_voq == cdq_rsp_voq) &&
                            (prior_balance != {CW{1'b0}}) && (prior_balance < HALF) &&
                            (word_used == prior_used + 1'b1) && (word_granted == prior_granted));

  // A dequeue that sends nothing leaves the counts alone
  wire prop_send_none = !(cdq_rsp_valid && !pick3_real_reg) ||
                        (word_write && (word_used == prior_used) &&
                         (word_granted == prior_granted));

  // The scheduler hears of balance only while there is some
  wire prop_more = !cdq_rsp_valid || (cdq_rsp_more == (word_balance != {CW{1'b0}}));
  wire prop_bal_set = !bal_valid ||
                      (word_write && (word_voq == bal_voq) && (word_balance != {CW{1'b0}}));

  // Every picked VOQ was answered three cycles later
  wire prop_answered = (cdq_rsp_valid == pick3_valid_reg);

`ifdef FORMAL

  // ----------------------------------------------------------------------------
  // Formal environment and assertions
  // ----------------------------------------------------------------------------
  reg started_reg = 1'b0;

  always @(posedge clk) begin
    started_reg <= 1'b1;
  end

  reg [15:0] age_last_reg;
  reg [15:0] refresh_last_reg;

  always @(posedge clk) begin
    age_last_reg     <= env_age_time;
    refresh_last_reg <= env_refresh_time;
  end

  always @(*) begin
    assume (rst_n == started_reg);
    if (started_reg) begin
      assume (env_age_time == age_last_reg);
      assume (env_refresh_time == refresh_last_reg);
    end
  end

  // Reach goals, each run as its own task that must fail
  wire [6:0] goal = {
    word_write && word_data[N_AGING],
    word_write && word_data[N_FROZEN],
    word_write && (word_granted != prior_granted),
    return_sent,
    sent && !cdq_rsp_more,
    sent,
    bal_valid
  };

`ifdef FV_REACH

  always @(*) begin
    if (rst_n) begin
      assert (!goal[`FV_REACH]);
    end
  end

`else

  // A bounded run stops at the first failing step, so the properties may be
  // taken as given in every step before it. This keeps the deeper steps
  // tractable for the solver.
  wire props_ok = prop_balance_sign && prop_send_balance && prop_send_none && prop_more &&
                  prop_bal_set && prop_answered;
  reg  held_reg = 1'b1;

  always @(posedge clk) begin
    held_reg <= held_reg && (!rst_n || !init_done || props_ok);
  end

  always @(*) begin
    assume (held_reg);
  end

  // The assertions are not clocked. A clocked assertion is checked one step
  // late, where the assumption above already covers its step and hides
  // every failure.
`ifdef FV_PROP
  // One property per task
  wire [5:0] props_vec = {
    prop_answered, prop_bal_set, prop_more, prop_send_none, prop_send_balance, prop_balance_sign
  };

  always @(*) begin
    if (rst_n) begin
      assert (props_vec[`FV_PROP]);
    end
  end
`else
  always @(*) begin
    if (rst_n) begin
      assert (prop_balance_sign);
      assert (prop_send_balance);
      assert (prop_send_none);
      assert (prop_more);
      assert (prop_bal_set);
      assert (prop_answered);
    end
  end
`endif

`endif

`else

  // ----------------------------------------------------------------------------
  // Concurrent assertions for simulation
  // ----------------------------------------------------------------------------
  balance_sign :
  assert property (@(posedge clk) disable iff (!rst_n) prop_balance_sign)
  else $error("gsf_credit_tbl_fv: credit balance negative");

  send_balance :
  assert property (@(posedge clk) disable iff (!rst_n) prop_send_balance)
  else $error("gsf_credit_tbl_fv: cell sent without balance");

  send_none :
  assert property (@(posedge clk) disable iff (!rst_n) prop_send_none)
  else $error("gsf_credit_tbl_fv: dequeue of a flushed cell changed the counts");

  more :
  assert property (@(posedge clk) disable iff (!rst_n) prop_more)
  else $error("gsf_credit_tbl_fv: cdq_rsp_more disagrees with the balance");

  bal_set :
  assert property (@(posedge clk) disable iff (!rst_n) prop_bal_set)
  else $error("gsf_credit_tbl_fv: bal raised without balance");

  answered :
  assert property (@(posedge clk) disable iff (!rst_n) prop_answered)
  else $error("gsf_credit_tbl_fv: dequeue not answered after three cycles");

`endif

endmodule
