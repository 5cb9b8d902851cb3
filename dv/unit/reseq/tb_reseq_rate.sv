// ============================================================================
// tb_reseq_rate.sv
// Resequencer at the full six-link arrival rate
// ============================================================================
`include "gsf_defs.vh"

module tb_reseq_rate;

  localparam NODES = 64;
  localparam CLASSES = 8;
  localparam LINKS = 6;
  localparam FLOWS = NODES * CLASSES;
  localparam FLOW_W = $clog2(FLOWS);
  localparam CLASS_IW = $clog2(CLASSES);
  localparam EDW = `GSF_EDESC_W;
  localparam RDW = `GSF_RDESC_W;
  localparam SEQ_MOD = 2048;
  localparam WINDOW = 64;
  localparam SLOTS = 2048;
  localparam CELL_CYCLES = 16;
  localparam LOSS_TIMEOUT = 600;
  localparam MAX_CYCLES = 300000;

  // A receiver shows a descriptor two cycles after the cell ends and up to
  // nine cycles later while its halves are written. It can hold the ended
  // cell and two older descriptors, so the oldest must be taken by the end
  // of the second cell after it, 32 cycles after its own end.
  localparam SHOW_MIN = 2;
  localparam SHOW_SPREAD = 10;
  localparam WAIT_LIMIT = 2 * CELL_CYCLES - (SHOW_MIN + SHOW_SPREAD - 1);

  // Reordering: a cell is held back at most this long after it is made,
  // and about this many are in flight
  localparam MAX_AGE = 64;
  localparam FLIGHT_CELLS = 40;

  // ----------------------------------------------------------------------------
  // Device under test
  // ----------------------------------------------------------------------------
  logic                   clk;
  logic                   rst_n;
  logic                   init_done;
  logic [      LINKS-1:0] s_data_valid;
  logic [      LINKS-1:0] s_data_ready;
  logic [  LINKS*EDW-1:0] s_data_desc;
  logic                   m_rel_valid;
  logic                   m_rel_ready;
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
      .cfg_loss_timeout(16'(LOSS_TIMEOUT)),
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
      .leave_ready     (1'b1),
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
  // Sources and reference model
  // ----------------------------------------------------------------------------
  // Sequences are unbounded here and reduced modulo 2,048 at the ports. The
  // model never reads the design: a cell that a source made and sent is
  // accepted, a resent copy is a duplicate or stale, and releases must
  // come out in sequence with a lost marker exactly where a source dropped
  // a cell.
  int          made          [FLOWS];
  int          out_next      [FLOWS];
  int          held_slot     [FLOWS] [int];
  bit          dropped       [FLOWS] [int];
  int          flight_flow   [$];
  int          flight_seq    [$];
  int          flight_time   [$];
  int          above_seq     [FLOWS] [$];
  int          above_time    [FLOWS] [$];
  int          accepted      [FLOWS];
  int          declared      [FLOWS];
  int          released      [FLOWS];
  int          acct_seen     [FLOWS];
  int          acct_lost_seen[FLOWS];
  int          leave_seen    [FLOWS];
  int          active        [$];
  int          free_slots    [$];
  int          drop_expect   [int];

  int          sent_dup;
  int          sent_stale;
  int          sent_beyond;
  int          seen_dup;
  int          seen_stale;
  int          seen_beyond;
  int          seen_lost;
  int          cells_sent;
  int          wraps;

  int          cycle;
  int          failures;
  bit          traffic_on;
  bit          sources_on;
  int          lose_permille;
  int          inject_percent;
  int          ready_percent;

  task automatic fail(input string message);
    failures++;
    if (failures <= 20) $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  function automatic logic [EDW-1:0] make_desc(input int flow, input int seq, input int slot);
    logic [EDW-1:0] desc;
    desc                = '0;
    desc[`GSF_ED_SLOT]  = slot[`GSF_SLOT_W-1:0];
    desc[`GSF_ED_SRC]   = 6'(flow >> CLASS_IW);
    desc[`GSF_ED_CLASS] = 3'(flow & (CLASSES - 1));
    desc[`GSF_ED_FSEQ]  = 11'(seq & (SEQ_MOD - 1));
    desc[`GSF_ED_POS]   = 2'(slot & 3);
    desc[`GSF_ED_BCNT]  = 6'(1 + slot % 56);
    return desc;
  endfunction

  // Sources make cells within the window the credit rule allows, counted
  // from the sequences already out of the port. Cells in flight are kept
  // few, so none is older than the fabric latency the loss timeout covers.
  task automatic make_cells();
    int flow;
    for (int attempt = 0; attempt < 8 && flight_seq.size() < FLIGHT_CELLS; attempt++) begin
      if (!sources_on || active.size() == 0) return;
      flow = active[$urandom%active.size()];
      if (made[flow] < out_next[flow] + WINDOW) begin
        if (($urandom % 1000) < lose_permille) begin
          dropped[flow][made[flow]] = 1'b1;
        end else begin
          flight_flow.push_back(flow);
          flight_seq.push_back(made[flow]);
          flight_time.push_back(cycle);
        end
        made[flow]++;
      end
    end
  endtask

  // Next expected sequence as far as the model knows it
  function automatic int model_next(input int flow);
    int seq;
    seq = out_next[flow];
    while (held_slot[flow].exists(seq)) seq++;
    return seq;
  endfunction

  function automatic bit loss_pending(input int flow);
    int seq;
    for (seq = out_next[flow]; seq < made[flow]; seq++) begin
      if (dropped[flow].exists(seq)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // ----------------------------------------------------------------------------
  // Link receivers
  // ----------------------------------------------------------------------------
  typedef struct {
    int flow;
    int seq;
    int slot;
    int kind;
    int shown;
  } cell_t;

  localparam KIND_GOOD = 0;
  localparam KIND_COPY = 1;
  localparam KIND_STALE = 2;
  localparam KIND_BEYOND = 3;

  cell_t link_queue[LINKS][$];
  int    link_phase[LINKS];
  int    link_wait [LINKS];
  int    wait_worst;
  int    cycles_held;
  int    overflows;

  // One cell for a link: the oldest in flight if it has waited too long,
  // else a random one, now and then a copy or an out-of-window cell
  task automatic pick_cell(output bit found, output cell_t entry);
    int flow;
    int index;
    found = 1'b0;
    if (active.size() == 0 || free_slots.size() == 0) return;
    make_cells();
    entry.kind  = KIND_GOOD;
    entry.shown = 0;
    if (($urandom % 100) < inject_percent) begin
      flow = active[$urandom%active.size()];
      entry.flow = flow;
      case ($urandom % 3)
        0: begin
          entry.kind = KIND_STALE;
          entry.seq  = out_next[flow] - 1 - ($urandom % 900);
        end
        1: begin
          entry.kind = KIND_BEYOND;
          entry.seq  = made[flow] + WINDOW + ($urandom % 900);
        end
        default: begin
          if (held_slot[flow].num() == 0) return;
          entry.kind = KIND_COPY;
          void'(held_slot[flow].first(entry.seq));
        end
      endcase
    end else begin
      if (flight_seq.size() == 0) return;
      index = (cycle - flight_time[0] > MAX_AGE) ? 0 : $urandom % flight_seq.size();
      entry.flow = flight_flow[index];
      entry.seq  = flight_seq[index];
      flight_flow.delete(index);
      flight_seq.delete(index);
      flight_time.delete(index);
    end
    entry.slot = free_slots.pop_front();
    found = 1'b1;
  endtask

  // ----------------------------------------------------------------------------
  // Handshakes
  // ----------------------------------------------------------------------------
  task automatic take_cell(input cell_t entry);
    cells_sent++;
    case (entry.kind)
      KIND_GOOD: begin
        accepted[entry.flow]++;
        held_slot[entry.flow][entry.seq] = entry.slot;
        above_seq[entry.flow].push_back(entry.seq);
        above_time[entry.flow].push_back(cycle);
      end
      KIND_COPY: begin
        sent_dup++;
        drop_expect[entry.slot] = 1;
      end
      KIND_STALE: begin
        sent_stale++;
        drop_expect[entry.slot] = 1;
      end
      default: begin
        sent_beyond++;
        drop_expect[entry.slot] = 1;
      end
    endcase
  endtask

  task automatic check_release(input logic [RDW-1:0] desc);
    int flow;
    int slot;
    int seq;
    int earliest;
    flow = (int'(desc[`GSF_RD_SRC]) << CLASS_IW) | int'(desc[`GSF_RD_CLASS]);
    slot = int'(desc[`GSF_RD_SLOT]);
    seq  = out_next[flow];
    released[flow]++;
    if (desc[`GSF_RD_LOST]) begin
      if (!dropped[flow].exists(seq)) begin
        fail($sformatf("flow %0d sequence %0d declared lost", flow, seq));
      end
      // The timer that declares it was armed by a later cell or arm request
      earliest = -1;
      for (int index = 0; index < above_seq[flow].size(); index++) begin
        if (above_seq[flow][index] > seq && (earliest < 0 || above_time[flow][index] < earliest)) begin
          earliest = above_time[flow][index];
        end
      end
      if (earliest < 0 || cycle < earliest + LOSS_TIMEOUT) begin
        fail($sformatf("flow %0d sequence %0d declared lost early (armed %0d)", flow, seq,
                       earliest));
      end
      dropped[flow].delete(seq);
      declared[flow]++;
    end else if (!held_slot[flow].exists(seq)) begin
      fail($sformatf("flow %0d released slot %0d before sequence %0d arrived", flow, slot, seq));
    end else begin
      if (held_slot[flow][seq] != slot) begin
        fail($sformatf("flow %0d sequence %0d released slot %0d, expected %0d", flow, seq, slot,
                       held_slot[flow][seq]));
      end
      held_slot[flow].delete(seq);
      free_slots.push_back(slot);
    end
    if (((seq + 1) & (SEQ_MOD - 1)) == 0) wraps++;
    out_next[flow] = seq + 1;
    for (int index = above_seq[flow].size() - 1; index >= 0; index--) begin
      if (above_seq[flow][index] <= seq) begin
        above_seq[flow].delete(index);
        above_time[flow].delete(index);
      end
    end
  endtask

  // Query answers: exact where the flow has no loss in progress, else at or
  // past what the model knows
  int query_flow   [$];
  int query_expect [$];
  bit query_loose  [$];
  int query_limit  [$];
  int queries;

  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;

      for (int link = 0; link < LINKS; link++) begin
        if (s_data_valid[link] && s_data_ready[link]) begin
          take_cell(link_queue[link][0]);
          void'(link_queue[link].pop_front());
          link_wait[link] = 0;
        end else if (s_data_valid[link]) begin
          link_wait[link]++;
          if (link_wait[link] > wait_worst) wait_worst = link_wait[link];
        end
      end

      if (m_rel_valid && m_rel_ready) check_release(m_rel_desc);
      if (s_data_valid != '0 && s_data_ready == '0) cycles_held++;

      if (free_valid && free_ready) begin
        if (!drop_expect.exists(int'(free_slot))) begin
          fail($sformatf("slot %0d freed unexpectedly", free_slot));
        end else begin
          drop_expect.delete(int'(free_slot));
          free_slots.push_back(int'(free_slot));
        end
      end

      if (acct_valid) begin
        if (acct_lost) acct_lost_seen[acct_flow]++;
        else acct_seen[acct_flow]++;
      end
      if (leave_valid) leave_seen[leave_flow]++;
      if (ev_duplicate) seen_dup++;
      if (ev_stale) seen_stale++;
      if (ev_beyond) seen_beyond++;
      if (ev_lost) seen_lost++;

      if (arm_valid && arm_ready) begin
        above_seq[arm_flow].push_back(made[arm_flow]);
        above_time[arm_flow].push_back(cycle);
        arm_valid <= 1'b0;
      end
      if (nxt_req_valid && nxt_req_ready) begin
        query_flow.push_back(nxt_req_flow);
        query_expect.push_back(model_next(nxt_req_flow));
        query_loose.push_back(loss_pending(nxt_req_flow));
        query_limit.push_back(made[nxt_req_flow]);
        nxt_req_valid <= 1'b0;
      end
      if (nxt_rsp_valid) begin
        int ahead;
        if (query_flow.size() == 0) begin
          fail("next response without a request");
        end else begin
          ahead = (int'(nxt_rsp_seq) - query_expect[0]) & (SEQ_MOD - 1);
          if (!query_loose[0] && ahead != 0) begin
            fail($sformatf("flow %0d next %0d, expected %0d", query_flow[0], nxt_rsp_seq,
                           query_expect[0] & (SEQ_MOD - 1)));
          end
          if (query_loose[0] && ahead > query_limit[0] - query_expect[0]) begin
            fail($sformatf("flow %0d next %0d outside %0d to %0d", query_flow[0], nxt_rsp_seq,
                           query_expect[0] & (SEQ_MOD - 1), query_limit[0] & (SEQ_MOD - 1)));
          end
          queries++;
          void'(query_flow.pop_front());
          void'(query_expect.pop_front());
          void'(query_loose.pop_front());
          void'(query_limit.pop_front());
        end
      end

      // Cell ends, one per link every 16 cycles
      for (int link = 0; link < LINKS; link++) begin
        if (traffic_on && (cycle % CELL_CYCLES) == link_phase[link]) begin
          cell_t entry;
          bit found;
          if (link_queue[link].size() >= 2) begin
            overflows++;
            fail($sformatf("link %0d receiver full at a cell end", link));
          end else begin
            pick_cell(found, entry);
            if (found) begin
              entry.shown = cycle + SHOW_MIN + ($urandom % SHOW_SPREAD);
              link_queue[link].push_back(entry);
            end
          end
        end
      end

      for (int link = 0; link < LINKS; link++) begin
        if (link_queue[link].size() != 0 && link_queue[link][0].shown <= cycle + 1) begin
          s_data_valid[link] <= 1'b1;
          s_data_desc[link*EDW+:EDW] <= make_desc(
              link_queue[link][0].flow, link_queue[link][0].seq, link_queue[link][0].slot
          );
        end else begin
          s_data_valid[link] <= 1'b0;
        end
      end

      // Arm requests at the source's next sequence and queries
      if (traffic_on && !arm_valid && ($urandom % 100) < 2 && active.size() != 0) begin
        int flow;
        flow = active[$urandom%active.size()];
        arm_valid <= 1'b1;
        arm_flow  <= FLOW_W'(flow);
        arm_seq   <= 11'(made[flow] & (SEQ_MOD - 1));
      end
      if (traffic_on && !nxt_req_valid && ($urandom % 100) < 3 && active.size() != 0) begin
        nxt_req_valid <= 1'b1;
        nxt_req_flow  <= FLOW_W'(active[$urandom%active.size()]);
      end

      m_rel_ready <= ($urandom % 100) < ready_percent;
    end
  end

  // ----------------------------------------------------------------------------
  // Phases
  // ----------------------------------------------------------------------------
  // Every flow of a phase starts from a random next sequence set through
  // the resync port, most of them close to the wrap
  task automatic start_flows(input int count);
    int flow;
    int start;
    active.delete();
    while (active.size() < count) begin
      flow = $urandom % FLOWS;
      if (made[flow] != out_next[flow] || held_slot[flow].num() != 0) continue;
      foreach (active[index]) if (active[index] == flow) flow = -1;
      if (flow < 0) continue;
      start = (($urandom % 4) != 0) ? SEQ_MOD - 1 - ($urandom % 40) : $urandom % SEQ_MOD;
      @(negedge clk);
      seta_valid = 1'b1;
      seta_flow  = FLOW_W'(flow);
      seta_seq   = 11'(start);
      @(posedge clk);
      while (!seta_ready) @(posedge clk);
      @(negedge clk);
      seta_valid = 1'b0;
      // Keep the sequence count unbounded and congruent to the new start
      out_next[flow] = out_next[flow] + ((start - out_next[flow]) & (SEQ_MOD - 1));
      made[flow] = out_next[flow];
      active.push_back(flow);
    end
  endtask

  task automatic arm_flow_now(input int flow);
    @(negedge clk);
    while (arm_valid) @(negedge clk);
    arm_valid = 1'b1;
    arm_flow  = FLOW_W'(flow);
    arm_seq   = 11'(made[flow] & (SEQ_MOD - 1));
    @(negedge clk);
    while (arm_valid) @(negedge clk);
  endtask

  task automatic run_phase(input int flows, input int cycles, input int lose_p, input int inject_p,
                           input int ready_p);
    start_flows(flows);
    lose_permille  = lose_p;
    inject_percent = inject_p;
    ready_percent  = ready_p;
    traffic_on     = 1'b1;
    repeat (cycles) @(posedge clk);

    // Sources stop and the links drain what is in flight
    sources_on = 1'b0;
    while (flight_seq.size() != 0) @(posedge clk);
    traffic_on = 1'b0;
    @(negedge clk);
    while (s_data_valid != '0 || nxt_req_valid || arm_valid) @(negedge clk);
    ready_percent = 100;

    // A loss at the tail of a flow is found by an arm request, repeated
    // while a running timer ignores it
    for (int round = 0; round < 4; round++) begin
      foreach (active[index]) begin
        if (loss_pending(active[index])) arm_flow_now(active[index]);
      end
      repeat (LOSS_TIMEOUT + 200) @(posedge clk);
    end
    repeat (LOSS_TIMEOUT + 200) @(posedge clk);
    sources_on     = 1'b1;
    lose_permille  = 0;
    inject_percent = 0;
    $display("tb_reseq_rate: %0d flows, %0d cells taken so far, worst wait %0d cycles, %0d cycles with a cell offered and none taken",
             flows, cells_sent, wait_worst, cycles_held);
  endtask

  int total_released;
  int total_accepted;
  int release_ready;

  initial begin
    // Share of cycles in which reassembly takes a release
    if (!$value$plusargs("release_ready=%d", release_ready)) release_ready = 100;
    failures       = 0;
    cycle          = 0;
    traffic_on     = 1'b0;
    sources_on     = 1'b1;
    lose_permille  = 0;
    inject_percent = 0;
    ready_percent  = 100;
    wait_worst     = 0;
    cycles_held    = 0;
    overflows      = 0;
    queries        = 0;
    wraps          = 0;
    cells_sent     = 0;
    sent_dup       = 0;
    sent_stale     = 0;
    sent_beyond    = 0;
    seen_dup       = 0;
    seen_stale     = 0;
    seen_beyond    = 0;
    seen_lost      = 0;
    for (int flow = 0; flow < FLOWS; flow++) begin
      made[flow]           = 0;
      out_next[flow]       = 0;
      accepted[flow]       = 0;
      declared[flow]       = 0;
      released[flow]       = 0;
      acct_seen[flow]      = 0;
      acct_lost_seen[flow] = 0;
      leave_seen[flow]     = 0;
    end
    for (int slot = 0; slot < SLOTS; slot++) free_slots.push_back(slot);
    for (int link = 0; link < LINKS; link++) begin
      link_phase[link] = $urandom % CELL_CYCLES;
      link_wait[link]  = 0;
    end
    rst_n         = 1'b0;
    s_data_valid  = '0;
    s_data_desc   = '0;
    m_rel_ready   = 1'b1;
    free_ready    = 1'b1;
    arm_valid     = 1'b0;
    arm_flow      = '0;
    arm_seq       = '0;
    nxt_req_valid = 1'b0;
    nxt_req_flow  = '0;
    seta_valid    = 1'b0;
    seta_flow     = '0;
    seta_seq      = '0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    while (!init_done) @(posedge clk);

    // Few flows, so cells of one flow meet in the pipeline; then many
    run_phase(6, 30000, 0, 0, release_ready);
    run_phase(24, 30000, 4, 4, release_ready);
    run_phase(200, 30000, 4, 4, release_ready);

    // Totals
    total_released = 0;
    total_accepted = 0;
    for (int flow = 0; flow < FLOWS; flow++) begin
      total_released += released[flow];
      total_accepted += accepted[flow];
      if (held_slot[flow].num() != 0) begin
        fail($sformatf("flow %0d still holds %0d cells", flow, held_slot[flow].num()));
      end
      if (dropped[flow].num() != 0) begin
        fail($sformatf("flow %0d has %0d losses not declared", flow, dropped[flow].num()));
      end
      if (acct_seen[flow] != accepted[flow]) begin
        fail($sformatf("flow %0d acct %0d, accepted %0d", flow, acct_seen[flow], accepted[flow]));
      end
      if (acct_lost_seen[flow] != declared[flow]) fail($sformatf("flow %0d lost acct", flow));
      if (leave_seen[flow] != released[flow]) fail($sformatf("flow %0d leave count", flow));
    end
    if (drop_expect.num() != 0) fail($sformatf("%0d dropped slots not freed", drop_expect.num()));
    if (seen_beyond != sent_beyond) begin
      fail($sformatf("beyond %0d, expected %0d", seen_beyond, sent_beyond));
    end
    if (seen_dup + seen_stale != sent_dup + sent_stale || seen_stale < sent_stale) begin
      fail($sformatf("duplicate %0d and stale %0d, sent %0d copies and %0d stale", seen_dup,
                     seen_stale, sent_dup, sent_stale));
    end
    if (seen_lost == 0 || seen_dup == 0 || sent_stale == 0 || sent_beyond == 0) begin
      fail("an error case was not hit");
    end
    if (wraps < 100) fail($sformatf("only %0d sequence wraps", wraps));
    if (queries < 100) fail($sformatf("only %0d next-expected queries", queries));
    if (query_flow.size() != 0) fail("next responses missing");
    if (overflows != 0) fail($sformatf("%0d receiver overflows", overflows));
    if (wait_worst > WAIT_LIMIT) begin
      fail($sformatf("a descriptor waited %0d cycles, limit %0d", wait_worst, WAIT_LIMIT));
    end

    $display("tb_reseq_rate: release ready %0d%% of cycles", release_ready);
    $display("tb_reseq_rate: %0d cells taken, %0d released, %0d lost, %0d wraps, %0d queries",
             cells_sent, total_released, seen_lost, wraps, queries);
    $display("tb_reseq_rate: dup %0d stale %0d beyond %0d, worst wait %0d cycles (limit %0d)",
             seen_dup, seen_stale, seen_beyond, wait_worst, WAIT_LIMIT);
    if (failures == 0) $display("TEST PASS tb_reseq_rate");
    else $display("TEST FAIL tb_reseq_rate: %0d check(s) failed", failures);
    $finish;
  end

  // ----------------------------------------------------------------------------
  // Watchdog
  // ----------------------------------------------------------------------------
  initial begin
    repeat (MAX_CYCLES) @(posedge clk);
    $display("TEST FAIL tb_reseq_rate: watchdog");
    $finish;
  end

endmodule
