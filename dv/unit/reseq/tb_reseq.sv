// ============================================================================
// tb_reseq.sv
// Resequencer testbench against a window model
// ============================================================================
`include "gsf_defs.vh"

module tb_reseq;

  localparam NODES = 16;
  localparam CLASSES = 4;
  localparam LINKS = 4;
  localparam FLOWS = NODES * CLASSES;
  localparam FLOW_W = $clog2(FLOWS);
  localparam CLASS_IW = $clog2(CLASSES);
  localparam EDW = `GSF_EDESC_W;
  localparam RDW = `GSF_RDESC_W;
  localparam SEQ_MOD = 2048;
  localparam WINDOW = 64;
  localparam MAX_CYCLES = 400000;

  // ----------------------------------------------------------------------------
  // Device under test
  // ----------------------------------------------------------------------------
  logic                   clk;
  logic                   rst_n;
  logic                   init_done;
  logic [           15:0] cfg_loss_timeout;
  logic [      LINKS-1:0] s_data_valid;
  logic [      LINKS-1:0] s_data_ready;
  logic [  LINKS*EDW-1:0] s_data_desc;
  logic                   m_rel_valid;
  logic                   m_rel_ready;
  logic                   leave_ready;
  logic                   leave_ready_last;
  logic [        RDW-1:0] m_rel_desc;
  logic                   free_valid;
  logic                   free_ready;
  logic [`GSF_SLOT_W-1:0] free_slot;
  logic                   acct_valid;
  logic [     FLOW_W-1:0] acct_flow;
  logic                   acct_lost;
  logic                   leave_valid;
  logic [     FLOW_W-1:0] leave_flow;
  logic                   arm_valid;
  logic                   arm_ready;
  logic [     FLOW_W-1:0] arm_flow;
  logic [`GSF_FSEQ_W-1:0] arm_seq;
  logic                   nxt_req_valid;
  logic                   nxt_req_ready;
  logic [     FLOW_W-1:0] nxt_req_flow;
  logic                   nxt_rsp_valid;
  logic [`GSF_FSEQ_W-1:0] nxt_rsp_seq;
  logic                   nxt_rsp_idle;
  logic                   seta_valid;
  logic                   seta_ready;
  logic [     FLOW_W-1:0] seta_flow;
  logic [`GSF_FSEQ_W-1:0] seta_seq;
  logic                   ev_duplicate;
  logic                   ev_stale;
  logic                   ev_beyond;
  logic                   ev_lost;
  logic                   ecc_corr;
  logic                   ecc_uncorr;
  logic                   ecc_repair;

  gsf_reseq #(
      .NODES  (NODES),
      .CLASSES(CLASSES),
      .LINKS  (LINKS)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .init_done       (init_done),
      .scrub_en        (1'b1),
      .cfg_loss_timeout(cfg_loss_timeout),
      .s_data_valid    (s_data_valid),
      .s_data_ready    (s_data_ready),
      .s_data_desc     (s_data_desc),
      .m_rel_valid     (m_rel_valid),
      .m_rel_ready     (m_rel_ready),
      .m_rel_desc      (m_rel_desc),
      .free_valid      (free_valid),
      .free_ready      (free_ready),
      .free_slot       (free_slot),
      .acct_valid      (acct_valid),
      .acct_flow       (acct_flow),
      .acct_lost       (acct_lost),
      .leave_valid     (leave_valid),
      .leave_flow      (leave_flow),
      .leave_ready     (leave_ready),
      .arm_valid       (arm_valid),
      .arm_ready       (arm_ready),
      .arm_flow        (arm_flow),
      .arm_seq         (arm_seq),
      .nxt_req_valid   (nxt_req_valid),
      .nxt_req_ready   (nxt_req_ready),
      .nxt_req_flow    (nxt_req_flow),
      .nxt_rsp_valid   (nxt_rsp_valid),
      .nxt_rsp_seq     (nxt_rsp_seq),
      .nxt_rsp_idle    (nxt_rsp_idle),
      .seta_valid      (seta_valid),
      .seta_ready      (seta_ready),
      .seta_flow       (seta_flow),
      .seta_seq        (seta_seq),
      .ev_duplicate    (ev_duplicate),
      .ev_stale        (ev_stale),
      .ev_beyond       (ev_beyond),
      .ev_lost         (ev_lost),
      .ecc_corr        (ecc_corr),
      .ecc_uncorr      (ecc_uncorr),
      .ecc_repair      (ecc_repair)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ----------------------------------------------------------------------------
  // Reference model
  // ----------------------------------------------------------------------------
  // Sequences are kept unbounded here and reduced modulo 2048 at the ports.
  int             model_next      [FLOWS];
  int             stored_slot     [FLOWS] [int];
  int             expect_slot     [FLOWS] [$];
  int             released        [FLOWS];
  int             accepted        [FLOWS];
  int             declared        [FLOWS];
  int             acct_seen       [FLOWS];
  int             acct_lost_seen  [FLOWS];
  int             leave_seen      [FLOWS];
  bit             may_lose        [FLOWS] [int];
  int             free_expect     [int];
  int             count_dup;
  int             count_stale;
  int             count_beyond;
  int             seen_dup;
  int             seen_stale;
  int             seen_beyond;
  int             seen_lost;
  int             count_clash;
  int             count_clash_dropped;
  int             failures;
  int             cycle;
  int             lost_not_before;

  // Requests taken, in the order their outcomes come back
  typedef enum int {
    OP_CELL,
    OP_QUERY,
    OP_SET
  } op_kind_t;

  typedef enum int {
    OUT_TAKEN,
    OUT_DUPLICATE,
    OUT_STALE,
    OUT_BEYOND
  } outcome_t;

  typedef struct {
    op_kind_t kind;
    int       flow;
    int       seq;
    int       slot;
    bit       foreign;
    int       released_at;
    bit       check_idle;
  } op_t;

  op_t ops[$];

  // Generator
  int             gen_next        [FLOWS];
  int             pending         [FLOWS] [$];
  int             pending_age     [FLOWS] [$];
  int             active_flows;
  int             link_percent;
  int             inject_percent;
  int             ready_percent;
  int             leave_percent;
  bit             traffic_on;
  bit [LINKS-1:0] traffic_mask;
  int             run_first;
  int             run_last;
  bit             idle_check;
  int             slot_counter;

  task automatic fail(input string message);
    failures++;
    if (failures <= 20) $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  // Classify one arrival as the design must, in handshake order. A cell
  // that would take the window entry of a cell not yet released at the port
  // can be stored or dropped as beyond, depending on how far the release
  // has read, so the outcome seen decides.
  task automatic model_arrive(input int flow, input int seq11, input int slot, input int owed,
                              input outcome_t outcome);
    int distance;
    int seq;
    outcome_t expected;
    distance = (seq11 - model_next[flow]) & (SEQ_MOD - 1);
    seq      = model_next[flow] + distance;
    if (distance == 0) expected = OUT_TAKEN;
    else if (distance >= SEQ_MOD / 2) expected = OUT_STALE;
    else if (distance >= WINDOW) expected = OUT_BEYOND;
    else if (stored_slot[flow].exists(seq)) expected = OUT_DUPLICATE;
    else expected = OUT_TAKEN;

    if ((expected == OUT_TAKEN) && (distance + owed >= WINDOW)) begin
      count_clash++;
      if (outcome == OUT_BEYOND) begin
        count_clash_dropped++;
        expected = OUT_BEYOND;
      end
    end
    if (outcome != expected) begin
      fail($sformatf("flow %0d sequence %0d slot %0d: outcome %s, expected %s", flow, seq11, slot,
                     outcome.name(), expected.name()));
    end

    case (expected)
      OUT_STALE: begin
        count_stale++;
        free_expect[slot]++;
      end
      OUT_BEYOND: begin
        count_beyond++;
        free_expect[slot]++;
      end
      OUT_DUPLICATE: begin
        count_dup++;
        free_expect[slot]++;
      end
      default: begin
        accepted[flow]++;
        if (distance != 0) begin
          stored_slot[flow][seq] = slot;
        end else begin
          expect_slot[flow].push_back(slot);
          model_next[flow]++;
          while (stored_slot[flow].exists(
              model_next[flow]
          )) begin
            expect_slot[flow].push_back(stored_slot[flow][model_next[flow]]);
            stored_slot[flow].delete(model_next[flow]);
            model_next[flow]++;
          end
        end
      end
    endcase
  endtask

  // Check one released cell against the model
  task automatic model_release(input logic [RDW-1:0] desc);
    int flow;
    int slot;
    flow = (int'(desc[`GSF_RD_SRC]) << CLASS_IW) | int'(desc[`GSF_RD_CLASS]);
    slot = int'(desc[`GSF_RD_SLOT]);
    if (flow >= FLOWS) begin
      fail($sformatf("release for flow %0d out of range", flow));
      return;
    end
    released[flow]++;
    if (desc[`GSF_RD_LOST]) begin
      if (expect_slot[flow].size() != 0) begin
        fail($sformatf("flow %0d lost while cell %0d due", flow, expect_slot[flow][0]));
        return;
      end
      if (!may_lose[flow].exists(model_next[flow])) begin
        fail($sformatf("flow %0d sequence %0d declared lost", flow, model_next[flow]));
      end
      if (cycle < lost_not_before) fail("loss declared before the timeout");
      declared[flow]++;
      model_next[flow]++;
      while (stored_slot[flow].exists(
          model_next[flow]
      )) begin
        expect_slot[flow].push_back(stored_slot[flow][model_next[flow]]);
        stored_slot[flow].delete(model_next[flow]);
        model_next[flow]++;
      end
    end else if (expect_slot[flow].size() == 0) begin
      fail($sformatf("flow %0d released slot %0d unexpectedly", flow, slot));
    end else begin
      if (expect_slot[flow][0] != slot) begin
        fail($sformatf("flow %0d released slot %0d, expected %0d", flow, slot, expect_slot[flow][0]
             ));
      end
      void'(expect_slot[flow].pop_front());
    end
  endtask

  // ----------------------------------------------------------------------------
  // Link drivers
  // ----------------------------------------------------------------------------
  int link_flow[LINKS];
  int link_seq[LINKS];
  int link_slot[LINKS];
  bit link_foreign[LINKS];

  function automatic logic [EDW-1:0] make_desc(input int flow, input int seq11, input int slot);
    logic [EDW-1:0] desc;
    desc                = '0;
    desc[`GSF_ED_SLOT]  = slot[`GSF_SLOT_W-1:0];
    desc[`GSF_ED_SRC]   = 6'(flow >> CLASS_IW);
    desc[`GSF_ED_CLASS] = 3'(flow & (CLASSES - 1));
    desc[`GSF_ED_FSEQ]  = seq11[`GSF_FSEQ_W-1:0];
    desc[`GSF_ED_POS]   = 2'(slot & 3);
    desc[`GSF_ED_BCNT]  = 6'(1 + slot % 56);
    return desc;
  endfunction

  // Pick the next cell for a free link: a new or pending cell of a random
  // active flow, now and then a duplicate, stale or beyond-window cell.
  task automatic pick_cell(input int link);
    int flow;
    int index;
    int seq;
    int choice;
    logic [EDW-1:0] desc;
    flow = $urandom % active_flows;
    // Fill the window the credit rule allows, so reordering is maximal
    while (gen_next[flow] < released[flow] + WINDOW) begin
      pending[flow].push_back(gen_next[flow]);
      pending_age[flow].push_back(cycle);
      gen_next[flow]++;
    end
    choice = $urandom % 100;
    link_foreign[link] = 1'b0;
    if (choice < inject_percent / 3) begin
      // Source or class outside the build
      link_foreign[link] = 1'b1;
      seq = $urandom;
    end else if (choice < inject_percent) begin
      case ($urandom % 3)
        0: seq = model_next[flow] - 1 - ($urandom % 900);
        1: seq = model_next[flow] + WINDOW + ($urandom % 900);
        default: begin
          // A copy of a cell the window holds now and then, else any in reach
          if (stored_slot[flow].num() != 0 && ($urandom % 2)) void'(stored_slot[flow].first(seq));
          else seq = released[flow] + ($urandom % WINDOW);
        end
      endcase
    end else if (pending[flow].size() != 0) begin
      if (cycle - pending_age[flow][0] > 150) index = 0;
      else index = $urandom % pending[flow].size();
      seq = pending[flow][index];
      pending[flow].delete(index);
      pending_age[flow].delete(index);
    end else begin
      return;
    end
    link_flow[link] = flow;
    link_seq[link]  = seq & (SEQ_MOD - 1);
    link_slot[link] = slot_counter;
    slot_counter    = (slot_counter + 1) & 2047;
    s_data_valid[link] <= 1'b1;
    desc = make_desc(flow, seq & (SEQ_MOD - 1), link_slot[link]);
    if (link_foreign[link]) begin
      if ($urandom % 2) desc[`GSF_ED_SRC] = 6'(NODES + $urandom % (64 - NODES));
      else desc[`GSF_ED_CLASS] = 3'(CLASSES + $urandom % (8 - CLASSES));
    end
    s_data_desc[link*EDW+:EDW] <= desc;
  endtask

  // Deliver one chosen sequence of one flow on link 0, outside random traffic
  task automatic send_one(input int flow, input int seq);
    @(negedge clk);
    while (s_data_valid[0]) @(negedge clk);
    link_foreign[0] = 1'b0;
    link_flow[0] = flow;
    link_seq[0] = seq & (SEQ_MOD - 1);
    link_slot[0] = slot_counter;
    slot_counter = (slot_counter + 1) & 2047;
    @(negedge clk);
    s_data_valid[0]     = 1'b1;
    s_data_desc[0+:EDW] = make_desc(flow, seq & (SEQ_MOD - 1), link_slot[0]);
    @(negedge clk);
    while (s_data_valid[0]) @(negedge clk);
  endtask

  // ----------------------------------------------------------------------------
  // Cycle loop: handshakes, model, checks
  // ----------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;

      // Outcome of the oldest arrival or query still open. The model
      // follows the outcomes, so a request is classified on the state left
      // by every request taken before it.
      if ((acct_valid && !acct_lost) || ev_duplicate || ev_stale || ev_beyond || nxt_rsp_valid) begin
        op_t      op;
        outcome_t outcome;
        if (ev_duplicate) outcome = OUT_DUPLICATE;
        else if (ev_stale) outcome = OUT_STALE;
        else if (ev_beyond) outcome = OUT_BEYOND;
        else outcome = OUT_TAKEN;
        if (ops.size() == 0) begin
          fail("outcome without a request");
        end else begin
          op = ops.pop_front();
          if (nxt_rsp_valid) begin
            if (op.kind != OP_QUERY) begin
              fail("next response without a request");
            end else begin
              if (int'(nxt_rsp_seq) != (model_next[op.flow] & (SEQ_MOD - 1))) begin
                fail($sformatf("next sequence %0d, expected %0d", nxt_rsp_seq,
                               model_next[op.flow] & (SEQ_MOD - 1)));
              end
              if (op.check_idle && (nxt_rsp_idle != (stored_slot[op.flow].num() == 0))) begin
                fail($sformatf("idle flag %0d for flow %0d, expected %0d", nxt_rsp_idle, op.flow,
                               stored_slot[op.flow].num() == 0));
              end
            end
          end else if (op.kind != OP_CELL) begin
            fail("arrival outcome in place of a next response");
          end else if (op.foreign) begin
            if (outcome != OUT_BEYOND) fail("cell of a foreign flow not dropped as beyond");
            count_beyond++;
            free_expect[op.slot]++;
          end else begin
            model_arrive(op.flow, op.seq, op.slot,
                         expect_slot[op.flow].size() + released[op.flow] - op.released_at,
                         outcome);
          end
        end
      end

      for (int link = 0; link < LINKS; link++) begin
        if (s_data_valid[link] && s_data_ready[link]) begin
          ops.push_back('{OP_CELL, link_flow[link], link_seq[link], link_slot[link],
                          link_foreign[link], link_foreign[link] ? 0 : released[link_flow[link]],
                          1'b0});
          s_data_valid[link] <= 1'b0;
        end
      end

      if (m_rel_valid && m_rel_ready) begin
        if (m_rel_desc[`GSF_RD_SRC] == 1 && m_rel_desc[`GSF_RD_CLASS] == 3) begin
          if (run_first < 0) run_first = cycle;
          run_last = cycle;
        end
        model_release(m_rel_desc);
      end

      if (free_valid && free_ready) begin
        if (!free_expect.exists(int'(free_slot))) begin
          fail($sformatf("slot %0d freed unexpectedly", free_slot));
        end else begin
          free_expect[int'(free_slot)]--;
          if (free_expect[int'(free_slot)] == 0) free_expect.delete(int'(free_slot));
        end
      end

      if (acct_valid) begin
        if (acct_lost) acct_lost_seen[acct_flow]++;
        else acct_seen[acct_flow]++;
      end
      if (leave_valid) leave_seen[leave_flow]++;
      if (leave_valid && !leave_ready_last) fail("release step taken while leave_ready was low");
      if (ev_duplicate) seen_dup++;
      if (ev_stale) seen_stale++;
      if (ev_beyond) seen_beyond++;
      if (ev_lost) seen_lost++;

      if (nxt_req_valid && nxt_req_ready) begin
        ops.push_back('{OP_QUERY, int'(nxt_req_flow), 0, 0, 1'b0, 0, idle_check});
        nxt_req_valid <= 1'b0;
      end
      if (arm_valid && arm_ready) arm_valid <= 1'b0;
      if (seta_valid && seta_ready) begin
        ops.push_back('{OP_SET, int'(seta_flow), int'(seta_seq), 0, 1'b0, 0, 1'b0});
        seta_valid <= 1'b0;
      end

      // A set has no outcome and takes effect once every request before it
      // has been classified
      while ((ops.size() != 0) && (ops[0].kind == OP_SET)) begin
        op_t op;
        op = ops.pop_front();
        model_next[op.flow] += (op.seq - model_next[op.flow]) & (SEQ_MOD - 1);
      end

      // New cells on free links
      if (traffic_on) begin
        for (int link = 0; link < LINKS; link++) begin
          if (traffic_mask[link] && (!s_data_valid[link] || s_data_ready[link]) &&
              ($urandom % 100) < link_percent) begin
            pick_cell(link);
          end
        end
        if (!nxt_req_valid && ($urandom % 100) < 2) begin
          nxt_req_valid <= 1'b1;
          nxt_req_flow  <= FLOW_W'($urandom % active_flows);
        end
      end

      m_rel_ready      <= ($urandom % 100) < ready_percent;
      free_ready       <= ($urandom % 100) < ready_percent;
      // Leave backpressure comes only with release backpressure, because
      // the phases at full release rate time their runs. It draws no random
      // number unless asked for, so the seeds of the other tests keep their
      // streams.
      leave_ready      <= (ready_percent >= 100) || (leave_percent >= 100) ||
                          (($urandom % 100) < leave_percent);
      leave_ready_last <= leave_ready;
    end
  end

  // ----------------------------------------------------------------------------
  // Phases
  // ----------------------------------------------------------------------------
  // Everything the model and the generator hold starts over after a reset
  task automatic reset_model();
    for (int flow = 0; flow < FLOWS; flow ++) begin
      model_next[flow]     = 0;
      gen_next[flow]       = 0;
      released[flow]       = 0;
      accepted[flow]       = 0;
      declared[flow]       = 0;
      acct_seen[flow]      = 0;
      acct_lost_seen[flow] = 0;
      leave_seen[flow]     = 0;
      stored_slot[flow].delete();
      expect_slot[flow].delete();
      may_lose[flow].delete();
      pending[flow].delete();
      pending_age[flow].delete();
    end
    free_expect.delete();
    ops.delete();
    count_dup    = 0;
    count_stale  = 0;
    count_beyond = 0;
    count_clash  = 0;
    count_clash_dropped = 0;
    seen_dup     = 0;
    seen_stale   = 0;
    seen_beyond  = 0;
    seen_lost    = 0;
  endtask

  // Outcomes come back a few cycles after their requests are taken
  task automatic settle();
    int waited;
    waited = 0;
    while ((ops.size() != 0) && (waited < 100)) begin
      @(posedge clk);
      waited++;
    end
    if (ops.size() != 0) fail("outcomes not back within 100 cycles");
  endtask

  task automatic drain(input int cycles);
    traffic_on = 1'b0;
    repeat (cycles) @(posedge clk);
  endtask

  task automatic query(input int flow, input bit check_idle);
    idle_check = check_idle;
    @(negedge clk);
    nxt_req_valid = 1'b1;
    nxt_req_flow  = FLOW_W'(flow);
    @(negedge clk);
    while (nxt_req_valid) @(negedge clk);
    idle_check = 1'b0;
    repeat (8) @(posedge clk);
  endtask

  // Every cell still waiting in the generator, one flow per link and the
  // flows in turn. Sending them a flow at a time can hold the last flows'
  // gaps open past the loss timeout, which would then declare them lost.
  task automatic deliver_pending(input int flows);
    int flow;
    int link;
    int visited;
    bit left;
    flow = 0;
    do begin
      left    = 1'b0;
      link    = 0;
      visited = 0;
      @(negedge clk);
      while (visited < flows && link < LINKS) begin
        if (pending[flow].size() != 0) begin
          offer(link, flow, pending[flow][0]);
          void'(pending[flow].pop_front());
          void'(pending_age[flow].pop_front());
          link++;
        end
        flow = (flow + 1) % flows;
        visited++;
      end
      for (int index = 0; index < flows; index++) begin
        if (pending[index].size() != 0) left = 1'b1;
      end
      @(negedge clk);
      while (s_data_valid != '0) @(negedge clk);
    end while (left);
  endtask

  task automatic run_traffic(input int flows, input int cycles, input int link_p,
                             input int inject_p, input int ready_p);
    active_flows   = flows;
    link_percent   = link_p;
    inject_percent = inject_p;
    ready_percent  = ready_p;
    traffic_on     = 1'b1;
    repeat (cycles) @(posedge clk);
    traffic_on = 1'b0;
    @(negedge clk);
    while (s_data_valid != '0) @(negedge clk);
    deliver_pending(flows);
    ready_percent = 100;
    drain(400);
  endtask

  // Offer one cell on a link at the next negative edge, beside whatever
  // else is offered in that cycle
  task automatic offer(input int link, input int flow, input int seq);
    link_foreign[link] = 1'b0;
    link_flow[link] = flow;
    link_seq[link] = seq & (SEQ_MOD - 1);
    link_slot[link] = slot_counter;
    slot_counter = (slot_counter + 1) & 2047;
    s_data_valid[link] = 1'b1;
    s_data_desc[link*EDW+:EDW] = make_desc(flow, seq & (SEQ_MOD - 1), link_slot[link]);
  endtask

  task automatic set_next(input int flow, input int seq);
    @(negedge clk);
    seta_valid = 1'b1;
    seta_flow  = FLOW_W'(flow);
    seta_seq   = 11'(seq & (SEQ_MOD - 1));
    @(negedge clk);
    while (seta_valid) @(negedge clk);
  endtask

  // Next expected sequence set through the resync port: idle answers,
  // release across the wrap, and operations on the flow right behind it
  task automatic seta_phase();
    int order[$];
    int pick;

    query(9, 1'b1);
    set_next(9, 2040);
    if (model_next[9] != 2040) fail("set of flow 9 not taken");
    query(9, 1'b1);

    send_one(9, 2041);
    send_one(9, 2043);
    send_one(9, 2040);
    drain(20);
    if (model_next[9] != 2042) fail("flow 9 did not release from the set sequence");
    send_one(9, 2042);
    foreach (order[index]) order.delete(index);
    for (int seq = 2045; seq < 2052; seq++) order.push_back(seq);
    while (order.size() != 0) begin
      pick = $urandom % order.size();
      send_one(9, order[pick]);
      order.delete(pick);
    end
    send_one(9, 2044);
    drain(40);
    if (model_next[9] != 2052) fail("flow 9 did not release across the wrap");
    query(9, 1'b0);

    // A cell beside the set is taken first and measured from the old A;
    // the query and the cells right behind it see the new A
    @(negedge clk);
    seta_valid = 1'b1;
    seta_flow  = FLOW_W'(10);
    seta_seq   = 11'(700);
    offer(1, 10, 701);
    @(negedge clk);
    while (seta_valid) @(negedge clk);
    offer(0, 10, 700);
    nxt_req_valid = 1'b1;
    nxt_req_flow  = FLOW_W'(10);
    @(negedge clk);
    while (s_data_valid != '0 || nxt_req_valid) @(negedge clk);
    offer(2, 10, 702);
    offer(3, 10, 701);
    @(negedge clk);
    while (s_data_valid != '0) @(negedge clk);
    drain(40);
    if (model_next[10] != 703) fail("flow 10 did not release behind the set");

    // Reordered cells of three flows after sets near the wrap
    set_next(11, 2000);
    set_next(12, 2047);
    for (int flow = 10; flow <= 12; flow++) begin
      base = model_next[flow];
      for (int offset = 0; offset < 60; offset++) order.push_back(base + offset);
      while (order.size() != 0) begin
        pick = $urandom % order.size();
        send_one(flow, order[pick]);
        order.delete(pick);
      end
      settle();
      if (model_next[flow] != base + 60) fail($sformatf("flow %0d run incomplete", flow));
    end
    // Timers armed by the reordered cells run out before the flows are idle
    drain(100);
    for (int flow = 9; flow <= 12; flow++) query(flow, 1'b0);
    drain(3200);
    for (int flow = 9; flow <= 12; flow++) query(flow, 1'b1);
  endtask

  task automatic final_checks(input int lost_expect);
    for (int flow = 0; flow < FLOWS; flow ++) begin
      if (expect_slot[flow].size() != 0) fail($sformatf("flow %0d has unreleased cells", flow));
      if (stored_slot[flow].num() != 0) fail($sformatf("flow %0d holds cells", flow));
      if (acct_seen[flow] != accepted[flow]) begin
        fail($sformatf("flow %0d acct %0d, accepted %0d", flow, acct_seen[flow], accepted[flow]));
      end
      if (acct_lost_seen[flow] != declared[flow]) fail($sformatf("flow %0d lost acct", flow));
      if (leave_seen[flow] != released[flow]) fail($sformatf("flow %0d leave count", flow));
    end
    if (free_expect.num() != 0) fail($sformatf("%0d dropped slots not freed", free_expect.num()));
    if (seen_dup != count_dup) fail($sformatf("duplicates %0d, expected %0d", seen_dup, count_dup));
    if (seen_stale != count_stale)
      fail($sformatf("stale %0d, expected %0d", seen_stale, count_stale));
    if (seen_beyond != count_beyond)
      fail($sformatf("beyond %0d, expected %0d", seen_beyond, count_beyond));
    if (seen_lost != lost_expect) begin
      fail($sformatf("lost events %0d, expected %0d", seen_lost, lost_expect));
    end
    if (ops.size() != 0) fail($sformatf("%0d outcomes missing", ops.size()));
  endtask

  // ----------------------------------------------------------------------------
  // Double-bit errors in the ready queue and run ends
  // ----------------------------------------------------------------------------
`define TB_READY0 u_dut.u_rel.u_ready_ram.u_core.u_copy0.u_model
`define TB_READY1 u_dut.u_rel.u_ready_ram.u_core.gen_mirror.u_copy1.u_model
`define TB_END0 u_dut.u_rel.u_end_ram.u_core.u_copy0.u_model
`define TB_END1 u_dut.u_rel.u_end_ram.u_core.gen_mirror.u_copy1.u_model

  int ded_flips;
  int ded_ready_found;
  int ded_end_found;

  always @(posedge clk) begin
    if (rst_n && u_dut.u_rel.u_ready_ram.rd_err_uncorr) ded_ready_found++;
    if (rst_n && u_dut.u_rel.u_end_ram.rd_err_uncorr) ded_end_found++;
  end

  // Both copies of the next word written, hit once the write has landed
  task automatic ded_hit_next(input int ram);
    int address;
    @(negedge clk);
    while (ram == 0 ? !`TB_READY0.wr_en : !`TB_END0.wr_en) @(negedge clk);
    address = ram == 0 ? int'(`TB_READY0.wr_addr) : int'(`TB_END0.wr_addr);
    @(negedge clk);
    if (ram == 0) begin
      `TB_READY0.flip_bit(address, 0);
      `TB_READY0.flip_bit(address, 2);
      `TB_READY1.flip_bit(address, 1);
      `TB_READY1.flip_bit(address, 3);
    end else begin
      `TB_END0.flip_bit(address, 0);
      `TB_END0.flip_bit(address, 2);
      `TB_END1.flip_bit(address, 1);
      `TB_END1.flip_bit(address, 3);
    end
    ded_flips++;
  endtask

  // Reordered traffic on sixteen flows while queue words and run ends are
  // hit in turn. Every cell must still be released in order, none lost.
  task automatic ded_phase();
    ded_flips       = 0;
    ded_ready_found = 0;
    ded_end_found   = 0;
    fork
      run_traffic(16, 60000, 60, 6, 60);
      begin
        repeat (1000) @(posedge clk);
        while (traffic_on) begin
          ded_hit_next(ded_flips % 2);
          repeat (300 + $urandom % 400) @(posedge clk);
        end
      end
    join
    drain(200);
    for (int flow = 0; flow < 16; flow ++) query(flow, 1'b0);
    $display("tb_reseq: %0d words hit, %0d queue words and %0d run ends found", ded_flips,
             ded_ready_found, ded_end_found);
    $display("tb_reseq: %0d cells on an owed entry, %0d of them dropped", count_clash,
             count_clash_dropped);
    if (ded_ready_found < 20) fail($sformatf("only %0d queue words found", ded_ready_found));
    if (ded_end_found < 5) fail($sformatf("only %0d run ends found", ded_end_found));
  endtask

`undef TB_READY0
`undef TB_READY1
`undef TB_END0
`undef TB_END1

  int wraps;
  int base;
  int total;

  initial begin
    failures        = 0;
    cycle           = 0;
    slot_counter    = 0;
    traffic_on      = 1'b0;
    active_flows    = 1;
    link_percent    = 0;
    inject_percent  = 0;
    ready_percent   = 100;
    lost_not_before = 0;
    count_dup       = 0;
    count_stale     = 0;
    count_beyond    = 0;
    count_clash     = 0;
    count_clash_dropped = 0;
    seen_dup        = 0;
    seen_stale      = 0;
    seen_beyond     = 0;
    seen_lost       = 0;
    for (int flow = 0; flow < FLOWS; flow ++) begin
      model_next[flow]     = 0;
      gen_next[flow]       = 0;
      released[flow]       = 0;
      accepted[flow]       = 0;
      declared[flow]       = 0;
      acct_seen[flow]      = 0;
      acct_lost_seen[flow] = 0;
      leave_seen[flow]     = 0;
    end
    rst_n         = 1'b0;
    s_data_valid  = '0;
    s_data_desc   = '0;
    m_rel_ready   = 1'b1;
    free_ready    = 1'b1;
    leave_ready   = 1'b1;
    leave_ready_last = 1'b1;
    if (!$value$plusargs("leave_ready=%d", leave_percent)) leave_percent = 100;
    arm_valid     = 1'b0;
    arm_flow      = '0;
    arm_seq       = '0;
    seta_valid    = 1'b0;
    seta_flow     = '0;
    seta_seq      = '0;
    nxt_req_valid = 1'b0;
    nxt_req_flow  = '0;
    idle_check    = 1'b0;
    traffic_mask  = '1;
    run_first     = -1;
    run_last      = 0;
    @(negedge clk);
    cfg_loss_timeout = 16'd3000;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    while (!init_done) @(posedge clk);

    if ($test$plusargs("seta")) begin
      seta_phase();
      final_checks(0);
      if (count_beyond != 1) fail($sformatf("%0d cells beyond, expected 1", count_beyond));
      total = 0;
      for (int flow = 0; flow < FLOWS; flow ++) total += released[flow];
      $display("tb_reseq: next sequence set on four flows, %0d cells released", total);
      if (failures == 0) $display("TEST PASS tb_reseq");
      else $display("TEST FAIL tb_reseq: %0d check(s) failed", failures);
      $finish;
    end

    if ($test$plusargs("ded")) begin
      ded_phase();
      final_checks(0);
      if (failures == 0) $display("TEST PASS tb_reseq");
      else $display("TEST FAIL tb_reseq: %0d check(s) failed", failures);
      $finish;
    end

    // In order on one flow, then wraparound under full reordering on two
    run_traffic(1, 2000, 30, 0, 100);
    run_traffic(2, 60000, 90, 0, 70);
    wraps          = (model_next[0] + model_next[1]) / SEQ_MOD;

    // Reset in mid-traffic, with a cell offered in the first cycle after it
    active_flows   = 8;
    link_percent   = 60;
    inject_percent = 6;
    ready_percent  = 60;
    traffic_on     = 1'b1;
    repeat (3000) @(posedge clk);
    @(negedge clk);
    traffic_on    = 1'b0;
    rst_n         = 1'b0;
    s_data_valid  = '0;
    nxt_req_valid = 1'b0;
    arm_valid     = 1'b0;
    repeat (3) @(negedge clk);
    reset_model();
    rst_n               = 1'b1;
    link_foreign[0]     = 1'b0;
    link_flow[0]        = 0;
    link_seq[0]         = 0;
    link_slot[0]        = slot_counter;
    slot_counter        = (slot_counter + 1) & 2047;
    s_data_valid[0]     = 1'b1;
    s_data_desc[0+:EDW] = make_desc(0, 0, link_slot[0]);
    gen_next[0]         = 1;
    while (!init_done) begin
      @(negedge clk);
      if (!s_data_valid[0]) fail("cell taken during initialization");
    end
    while (s_data_valid[0]) @(negedge clk);
    drain(100);
    if (model_next[0] != 1) fail("cell after reset not released");

    // Sixteen flows interleaved with duplicate, stale and beyond cells
    run_traffic(16, 40000, 60, 6, 60);

    // A of every flow where the model has it
    for (int flow = 0; flow < 16; flow ++) query(flow, 1'b0);

    // Release run of 41 cells on flow 7 while links 1 to 3 keep arriving
    base = model_next[7];
    for (int offset = 1; offset <= 40; offset++) send_one(7, base + offset);
    run_first      = -1;
    active_flows   = 4;
    link_percent   = 60;
    inject_percent = 0;
    ready_percent  = 100;
    traffic_mask   = 4'b1110;
    traffic_on     = 1'b1;
    repeat (200) @(posedge clk);
    send_one(7, base);
    repeat (200) @(posedge clk);
    traffic_on   = 1'b0;
    traffic_mask = '1;
    @(negedge clk);
    while (s_data_valid != '0) @(negedge clk);
    for (int flow = 0; flow < 4; flow ++) begin
      while (pending[flow].size() != 0) begin
        send_one(flow, pending[flow][0]);
        void'(pending[flow].pop_front());
        void'(pending_age[flow].pop_front());
      end
    end
    drain(400);
    if (model_next[7] != base + 41) fail("flow 7 run incomplete");
    if (run_last - run_first + 1 > 41 + 8) begin
      fail($sformatf("41-cell run took %0d cycles", run_last - run_first + 1));
    end
    $display("tb_reseq: 41-cell release run in %0d cycles with arrivals on three links",
             run_last - run_first + 1);

    // Loss timeout: flow 3 misses A and A+1 and A+3, flow 4 misses A
    @(negedge clk);
    cfg_loss_timeout           = 16'd500;
    base                       = model_next[3];
    may_lose[3][base]          = 1'b1;
    may_lose[3][base+1]        = 1'b1;
    may_lose[3][base+3]        = 1'b1;
    may_lose[4][model_next[4]] = 1'b1;
    lost_not_before            = cycle + 500;
    send_one(3, base + 2);
    send_one(3, base + 4);
    send_one(3, base + 5);
    send_one(4, model_next[4] + 1);
    drain(1400);
    if (model_next[3] != base + 6) fail("flow 3 did not recover from two gaps");

    // The lost cell arriving late is stale
    send_one(3, base + 1);
    drain(50);

    // Arm request three ahead with nothing sent
    base                = model_next[5];
    may_lose[5][base]   = 1'b1;
    may_lose[5][base+1] = 1'b1;
    may_lose[5][base+2] = 1'b1;
    lost_not_before     = cycle + 500;
    @(negedge clk);
    arm_valid = 1'b1;
    arm_flow  = FLOW_W'(5);
    arm_seq   = 11'((base + 3) & (SEQ_MOD - 1));
    @(negedge clk);
    while (arm_valid) @(negedge clk);
    drain(800);
    if (model_next[5] != base + 3) fail("arm request did not declare three lost");
    gen_next[5] = model_next[5];

    // Arm request far beyond the window: every sequence below it is lost
    base = model_next[6];
    for (int offset = 0; offset < 200; offset++) may_lose[6][base+offset] = 1'b1;
    lost_not_before = cycle + 500;
    @(negedge clk);
    arm_valid = 1'b1;
    arm_flow  = FLOW_W'(6);
    arm_seq   = 11'((base + 200) & (SEQ_MOD - 1));
    @(negedge clk);
    while (arm_valid) @(negedge clk);
    drain(800);
    if (model_next[6] != base + 200) fail("far arm request did not declare 200 lost");

    // The source never sent the sequences declared lost. Left in the
    // generator, 200 stale cells would hold the flow's live cells back past
    // the loss timeout in the traffic that follows.
    gen_next[6] = model_next[6];
    for (int flow = 0; flow < 16; flow ++) query(flow, 1'b1);

    // Traffic again after the losses
    @(negedge clk);
    cfg_loss_timeout = 16'd3000;
    run_traffic(8, 10000, 50, 3, 80);
    drain(3200);
    for (int flow = 0; flow < 16; flow ++) query(flow, 1'b1);

    // Totals
    for (int flow = 0; flow < FLOWS; flow ++) begin
      if (expect_slot[flow].size() != 0) fail($sformatf("flow %0d has unreleased cells", flow));
      if (stored_slot[flow].num() != 0) fail($sformatf("flow %0d holds cells", flow));
      if (acct_seen[flow] != accepted[flow]) begin
        fail($sformatf("flow %0d acct %0d, accepted %0d", flow, acct_seen[flow], accepted[flow]));
      end
      if (acct_lost_seen[flow] != declared[flow]) fail($sformatf("flow %0d lost acct", flow));
      if (leave_seen[flow] != released[flow]) fail($sformatf("flow %0d leave count", flow));
    end
    if (free_expect.num() != 0) fail($sformatf("%0d dropped slots not freed", free_expect.num()));
    if (seen_dup != count_dup) fail($sformatf("duplicates %0d, expected %0d", seen_dup, count_dup));
    if (seen_stale != count_stale)
      fail($sformatf("stale %0d, expected %0d", seen_stale, count_stale));
    if (seen_beyond != count_beyond)
      fail($sformatf("beyond %0d, expected %0d", seen_beyond, count_beyond));
    if (seen_lost != 207) fail($sformatf("lost events %0d, expected 207", seen_lost));
    if (count_dup == 0 || count_stale == 0 || count_beyond == 0) fail("an error case was not hit");
    if (wraps < 4) fail($sformatf("only %0d sequence wraps", wraps));
    if (ops.size() != 0) fail($sformatf("%0d outcomes missing", ops.size()));

    total = 0;
    for (int flow = 0; flow < FLOWS; flow ++) total += released[flow];
    $display("tb_reseq: %0d cells released, %0d wraps, dup %0d stale %0d beyond %0d lost %0d",
             total, wraps, count_dup, count_stale, count_beyond, seen_lost);
    $display("tb_reseq: %0d cells on an owed entry, %0d of them dropped", count_clash,
             count_clash_dropped);
    if (failures == 0) $display("TEST PASS tb_reseq");
    else $display("TEST FAIL tb_reseq: %0d check(s) failed", failures);
    $finish;
  end

  // ----------------------------------------------------------------------------
  // Watchdog
  // ----------------------------------------------------------------------------
  initial begin
    repeat (MAX_CYCLES) @(posedge clk);
    $display("TEST FAIL tb_reseq: watchdog");
    $finish;
  end

endmodule
