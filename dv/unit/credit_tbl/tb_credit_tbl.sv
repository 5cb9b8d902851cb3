// ============================================================================
// tb_credit_tbl.sv
// Credit table testbench with VOQ manager and egress models
// ============================================================================
`timescale 1ns / 1ps
`include "gsf_defs.vh"

module tb_credit_tbl;

  localparam NODES = 16;
  localparam CLASSES = 4;
  localparam VOQS = NODES * CLASSES;
  localparam VOQ_W = $clog2(VOQS);
  localparam SLOTS = 1024;
  localparam SW = `GSF_SLOT_W;
  localparam EW = `GSF_CENT_W;
  localparam CAP = `GSF_DEMAND_CAP;
  localparam WATCHDOG_CYCLES = 400000;

  // ----------------------------------------------------------------------------
  // Device under test
  // ----------------------------------------------------------------------------
  reg                    clk;
  reg                    rst_n;
  reg  [           15:0] cfg_age_time;
  reg  [           15:0] cfg_refresh_time;
  reg                    pkt_valid;
  reg  [      VOQ_W-1:0] pkt_voq;
  reg  [         SW-1:0] pkt_first;
  reg  [            7:0] pkt_cells;
  wire                   cur_req_valid;
  reg                    cur_req_ready;
  wire                   cur_req_write;
  wire [         SW-1:0] cur_req_slot;
  wire [         SW-1:0] cur_req_next;
  reg                    cur_rsp_valid;
  reg  [            7:0] cur_rsp_cells;
  reg  [         SW-1:0] cur_rsp_next;
  reg                    flush_done_valid;
  reg  [      VOQ_W-1:0] flush_done_voq;
  reg  [           15:0] flush_done_cells;
  reg                    cdq_valid;
  reg  [      VOQ_W-1:0] cdq_voq;
  reg                    cdq_real;
  reg                    cdq_last;
  wire                   cdq_rsp_valid;
  wire [      VOQ_W-1:0] cdq_rsp_voq;
  wire [`GSF_FSEQ_W-1:0] cdq_rsp_fseq;
  wire                   cdq_rsp_more;
  wire                   bal_valid;
  wire [      VOQ_W-1:0] bal_voq;
  wire                   bal_clr_valid;
  wire [      VOQ_W-1:0] bal_clr_voq;
  wire                   ce_out_valid;
  reg                    ce_out_ready;
  wire [         EW-1:0] ce_out;
  reg                    ce_in_valid;
  wire                   ce_in_ready;
  reg  [         EW-1:0] ce_in;
  wire [      NODES-1:0] dest_frozen;
  wire                   resync_req_valid;
  wire [`GSF_NODE_W-1:0] resync_req_peer;
  wire                   init_done;
  wire                   ev_grant_late;
  wire                   ecc_corr;
  wire                   ecc_uncorr;
  wire                   ecc_repair;

  gsf_credit_tbl #(
      .NODES  (NODES),
      .CLASSES(CLASSES)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .init_done       (init_done),
      .scrub_en        (1'b1),
      .cfg_age_time    (cfg_age_time),
      .cfg_refresh_time(cfg_refresh_time),
      .pkt_valid       (pkt_valid),
      .pkt_voq         (pkt_voq),
      .pkt_first       (pkt_first),
      .pkt_cells       (pkt_cells),
      .cur_req_valid   (cur_req_valid),
      .cur_req_ready   (cur_req_ready),
      .cur_req_write   (cur_req_write),
      .cur_req_slot    (cur_req_slot),
      .cur_req_next    (cur_req_next),
      .cur_rsp_valid   (cur_rsp_valid),
      .cur_rsp_cells   (cur_rsp_cells),
      .cur_rsp_next    (cur_rsp_next),
      .flush_done_valid(flush_done_valid),
      .flush_done_voq  (flush_done_voq),
      .flush_done_cells(flush_done_cells),
      .cdq_valid       (cdq_valid),
      .cdq_voq         (cdq_voq),
      .cdq_real        (cdq_real),
      .cdq_last        (cdq_last),
      .cdq_rsp_valid   (cdq_rsp_valid),
      .cdq_rsp_voq     (cdq_rsp_voq),
      .cdq_rsp_fseq    (cdq_rsp_fseq),
      .cdq_rsp_more    (cdq_rsp_more),
      .bal_valid       (bal_valid),
      .bal_voq         (bal_voq),
      .bal_clr_valid   (bal_clr_valid),
      .bal_clr_voq     (bal_clr_voq),
      .ce_out_valid    (ce_out_valid),
      .ce_out_ready    (ce_out_ready),
      .ce_out          (ce_out),
      .ce_in_valid     (ce_in_valid),
      .ce_in_ready     (ce_in_ready),
      .ce_in           (ce_in),
      .dest_frozen     (dest_frozen),
      .resync_req_valid(resync_req_valid),
      .resync_req_peer (resync_req_peer),
      .ev_grant_late   (ev_grant_late),
      .ecc_corr        (ecc_corr),
      .ecc_uncorr      (ecc_uncorr),
      .ecc_repair      (ecc_repair)
  );

  // ----------------------------------------------------------------------------
  // Clock, watchdog and failure reporting
  // ----------------------------------------------------------------------------
  string scenario;
  int    trace_on;
  int    cycle;
  int    errors;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST FAIL tb_credit_tbl_%s: watchdog after %0d cycles", scenario, cycle);
      $finish;
    end
  end

  task automatic fail(input string why);
    if (errors == 0) begin
      $display("TEST FAIL tb_credit_tbl_%s: %s (cycle %0d)", scenario, why, cycle);
    end
    errors++;
    $finish;
  endtask

  // ----------------------------------------------------------------------------
  // Count helpers, 15-bit modular order
  // ----------------------------------------------------------------------------
  function automatic bit newer(input int value, input int reference);
    int diff;
    diff = (value - reference) & 32'h7FFF;
    return (diff != 0) && (diff < 32'h4000);
  endfunction

  function automatic int balance_of(input int granted, input int used);
    return newer(granted, used) ? ((granted - used) & 32'h7FFF) : 0;
  endfunction


  // ----------------------------------------------------------------------------
  // VOQ manager model
  // ----------------------------------------------------------------------------
  // Slots are reused last freed first, so a freed first slot comes back
  // at once as another packet's slot.
  int free_slots[$];
  int slot_owner[SLOTS];  // VOQ or -1
  bit slot_first[SLOTS];
  int slot_cells[SLOTS];
  int slot_link[SLOTS];
  int voq_cells[VOQS][$];  // every queued cell's slot, head first
  int voq_pkts[VOQS][$];  // first slot of every packet not fully sent
  int voq_head_sent[VOQS];  // cells sent of the head packet
  int voq_total[VOQS];  // cells ever queued
  int voq_ends[VOQS][$];  // cumulative packet ends
  bit voq_inside[VOQS];  // a packet has cells sent and its last cell not
  bit deq_is_last;  // the cell of the dequeue being driven ends its packet
  bit check_reads;

  typedef struct {
    bit write;
    int slot;
    int next;
    int due;
  } cur_op_t;
  cur_op_t cur_ops[$];

  function automatic int pkt_index(input int voq, input int first);
    for (int i = 0; i < voq_pkts[voq].size(); i++) begin
      if (voq_pkts[voq][i] == first) return i;
    end
    return -1;
  endfunction

  // ----------------------------------------------------------------------------
  // Reference counts and egress model
  // ----------------------------------------------------------------------------
  int r_granted[VOQS];
  int r_used[VOQS];
  int r_fseq[VOQS];
  int r_returned[VOQS];
  bit r_frozen[VOQS];
  int last_request[VOQS];
  int requests_seen[VOQS];
  int returns_seen[VOQS];
  int last_return[VOQS];
  int last_return_given[VOQS];
  int states_seen[VOQS];
  int last_state_seq[VOQS];
  int last_state_count[VOQS];
  int state_inside[VOQS];
  int state_unused[VOQS];
  // Stamp of every FREEZE taken, in order, for each VOQ it reads
  int stamp_q[VOQS][$];
  int e_demand[VOQS];
  int e_granted[VOQS];
  bit sched_bal[VOQS];
  int last_pick[VOQS];
  int bal_clr_seen[VOQS];
  int late_seen;
  int resync_seen;
  int resync_peer_seen;

  // Expected pulses at a given cycle
  typedef struct {
    int cyc;
    int voq;
    int fseq;
    bit more;
  } cdq_exp_t;
  cdq_exp_t          cdq_exp [$];
  int                bal_exp [$];  // cycle * 1024 + voq

  bit       [EW-1:0] ce_queue[$];
  bit       [EW-1:0] ce_waiting[$];

  // ----------------------------------------------------------------------------
  // VOQ manager dequeue answers: real in S2, packet end in S3
  // ----------------------------------------------------------------------------
  int real_at[$];
  int last_at[$];

  always @(negedge clk) begin
    cdq_real = 1'b0;
    cdq_last = 1'b0;
    while (real_at.size() > 0 && real_at[0] < cycle) void'(real_at.pop_front());
    while (last_at.size() > 0 && last_at[0] < cycle) void'(last_at.pop_front());
    if (real_at.size() > 0 && real_at[0] == cycle) cdq_real = 1'b1;
    if (last_at.size() > 0 && last_at[0] == cycle) cdq_last = 1'b1;
  end

  // ----------------------------------------------------------------------------
  // Monitor at every clock edge
  // ----------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n && init_done) begin
      monitor();
    end
  end

  task automatic monitor();
    int v;
    // Dequeue response, exactly three cycles after cdq
    if (cdq_exp.size() > 0 && cdq_exp[0].cyc == cycle) begin
      if (!cdq_rsp_valid) fail("cdq_rsp missing");
      if (cdq_rsp_voq != cdq_exp[0].voq) fail("cdq_rsp voq");
      if (cdq_rsp_fseq != cdq_exp[0].fseq[10:0])
        fail($sformatf("cdq_rsp fseq %0d expected %0d", cdq_rsp_fseq, cdq_exp[0].fseq));
      if (cdq_rsp_more != cdq_exp[0].more) fail("cdq_rsp more");
      if (!cdq_exp[0].more) sched_bal[cdq_exp[0].voq] = 1'b0;
      void'(cdq_exp.pop_front());
    end else if (cdq_rsp_valid) begin
      fail("unexpected cdq_rsp");
    end

    // Balance pulses
    if (bal_valid) begin
      int key = cycle * 1024 + bal_voq;
      int hit = -1;
      foreach (bal_exp[i]) if (bal_exp[i] == key) hit = i;
      if (hit < 0 && scenario != "aging") fail($sformatf("unexpected bal pulse voq %0d", bal_voq));
      if (hit >= 0) bal_exp.delete(hit);
      sched_bal[bal_voq] = 1'b1;
    end
    foreach (bal_exp[i]) if (bal_exp[i] / 1024 < cycle) fail("bal pulse missing");
    if (bal_clr_valid) begin
      sched_bal[bal_clr_voq] = 1'b0;
      bal_clr_seen[bal_clr_voq]++;
    end
    if (ev_grant_late) late_seen++;
    if (resync_req_valid) begin
      if (scenario != "ded") fail("resync request with no uncorrectable count word");
      resync_seen++;
      resync_peer_seen = resync_req_peer;
    end

    // Dequeue issued this cycle
    if (cdq_valid) begin
      cdq_exp_t e;
      v = cdq_voq;
      if (balance_of(r_granted[v], r_used[v]) == 0) fail("testbench picked a VOQ with no balance");
      e.cyc = cycle + 3;
      e.voq = v;
      e.fseq = r_fseq[v] & 32'h7FF;
      r_used[v] = (r_used[v] + 1) & 32'h7FFF;
      r_fseq[v] = (r_fseq[v] + 1) & 32'h7FF;
      e.more = balance_of(r_granted[v], r_used[v]) != 0;
      cdq_exp.push_back(e);
      real_at.push_back(cycle + 2);
      if (deq_is_last) last_at.push_back(cycle + 3);
    end

    // Credit entry in. An accepted entry waits in the table's input buffer,
    // and the model applies it when the table takes it from there, which is
    // the one internal strobe the testbench reads.
    if (u_dut.ce_head_pop) begin
      bit [EW-1:0] e;
      if (ce_waiting.size() == 0) fail("entry taken that was never accepted");
      e = ce_waiting.pop_front();
      v = e[`GSF_CE_PEER] * CLASSES + e[`GSF_CE_CLASS];
      if (e[`GSF_CE_TYPE] == `GSF_ET_FREEZE) begin
        for (int c = 0; c < CLASSES; c++)
          stamp_q[e[`GSF_CE_PEER] * CLASSES + c].push_back(e[`GSF_CE_SEQ] & 31);
      end
      if (e[`GSF_CE_TYPE] == `GSF_ET_GRANT) begin
        if (!r_frozen[v] && newer(e[`GSF_CE_COUNT], r_granted[v])) begin
          int bal_prev = balance_of(r_granted[v], r_used[v]);
          r_granted[v] = e[`GSF_CE_COUNT];
          if (bal_prev == 0 && balance_of(r_granted[v], r_used[v]) != 0) begin
            bal_exp.push_back((cycle + 3) * 1024 + v);
          end
        end
      end
    end
    if (ce_in_valid && ce_in_ready) begin
      ce_waiting.push_back(ce_in);
      void'(ce_queue.pop_front());
    end

    // Credit entry out
    if (ce_out_valid && ce_out_ready) begin
      check_entry(ce_out);
    end

    // Cursor requests
    if (cur_req_valid && cur_req_ready) begin
      cur_op_t op;
      op.write = cur_req_write;
      op.slot  = cur_req_slot;
      op.next  = cur_req_next;
      op.due   = cycle + 1 + ($urandom % 4);
      if (cur_ops.size() > 0 && cur_ops[$].due > op.due) op.due = cur_ops[$].due;
      check_cursor(op);
      cur_ops.push_back(op);
    end
  endtask

  task automatic check_entry(input bit [EW-1:0] entry);
    int v;
    int count;
    v = entry[`GSF_CE_PEER] * CLASSES + entry[`GSF_CE_CLASS];
    count = entry[`GSF_CE_COUNT];
    case (entry[`GSF_CE_TYPE])
      `GSF_ET_REQUEST: begin
        bit boundary = (count == 0);
        if (trace_on)
          $display("%0d REQUEST voq %0d count %0d seq %0d", cycle, v, count, entry[`GSF_CE_SEQ]);
        if (requests_seen[v] > 0 && newer(last_request[v], count)) fail("request count went back");
        foreach (voq_ends[v][i]) if ((voq_ends[v][i] & 32'h7FFF) == count) boundary = 1'b1;
        if (!boundary && scenario != "resync" && scenario != "aging" && scenario != "ded")
          fail($sformatf("request %0d for VOQ %0d not on a packet boundary", count, v));
        if (((count - r_granted[v]) & 32'h7FFF) > CAP && newer(count, r_granted[v]))
          fail($sformatf("request %0d beyond cap, granted %0d", count, r_granted[v]));
        if (r_frozen[v]) fail("request toward a frozen peer");
        last_request[v] = count;
        requests_seen[v]++;
        if (newer(count, e_demand[v])) e_demand[v] = count;
      end
      `GSF_ET_RETURN: begin
        returns_seen[v]++;
        last_return[v] = count;
        last_return_given[v] = entry[`GSF_CE_SEQ];
      end
      `GSF_ET_STATE: begin
        states_seen[v]++;
        last_state_seq[v]   = entry[`GSF_CE_SEQ];
        last_state_count[v] = count;
        state_inside[v]     = count[14];
        state_unused[v]     = count & 511;
        if (stamp_q[v].size() == 0) fail($sformatf("STATE entry for VOQ %0d with no FREEZE", v));
        else if (((count >> 9) & 31) != stamp_q[v][0])
          fail($sformatf("STATE entry for VOQ %0d stamped %0d, its FREEZE %0d", v,
                         (count >> 9) & 31, stamp_q[v][0]));
        if (stamp_q[v].size() != 0) void'(stamp_q[v].pop_front());
      end
      default: fail("unexpected entry type out");
    endcase
  endtask

  // A read must name an unsent packet's first slot. A write must link an
  // unsent packet to the packet that follows it in the same VOQ.
  task automatic check_cursor(input cur_op_t op);
    int owner = slot_owner[op.slot];
    int index;
    if (owner < 0 || !slot_first[op.slot]) begin
      if (op.write)
        fail($sformatf("cursor write to slot %0d that is no queued first slot", op.slot));
      if (check_reads)
        fail($sformatf("cursor read of slot %0d that is no queued first slot", op.slot));
      return;
    end
    index = pkt_index(owner, op.slot);
    if (index < 0 || (index == 0 && voq_head_sent[owner] != 0)) begin
      if (op.write || check_reads)
        fail($sformatf("cursor access to a sent packet, slot %0d", op.slot));
      return;
    end
    if (op.write) begin
      if (index + 1 >= voq_pkts[owner].size()) fail("link write with no following packet");
      else if (voq_pkts[owner][index+1] != op.next)
        fail($sformatf("link write %0d -> %0d changes VOQ %0d's list", op.slot, op.next, owner));
    end
  endtask

  // ----------------------------------------------------------------------------
  // Stimulus, one step per cycle at the falling edge
  // ----------------------------------------------------------------------------
  task automatic clear_pulses();
    pkt_valid        = 1'b0;
    flush_done_valid = 1'b0;
    cdq_valid        = 1'b0;
    cur_rsp_valid    = 1'b0;
  endtask

  // Serve due cursor requests in order, one per cycle
  task automatic serve_cursor();
    if (cur_ops.size() > 0 && cur_ops[0].due <= cycle) begin
      cur_op_t op = cur_ops.pop_front();
      if (op.write) begin
        slot_link[op.slot] = op.next;
      end else begin
        cur_rsp_valid = 1'b1;
        cur_rsp_cells = slot_cells[op.slot][7:0];
        cur_rsp_next  = slot_link[op.slot][SW-1:0];
      end
    end
  endtask

  function automatic bit enqueue(input int v, input int cells);
    int first;
    if (free_slots.size() < cells) return 1'b0;
    for (int i = 0; i < cells; i++) begin
      int s = free_slots.pop_front();
      slot_owner[s] = v;
      slot_first[s] = (i == 0);
      if (i == 0) begin
        first         = s;
        slot_cells[s] = cells;
        slot_link[s]  = $urandom % SLOTS;
      end
      voq_cells[v].push_back(s);
    end
    voq_pkts[v].push_back(first);
    voq_total[v] = (voq_total[v] + cells) & 32'h7FFF;
    voq_ends[v].push_back(voq_total[v]);
    pkt_valid = 1'b1;
    pkt_voq   = v;
    pkt_first = first;
    pkt_cells = cells;
    return 1'b1;
  endfunction

  // One cell leaves the VOQ manager and the credit table together
  task automatic dequeue(input int v);
    int s = voq_cells[v].pop_front();
    int first = voq_pkts[v][0];
    voq_head_sent[v]++;
    deq_is_last = 1'b0;
    voq_inside[v] = 1'b1;
    if (voq_head_sent[v] == slot_cells[first]) begin
      void'(voq_pkts[v].pop_front());
      voq_head_sent[v] = 0;
      deq_is_last = 1'b1;
      voq_inside[v] = 1'b0;
    end
    slot_owner[s] = -1;
    slot_first[s] = 1'b0;
    free_slots.push_front(s);
    cdq_valid = 1'b1;
    cdq_voq = v;
    last_pick[v] = cycle;
  endtask

  function automatic bit can_pick(input int v);
    return voq_cells[v].size() > 0 && sched_bal[v] && (cycle - last_pick[v] >= 4)
        && !dest_frozen[v / CLASSES];
  endfunction

  task automatic pick_random();
    int start = $urandom % VOQS;
    for (int i = 0; i < VOQS; i++) begin
      int v = (start + i) % VOQS;
      if (can_pick(v)) begin
        dequeue(v);
        return;
      end
    end
  endtask

  function automatic bit [EW-1:0] entry(input int kind, input int v, input int count,
                                        input int seq, input int epoch = 0);
    bit [EW-1:0] e = '0;
    e[`GSF_CE_TYPE]  = kind[2:0];
    e[`GSF_CE_PEER]  = v / CLASSES;
    e[`GSF_CE_CLASS] = v % CLASSES;
    e[`GSF_CE_COUNT] = count[14:0];
    e[`GSF_CE_SEQ]   = seq[10:0];
    e[`GSF_CE_EPOCH] = epoch[7:0];
    return e;
  endfunction

  // FREEZE entry as the peer controller sends it, with the stamp of its
  // epoch (whether it is 0, and its low four bits) in sequence bits 4:0
  function automatic bit [EW-1:0] freeze_entry(input int peer, input int epoch,
                                               input bit repeated = 1'b0);
    bit [4:0] stamp = {epoch[7:0] != 0, epoch[3:0]};
    return entry(`GSF_ET_FREEZE, peer * CLASSES, repeated ? 1 << (`GSF_CE_REPEAT_BIT - 9) : 0,
                 stamp, epoch);
  endfunction

  task automatic egress_grant(input int chunk);
    int start = $urandom % VOQS;
    for (int i = 0; i < VOQS; i++) begin
      int v = (start + i) % VOQS;
      if (newer(e_demand[v], e_granted[v])) begin
        int g = (e_granted[v] + 1 + ($urandom % chunk)) & 32'h7FFF;
        if (newer(g, e_demand[v])) g = e_demand[v];
        e_granted[v] = g;
        ce_queue.push_back(entry(`GSF_ET_GRANT, v, g, 0));
        return;
      end
    end
  endtask

  task automatic drive_ce();
    if (ce_queue.size() > 0) begin
      ce_in_valid = 1'b1;
      ce_in       = ce_queue[0];
    end else begin
      ce_in_valid = 1'b0;
    end
  endtask

  // Common per-cycle step: responses, entry driver, ready
  task automatic step(input int ready_percent);
    @(negedge clk);
    clear_pulses();
    serve_cursor();
    drive_ce();
    ce_out_ready  = ($urandom % 100) < ready_percent;
    cur_req_ready = ($urandom % 100) < ready_percent;
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) step(100);
  endtask

  // Wait for the credit entry queue and the pipeline to drain
  task automatic settle();
    int guard = 0;
    do begin
      step(100);
      guard++;
    end while ((ce_queue.size() > 0 || ce_waiting.size() > 0 || cur_ops.size() > 0 ||
                cdq_exp.size() > 0) && guard < 2000);
    idle(40);
  endtask

  task automatic grant_to(input int v, input int count);
    e_granted[v] = count;
    ce_queue.push_back(entry(`GSF_ET_GRANT, v, count, 0));
  endtask

  // ----------------------------------------------------------------------------
  // Scenarios
  // ----------------------------------------------------------------------------
  // Two ops on one VOQ k cycles apart (k = 1 to 7) with dequeues of another
  // VOQ in every cycle between, for each pair of grant and dequeue. At k = 3
  // the second op reads the word in the cycle the first one writes it, and
  // the RAM model answers that read with a random word. The VOQ is then
  // drained, so a lost grant or dequeue shows in a dequeue response. A grant
  // enters S0 in the cycle after it is accepted, so it is offered one cycle
  // ahead of its slot, and no dequeue is picked in that slot.
  task automatic pipe_op(input int kind, input int v);
    if (kind == 0) begin
      dequeue(v);
    end else begin
      e_granted[v] = (r_granted[v] + 1) & 32'h7FFF;
      ce_queue.push_back(entry(`GSF_ET_GRANT, v, e_granted[v], 0));
    end
  endtask

  task automatic run_read_during_write();
    int v = 9;
    int w = 22;
    void'(enqueue(v, 165));
    step(100);
    void'(enqueue(w, 165));
    settle();
    for (int gap = 1; gap <= 7; gap++) begin
      for (int pair = 0; pair < 4; pair++) begin
        int first = pair & 1;
        int second = pair >> 1;
        // Cells and balance for the pattern
        if (voq_cells[v].size() < 20) begin
          void'(enqueue(v, 100));
          step(100);
        end
        if (voq_cells[w].size() < 20) void'(enqueue(w, 100));
        grant_to(v, (r_used[v] + 3) & 32'h7FFF);
        grant_to(w, (r_used[w] + 10) & 32'h7FFF);
        settle();
        if (balance_of(r_granted[v], r_used[v]) != 3) fail("pattern setup balance");

        // First op, dequeues of the other VOQ, second op
        for (int c = -1; c <= gap; c++) begin
          @(negedge clk);
          clear_pulses();
          serve_cursor();
          ce_out_ready  = 1'b1;
          cur_req_ready = 1'b1;
          if (first == 1 && c == -1) pipe_op(first, v);
          if (second == 1 && c == gap - 1) pipe_op(second, v);
          if (first == 0 && c == 0) pipe_op(first, v);
          else if (second == 0 && c == gap) pipe_op(second, v);
          else if (c > 0 && c < gap) dequeue(w);
          drive_ce();
        end
        settle();

        // Drain v, every response checked by the monitor
        while (balance_of(r_granted[v], r_used[v]) != 0) begin
          @(negedge clk);
          clear_pulses();
          serve_cursor();
          drive_ce();
          dequeue(v);
          idle(3);
        end
        settle();
        if (sched_bal[v]) fail($sformatf("gap %0d pair %0d: balance left after drain", gap, pair));
      end
    end
  endtask

  // Grant and dequeue on one VOQ in every interleaving over four cycles,
  // with a second VOQ in between where the pattern asks for it.
  task automatic run_interleave();
    int v = 5;
    int w = 6;
    void'(enqueue(v, 160));
    void'(enqueue(w, 160));
    step(100);
    settle();
    grant_to(v, 40);
    grant_to(w, 40);
    settle();
    for (int pattern = 0; pattern < 256; pattern++) begin
      for (int slot = 0; slot < 4; slot++) begin
        int kind = (pattern >> (2 * slot)) & 3;
        @(negedge clk);
        clear_pulses();
        serve_cursor();
        ce_out_ready  = 1'b1;
        cur_req_ready = 1'b1;
        // 0 idle, 1 grant, 2 dequeue, 3 other VOQ dequeue
        if (kind == 1) begin
          if (newer(e_demand[v], e_granted[v])) begin
            e_granted[v] = (e_granted[v] + 1) & 32'h7FFF;
            ce_queue.push_back(entry(`GSF_ET_GRANT, v, e_granted[v], 0));
          end
        end else if (kind == 2) begin
          if (voq_cells[v].size() > 0 && balance_of(r_granted[v], r_used[v]) > 1) dequeue(v);
        end else if (kind == 3) begin
          if (voq_cells[w].size() > 0 && balance_of(r_granted[w], r_used[w]) > 1) dequeue(w);
        end
        drive_ce();
      end
      // Top both VOQs up again now and then
      if (pattern % 16 == 15) begin
        settle();
        if (voq_cells[v].size() < 40) void'(enqueue(v, 100));
        step(100);
        if (voq_cells[w].size() < 40) void'(enqueue(w, 100));
        settle();
        for (int x = 0; x < 2; x++) begin
          int q = x ? w : v;
          if (newer(e_demand[q], e_granted[q])) grant_to(q, e_demand[q]);
        end
        settle();
      end
    end
    settle();
  endtask

  // Cursor rule R-a: a covered packet's first slot is freed and reused as
  // the first slot of another VOQ's uncovered packet, which then gets a link.
  // A new packet on the first VOQ must leave that link alone.
  task automatic run_cursor();
    int v = 9;
    int w = 22;
    int p_first;
    int z_first;
    int d_first;
    check_reads = 1'b1;
    // Cap edge: 196 cells wait for 4 cells of grant
    void'(enqueue(40, 100));
    step(100);
    void'(enqueue(40, 96));
    settle();
    if (last_request[40] != 100) fail($sformatf("cap edge request %0d", last_request[40]));
    grant_to(40, 3);
    settle();
    if (last_request[40] != 100) fail("covered one cell beyond the cap");
    grant_to(40, 4);
    settle();
    if (last_request[40] != 196)
      fail($sformatf("cap edge not covered, request %0d", last_request[40]));
    // A packet lands while the cursor reads the last packet, so the read
    // returns no link and the link comes from the packet event instead
    void'(enqueue(41, 150));
    step(100);
    void'(enqueue(41, 100));
    step(100);
    void'(enqueue(41, 20));
    settle();
    if (last_request[41] != 150) fail("read race setup");
    grant_to(41, 150);
    while (ce_queue.size() > 0 || ce_waiting.size() > 0) step(100);
    step(100);
    void'(enqueue(41, 10));
    settle();
    if (last_request[41] != 280) fail($sformatf("read race walk stopped at %0d", last_request[41]));
    void'(enqueue(v, 165));
    p_first = voq_pkts[v][0];
    step(100);
    void'(enqueue(w, 100));
    settle();
    if (last_request[v] != 165) fail("P not requested whole");
    if (last_request[w] != 100) fail("W head packet not requested");
    grant_to(v, 8);
    settle();
    @(negedge clk);
    clear_pulses();
    dequeue(v);
    settle();
    void'(enqueue(w, 165));
    if (voq_pkts[w][1] != p_first) fail("testbench did not reuse the slot");
    settle();
    if (last_request[w] != 100) fail("W covered beyond the cap");
    void'(enqueue(w, 4));
    z_first = voq_pkts[w][2];
    settle();
    if (slot_link[p_first] != z_first) fail("W link not written");
    void'(enqueue(v, 30));
    settle();
    if (slot_link[p_first] != z_first) fail("W list changed by V's packet");
    if (last_request[v] != 195) fail($sformatf("R request %0d", last_request[v]));
    void'(enqueue(v, 50));
    d_first = voq_pkts[v][2];
    settle();
    if (last_request[v] != 195) fail("packet beyond the cap covered");
    void'(enqueue(v, 20));
    settle();
    if (slot_link[d_first] != voq_pkts[v][3]) fail("link into the last uncovered packet missing");
    grant_to(v, 60);
    settle();
    if (last_request[v] != 245)
      fail($sformatf("third packet not covered, request %0d", last_request[v]));
    grant_to(v, 80);
    settle();
    if (last_request[v] != 265)
      fail($sformatf("fourth packet not covered, request %0d", last_request[v]));
    grant_to(w, 200);
    settle();
    if (last_request[w] != 269) fail($sformatf("W walk stopped at %0d", last_request[w]));
    if (slot_link[p_first] != z_first) fail("W list changed");
  endtask

  // Random traffic with every rate on, checked against the models
  task automatic run_random(input int cycles, input int ready_percent);
    for (int i = 0; i < cycles; i++) begin
      step(ready_percent);
      if (($urandom % 100) < 12) begin
        int v = $urandom % 24;
        int cells = ($urandom % 4 == 0) ? 2 + ($urandom % 164) : 2 + ($urandom % 12);
        if (voq_cells[v].size() < 400) void'(enqueue(v, cells));
      end
      if (($urandom % 100) < 15 && ce_queue.size() < 4) egress_grant(($urandom % 2) ? 8 : 64);
      if (($urandom % 100) < 50) pick_random();
    end
    // Drain: grant everything asked and send every cell
    for (int i = 0; i < 60000; i++) begin
      bit busy = 1'b0;
      step(ready_percent);
      if (ce_queue.size() < 4) egress_grant(64);
      pick_random();
      for (int v = 0; v < VOQS; v++) if (voq_cells[v].size() > 0) busy = 1'b1;
      if (!busy && ce_queue.size() == 0 && ce_waiting.size() == 0 && cdq_exp.size() == 0) break;
    end
    settle();
    for (int v = 0; v < VOQS; v++) begin
      if (voq_cells[v].size() != 0)
        fail($sformatf("VOQ %0d kept %0d cells", v, voq_cells[v].size()));
      if (voq_total[v] != 0 && last_request[v] != voq_total[v])
        fail($sformatf("VOQ %0d demand %0d, queued %0d", v, last_request[v], voq_total[v]));
      if (r_used[v] != voq_total[v]) fail("used count differs");
    end
  endtask

  // Refresh resends an unanswered request
  task automatic run_refresh();
    int v = 13;
    cfg_refresh_time = 16'd600;
    void'(enqueue(v, 20));
    settle();
    if (requests_seen[v] != 1) fail("first request missing");
    idle(2 * 600 + 4 * VOQS * 4);
    if (requests_seen[v] < 2) fail("request not refreshed");
    if (last_request[v] != 20) fail("refreshed request count changed");
    grant_to(v, 20);
    settle();
    requests_seen[v] = 0;
    idle(2 * 600 + 4 * VOQS * 4);
    if (requests_seen[v] != 0) fail("request refreshed after full grant");
  endtask

  // Flush of a VOQ inside a packet: the VOQ manager reports it once the
  // packet has left, and the flushed demand is given up with Gv raised to Dv
  task automatic run_flush();
    int v = 17;
    void'(enqueue(v, 60));
    step(100);
    void'(enqueue(v, 50));
    settle();
    if (last_request[v] != 110) fail("demand before flush");
    grant_to(v, 30);
    settle();
    for (int i = 0; i < 10; i++) begin
      @(negedge clk);
      clear_pulses();
      dequeue(v);
      idle(3);
    end
    settle();
    if (!voq_inside[v]) fail("testbench not inside a packet");
    // The started packet is granted and sent to its end, with 20 cells of
    // balance left over when the flush takes effect
    grant_to(v, 80);
    settle();
    for (int i = 0; i < 50; i++) begin
      @(negedge clk);
      clear_pulses();
      dequeue(v);
      idle(3);
    end
    settle();
    if (voq_inside[v]) fail("testbench still inside a packet");
    // Flush of the second packet, 50 cells covered and unsent
    while (voq_cells[v].size() > 0) begin
      int s = voq_cells[v].pop_front();
      slot_owner[s] = -1;
      slot_first[s] = 1'b0;
      free_slots.push_front(s);
    end
    voq_pkts[v].delete();
    voq_head_sent[v] = 0;
    @(negedge clk);
    clear_pulses();
    flush_done_valid = 1'b1;
    flush_done_voq   = v;
    flush_done_cells = 16'd50;
    settle();
    // Return entry: used count 110, given up 50
    if (returns_seen[v] != 1 || last_return[v] != 110)
      fail($sformatf("flush return %0d used %0d", returns_seen[v], last_return[v]));
    if (last_return_given[v] != 50) fail("flush return given-up count");
    if (bal_clr_seen[v] != 1) fail("balance not cleared at flush");
    r_used[v] = 110;
    r_granted[v] = 110;
    // A grant below the new Gv adds nothing, is counted late and is answered
    // with the return and the request
    requests_seen[v] = 0;
    grant_to(v, 90);
    settle();
    if (late_seen != 1) fail($sformatf("late grants counted %0d", late_seen));
    if (returns_seen[v] != 2 || last_return[v] != 110)
      fail("late grant not answered with the return");
    if (requests_seen[v] != 1 || last_request[v] != 110)
      fail("late grant not answered with the request");
    // A grant equal to Gv adds nothing and is not late
    grant_to(v, 110);
    settle();
    if (late_seen != 1) fail("grant at Gv counted late");
    if (returns_seen[v] != 3) fail("grant at Gv not answered");
    // A new packet is covered from the flushed demand and granted normally
    void'(enqueue(v, 40));
    settle();
    if (last_request[v] != 150) fail($sformatf("request after flush %0d", last_request[v]));
    grant_to(v, 150);
    settle();
    for (int i = 0; i < 40; i++) begin
      @(negedge clk);
      clear_pulses();
      dequeue(v);
      idle(3);
    end
    settle();
    if (voq_cells[v].size() != 0) fail("cells left after flush");
  endtask

  // A packet queued just after a flush took effect, and one pick of the VOQ
  // tried k cycles after flush_done while the balance bit allows it. A pick
  // that gets through must reach the table ahead of the flush and use the
  // balance left before it.
  task automatic run_flush_pick();
    for (int k = 1; k <= 7; k++) begin
      int v = 32 + k;
      bit picked = 1'b0;
      void'(enqueue(v, 20));
      step(100);
      void'(enqueue(v, 20));
      settle();
      if (last_request[v] != 40) fail("demand before flush");
      grant_to(v, 30);
      settle();
      for (int i = 0; i < 20; i++) begin
        @(negedge clk);
        clear_pulses();
        dequeue(v);
        idle(3);
      end
      settle();
      if (!sched_bal[v] || voq_inside[v]) fail("flush setup");

      // Flush of the second packet, then a new packet and the pick
      while (voq_cells[v].size() > 0) begin
        int s = voq_cells[v].pop_front();
        slot_owner[s] = -1;
        slot_first[s] = 1'b0;
        free_slots.push_front(s);
      end
      voq_pkts[v].delete();
      voq_head_sent[v] = 0;
      @(negedge clk);
      clear_pulses();
      flush_done_valid = 1'b1;
      flush_done_voq   = v;
      flush_done_cells = 16'd20;
      for (int c = 1; c <= 8; c++) begin
        step(100);
        if (c == 1) void'(enqueue(v, 5));
        if (c == k && can_pick(v)) begin
          dequeue(v);
          picked = 1'b1;
        end
      end
      settle();
      if (returns_seen[v] != 1 || last_return[v] != 40)
        fail($sformatf("k %0d: flush return %0d used %0d", k, returns_seen[v], last_return[v]));
      if (last_return_given[v] != 20 - picked)
        fail($sformatf("k %0d: %0d cells given up, picked %0d", k, last_return_given[v], picked));
      if (sched_bal[v]) fail($sformatf("k %0d: balance bit left after flush", k));
      if (trace_on) $display("%0d flush pick k %0d picked %0d", cycle, k, picked);
      r_used[v] = 40;
      r_granted[v] = 40;

      // The new packet is requested and sent against a new grant
      if (last_request[v] != 45) fail($sformatf("k %0d: request %0d", k, last_request[v]));
      grant_to(v, 45);
      settle();
      while (voq_cells[v].size() > 0) begin
        @(negedge clk);
        clear_pulses();
        dequeue(v);
        idle(3);
      end
      settle();
    end
  endtask

  // With refresh off, the scan passes after reset resend nothing
  task automatic run_first_pass();
    int v = 11;
    void'(enqueue(v, 12));
    settle();
    if (requests_seen[v] != 1 || last_request[v] != 12) fail("first request missing");
    idle(3 * 4 * VOQS);
    if (requests_seen[v] != 1)
      fail($sformatf("%0d requests with refresh off", requests_seen[v]));
  endtask

  // A lost return with no grant pending is repeated by the refresh timer
  task automatic run_refresh_return();
    int v = 21;
    cfg_refresh_time = 16'd600;
    void'(enqueue(v, 24));
    settle();
    if (last_request[v] != 24) fail("request before flush");
    // Flush at a packet boundary, no cell sent and no grant pending
    while (voq_cells[v].size() > 0) begin
      int s = voq_cells[v].pop_front();
      slot_owner[s] = -1;
      slot_first[s] = 1'b0;
      free_slots.push_front(s);
    end
    voq_pkts[v].delete();
    @(negedge clk);
    clear_pulses();
    flush_done_valid = 1'b1;
    flush_done_voq   = v;
    flush_done_cells = 16'd24;
    settle();
    if (returns_seen[v] != 1 || last_return[v] != 24 || last_return_given[v] != 24)
      fail("flush return missing");
    r_used[v] = 24;
    r_granted[v] = 24;
    // That return is taken as lost: the refresh must send it again, and no
    // request, because Dv is no longer newer than Gv
    requests_seen[v] = 0;
    idle(2 * 600 + 4 * VOQS * 4);
    if (returns_seen[v] < 2) fail("return not refreshed");
    if (last_return[v] != 24 || last_return_given[v] != 24) fail("refreshed return changed");
    if (requests_seen[v] != 0) fail("request refreshed with Dv equal to Gv");
  endtask

  // FREEZE, STATE and DONE toward one peer while dequeues are in flight
  task automatic run_resync();
    int peer = 3;
    int v0 = peer * CLASSES;
    for (int c = 0; c < CLASSES; c++) begin
      void'(enqueue(v0 + c, 30 + c));
      step(100);
    end
    settle();
    for (int c = 0; c < CLASSES; c++) grant_to(v0 + c, 20);
    settle();
    // The last class stays at a packet boundary
    for (int c = 0; c < CLASSES - 1; c++) begin
      @(negedge clk);
      clear_pulses();
      dequeue(v0 + c);
      idle(4);
    end
    settle();
    // FREEZE accepted in the same cycle as a dequeue of the peer
    @(negedge clk);
    clear_pulses();
    ce_queue.push_back(freeze_entry(peer, 37));
    drive_ce();
    dequeue(v0 + 1);
    step(100);
    if (dest_frozen[peer]) fail("dest_frozen set before the FREEZE left the input buffer");
    step(100);
    if (!dest_frozen[peer]) fail("dest_frozen not set");
    for (int c = 0; c < CLASSES; c++) r_frozen[v0+c] = 1'b1;
    settle();
    for (int c = 0; c < CLASSES; c++) begin
      int v = v0 + c;
      if (states_seen[v] != 1) fail("STATE missing");
      if (last_state_seq[v] != r_fseq[v])
        fail($sformatf("STATE seq %0d expected %0d", last_state_seq[v], r_fseq[v]));
      if (state_inside[v] != voq_inside[v])
        fail($sformatf("STATE inside bit %0d for class %0d", state_inside[v], c));
      if (state_unused[v] != ((last_request[v] - r_used[v]) & 32'h7FFF))
        fail($sformatf(
             "STATE unused demand %0d, expected %0d", state_unused[v], last_request[v] - r_used[v]));
      if (bal_clr_seen[v] != 1) fail("balance not cleared at freeze");
    end
    // Grants during the freeze are ignored
    grant_to(v0, 25);
    settle();
    // DONE per class restarts sequence and counts
    for (int c = 0; c < CLASSES; c++) begin
      int v = v0 + c;
      r_frozen[v]      = 1'b0;
      r_fseq[v]        = 100 + c;
      r_granted[v]     = 0;
      r_used[v]        = 0;
      e_demand[v]      = 0;
      e_granted[v]     = 0;
      requests_seen[v] = 0;
      ce_queue.push_back(entry(`GSF_ET_DONE, v, 0, 100 + c));
    end
    settle();
    if (dest_frozen[peer]) fail("peer not thawed");
    for (int c = 0; c < CLASSES; c++) begin
      int v = v0 + c;
      if (requests_seen[v] != 1 || last_request[v] != voq_cells[v].size())
        fail($sformatf("request after DONE %0d, cells %0d", last_request[v], voq_cells[v].size()));
      grant_to(v, last_request[v]);
    end
    settle();
    for (int i = 0; i < 400; i++) begin
      step(100);
      pick_random();
    end
    settle();
    for (int c = 0; c < CLASSES; c++) begin
      if (voq_cells[v0+c].size() != 0) fail("cells left after resync");
    end
  endtask

  // Two data bits of a count word flipped while its VOQ holds balance and is
  // inside a packet. The table must take no credit from the word, ask its
  // peer for a resync, and report the true demand not yet used and inside
  // bit in STATE, so that every cell leaves after DONE.
  task automatic run_ded();
    int peer = 3;
    int v0 = peer * CLASSES;
    int v = v0 + 1;
    int unused;
    int fseq_before;
    int waited;
    void'(enqueue(v, 20));
    step(100);
    void'(enqueue(v, 30));
    settle();
    if (last_request[v] != 50) fail($sformatf("request %0d before the error", last_request[v]));
    grant_to(v, 20);
    settle();
    for (int i = 0; i < 5; i++) begin
      @(negedge clk);
      clear_pulses();
      dequeue(v);
      idle(4);
    end
    settle();
    if (!sched_bal[v] || !voq_inside[v]) fail("setup: no balance or not inside a packet");
    unused = (last_request[v] - r_used[v]) & 32'h7FFF;
    fseq_before = r_fseq[v];

    // Demand bits 1 and 4 of the word, so the word reads 32 instead of 50
    @(negedge clk);
    u_dut.u_cnt_ram.u_core.u_copy0.u_model.flip_bit(v, 1);
    u_dut.u_cnt_ram.u_core.u_copy0.u_model.flip_bit(v, 4);
    r_frozen[v] = 1'b1;
    bal_clr_seen[v] = 0;

    // A packet queued after the error reads the word
    void'(enqueue(v, 10));
    waited = 0;
    while (resync_seen == 0 && waited < 40) begin
      step(100);
      waited++;
    end
    if (resync_seen != 1 || resync_peer_seen != peer)
      fail($sformatf("resync request %0d times for peer %0d", resync_seen, resync_peer_seen));
    if (bal_clr_seen[v] != 1) fail("balance of the lost word not cleared");
    if (dest_frozen[peer]) fail("dest_frozen set by the error alone");
    r_granted[v] = r_used[v];

    // Grants before the freeze add nothing, and nothing is dequeued
    grant_to(v, 40);
    settle();
    for (int i = 0; i < 100; i++) begin
      step(100);
      pick_random();
    end
    settle();
    if (sched_bal[v]) fail("balance raised on the lost word");
    if (voq_cells[v].size() != 55) fail($sformatf("%0d cells queued", voq_cells[v].size()));

    // Resync as the peer runs it
    ce_queue.push_back(freeze_entry(peer, 200));
    settle();
    for (int c = 0; c < CLASSES; c++) r_frozen[v0+c] = 1'b1;
    if (states_seen[v] != 1) fail("STATE missing");
    if (state_unused[v] != unused)
      fail($sformatf("STATE unused demand %0d, expected %0d", state_unused[v], unused));
    if (state_inside[v] != 1) fail("STATE inside bit clear");
    if (last_state_seq[v] != fseq_before)
      fail($sformatf("STATE seq %0d expected %0d", last_state_seq[v], fseq_before));
    for (int c = 0; c < CLASSES; c++) begin
      int w = v0 + c;
      r_frozen[w]      = 1'b0;
      r_fseq[w]        = 200 + c;
      r_granted[w]     = 0;
      r_used[w]        = 0;
      e_demand[w]      = 0;
      e_granted[w]     = 0;
      requests_seen[w] = 0;
      ce_queue.push_back(entry(`GSF_ET_DONE, w, 0, 200 + c));
    end
    settle();
    if (requests_seen[v] != 1 || last_request[v] != voq_cells[v].size())
      fail($sformatf("request after DONE %0d, cells %0d", last_request[v], voq_cells[v].size()));
    grant_to(v, last_request[v]);
    settle();
    for (int i = 0; i < 600; i++) begin
      step(100);
      pick_random();
    end
    settle();
    if (voq_cells[v].size() != 0) fail($sformatf("%0d cells left after resync", voq_cells[v].size()));
    if (resync_seen != 1) fail("resync requested again");
  endtask

  // A FREEZE right behind a DONE of the same peer: the DONE's thaw reaches
  // dest_frozen after the FREEZE was taken, and must not clear it
  task automatic run_done_freeze();
    int peer = 5;
    int v0 = peer * CLASSES;
    ce_queue.push_back(freeze_entry(peer, 17));
    settle();
    if (!dest_frozen[peer]) fail("first freeze not taken");
    if (states_seen[v0] != 1) fail("first STATE missing");

    // Done for every class with the next freeze right behind it
    for (int c = 0; c < CLASSES; c++) begin
      r_fseq[v0+c] = 10 + c;
      ce_queue.push_back(entry(`GSF_ET_DONE, v0 + c, 0, 10 + c, 17));
    end
    ce_queue.push_back(freeze_entry(peer, 18));
    settle();
    if (!dest_frozen[peer]) fail("FREEZE behind a DONE cleared by the DONE's thaw");
    for (int c = 0; c < CLASSES; c++) begin
      if (states_seen[v0+c] != 2) fail($sformatf("second STATE missing for class %0d", c));
      if (last_state_seq[v0+c] != 10 + c) fail("second STATE sequence");
    end

    // The second resync ends normally
    for (int c = 0; c < CLASSES; c++) begin
      ce_queue.push_back(entry(`GSF_ET_DONE, v0 + c, 0, 20 + c));
    end
    settle();
    if (dest_frozen[peer]) fail("peer not thawed after the second DONE");
  endtask

  // A FREEZE that repeats the state cell after a DONE cell that thawed
  // classes 0 and 1 only: those keep running with their sequences, every
  // class answers with a state entry, and a later done entry for a running
  // class is ignored
  task automatic run_repeat_freeze();
    int peer = 6;
    int v0 = peer * CLASSES;
    ce_queue.push_back(freeze_entry(peer, 0));
    settle();
    if (!dest_frozen[peer]) fail("first freeze not taken");
    for (int c = 0; c < 2; c++) begin
      r_fseq[v0+c] = 40 + c;
      ce_queue.push_back(entry(`GSF_ET_DONE, v0 + c, 0, 40 + c, 9));
    end
    settle();
    if (dest_frozen[peer]) fail("peer not thawed by the done entries of classes 0 and 1");
    // The done cell moved the relation from freeze epoch 0 to 9
    ce_queue.push_back(freeze_entry(peer, 9, 1'b1));
    settle();
    if (dest_frozen[peer]) fail("repeat FREEZE froze the peer again");
    for (int c = 0; c < CLASSES; c++)
      if (states_seen[v0+c] != 2) fail($sformatf("repeat STATE missing for class %0d", c));
    for (int c = 0; c < 2; c++)
      if (last_state_seq[v0+c] != 40 + c) fail("repeat STATE sequence of a running class");
    // A repeated DONE reaches the running class 0 and the frozen class 2
    r_fseq[v0+2] = 52;
    ce_queue.push_back(entry(`GSF_ET_DONE, v0, 0, 50));
    ce_queue.push_back(entry(`GSF_ET_DONE, v0 + 2, 0, 52));
    settle();
    ce_queue.push_back(freeze_entry(peer, 9, 1'b1));
    settle();
    if (last_state_seq[v0] != 40) fail("done entry taken by a class already running");
    if (last_state_seq[v0+2] != 52) fail("done entry of a frozen class not taken");
  endtask

  // FREEZE entries for three peers back to back, each read stamped with its
  // own epoch while the one ahead is still being read, then repeats for two
  // of them
  task automatic run_freeze_peers();
    int peers[3] = '{2, 7, 11};
    int epochs[3] = '{1, 51, 255};
    for (int k = 0; k < 3; k++) begin
      void'(enqueue(peers[k] * CLASSES + k, 10 + k));
      step(100);
    end
    settle();
    for (int k = 0; k < 3; k++) ce_queue.push_back(freeze_entry(peers[k], epochs[k]));
    ce_queue.push_back(freeze_entry(peers[1], epochs[1], 1'b1));
    ce_queue.push_back(freeze_entry(peers[0], epochs[0], 1'b1));
    settle();
    for (int k = 0; k < 3; k++) begin
      if (!dest_frozen[peers[k]]) fail($sformatf("peer %0d not frozen", peers[k]));
      for (int c = 0; c < CLASSES; c++) begin
        int v = peers[k] * CLASSES + c;
        int reads = (k == 2) ? 1 : 2;
        if (states_seen[v] != reads)
          fail($sformatf("%0d STATE entries for VOQ %0d, expected %0d", states_seen[v], v,
                         reads));
        if (stamp_q[v].size() != 0) fail($sformatf("FREEZE for VOQ %0d not answered", v));
        if (c == k && state_unused[v] != 10 + k) fail("STATE unused demand");
      end
    end
  endtask

  // A grant beyond demand leaves balance with no cell, which ages out
  task automatic run_aging();
    int v = 30;
    cfg_age_time = 16'd300;
    void'(enqueue(v, 10));
    settle();
    grant_to(v, 10);
    settle();
    for (int i = 0; i < 10; i++) begin
      @(negedge clk);
      clear_pulses();
      dequeue(v);
      idle(3);
    end
    settle();
    grant_to(v, 14);
    settle();
    idle(300 + 3 * VOQS * 4);
    if (bal_clr_seen[v] != 1) fail("aging did not clear the balance");
    if (returns_seen[v] != 1 || last_return[v] != 14 || last_return_given[v] != 4)
      fail($sformatf("aging return %0d used %0d", returns_seen[v], last_return[v]));
    r_used[v] = 14;
    // The VOQ still works
    void'(enqueue(v, 6));
    settle();
    grant_to(v, 20);
    settle();
    for (int i = 0; i < 6; i++) begin
      @(negedge clk);
      clear_pulses();
      dequeue(v);
      idle(3);
    end
    settle();
  endtask

  // ----------------------------------------------------------------------------
  // Main
  // ----------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "random";
    if (!$value$plusargs("trace=%d", trace_on)) trace_on = 0;
    cycle = 0;
    errors = 0;
    check_reads = 1'b0;
    rst_n = 1'b0;
    cfg_age_time = 16'd0;
    cfg_refresh_time = 16'd0;
    clear_pulses();
    ce_in_valid = 1'b0;
    ce_in = '0;
    ce_out_ready = 1'b1;
    cur_req_ready = 1'b1;
    pkt_voq = '0;
    pkt_first = '0;
    pkt_cells = '0;
    cdq_voq = '0;
    flush_done_voq = '0;
    flush_done_cells = '0;
    cur_rsp_cells = '0;
    cur_rsp_next = '0;
    for (int s = 0; s < SLOTS; s++) begin
      free_slots.push_back(s);
      slot_owner[s] = -1;
      slot_first[s] = 1'b0;
      slot_cells[s] = 0;
      slot_link[s]  = $urandom % SLOTS;
    end
    for (int v = 0; v < VOQS; v++) begin
      voq_head_sent[v] = 0;
      voq_total[v] = 0;
      r_granted[v] = 0;
      r_used[v] = 0;
      r_fseq[v] = 0;
      r_returned[v] = 0;
      r_frozen[v] = 0;
      last_request[v] = 0;
      requests_seen[v] = 0;
      returns_seen[v] = 0;
      states_seen[v] = 0;
      e_demand[v] = 0;
      e_granted[v] = 0;
      sched_bal[v] = 0;
      last_pick[v] = -100;
      bal_clr_seen[v] = 0;
    end
    late_seen = 0;
    resync_seen = 0;
    resync_peer_seen = -1;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    while (!init_done) begin
      @(negedge clk);
      if (!init_done && (cdq_rsp_valid || bal_valid || bal_clr_valid || ce_out_valid || cur_req_valid ||
          ce_in_ready || ev_grant_late || (dest_frozen != '0)))
        fail("output active during initialization");
    end
    if (cycle > 5 + VOQS + 4) fail("initialization too slow");

    case (scenario)
      "interleave": begin
        check_reads = 1'b1;
        run_interleave();
      end
      "cursor":  run_cursor();
      "random": begin
        check_reads = 1'b1;
        run_random(20000, 100);
      end
      "backpressure": begin
        check_reads = 1'b1;
        run_random(20000, 60);
      end
      "refresh": run_refresh();
      "refresh_return": run_refresh_return();
      "first_pass": run_first_pass();
      "flush":   run_flush();
      "flush_pick": run_flush_pick();
      "done_freeze": run_done_freeze();
      "repeat_freeze": run_repeat_freeze();
      "freeze_peers": run_freeze_peers();
      "resync":  run_resync();
      "ded":     run_ded();
      "aging":   run_aging();
      "read_during_write": begin
        check_reads = 1'b1;
        run_read_during_write();
      end
      default:   fail("unknown scenario");
    endcase

    if (ecc_uncorr) fail("uncorrectable ECC error");
    if (errors == 0) $display("TEST PASS tb_credit_tbl_%s", scenario);
    $finish;
  end

endmodule
