// ============================================================================
// gsf_tb_tests_credit.svh
// Directed tests for the credit model counterexamples
// ============================================================================

  // ----------------------------------------------------------------------------
  // Helpers
  // ----------------------------------------------------------------------------
  localparam int CREDIT_SOURCE = 1;
  localparam int CREDIT_DEST = 0;
  localparam int CREDIT_OTHER = 2;
  localparam int ENTRY_RETURN = 3;
  localparam int JUMBO_CELLS = 165;
  localparam int TAIL_BYTES = 1000;
  localparam int TAIL_CELLS = 18;

  function automatic int credit_voq(input int dest, input int class_index);
    return int'(u_env.id_of(dest)) * CLASSES + class_index;
  endfunction

  task automatic credit_send(input int source, input int dest, input int length, output int id);
    id = u_env.u_sb.packets;
    u_env.send(source, dest, 0, length);
  endtask

  task automatic credit_wait_accepted(input int id, input int cycles);
    int waited;
    waited = 0;
    while (u_env.u_sb.packet_state[id] == u_env.u_sb.STATE_QUEUED && waited < cycles) begin
      @(posedge clk);
      waited++;
    end
    if (u_env.u_sb.packet_state[id] == u_env.u_sb.STATE_QUEUED)
      u_env.fail($sformatf("packet %0d not accepted within %0d cycles", id, cycles));
  endtask

  task automatic credit_flush(input int node, input int dest);
    u_env.apb_write(node, u_env.REG_VOQ_SEL, 32'(credit_voq(dest, 0)));
    u_env.apb_write(node, u_env.REG_VOQ_CMD, 32'd4);
    u_env.wait_voq_idle(node);
  endtask

  task automatic credit_occupancy(input int node, input int dest, output int cells);
    logic [31:0] data;
    u_env.apb_write(node, u_env.REG_VOQ_SEL, 32'(credit_voq(dest, 0)));
    u_env.apb_write(node, u_env.REG_VOQ_CMD, 32'd1);
    u_env.wait_voq_idle(node);
    u_env.apb_read(node, u_env.REG_VOQ_OCC, data);
    cells = int'(data[15:0]);
  endtask

  // Polls until the VOQ has sent at least one cell of its head packet
  task automatic credit_wait_started(input int node, input int dest, input int queued,
                                     input int cycles);
    int cells;
    int waited;
    waited = 0;
    do begin
      credit_occupancy(node, dest, cells);
      waited += 16;
    end while (cells >= queued && waited < cycles && !u_env.apb_dead);
    if (cells >= queued)
      u_env.fail($sformatf("node %0d: VOQ still holds %0d cells, no cell sent", node, cells));
  endtask

  task automatic credit_counter(input int node, input int event_index, output int value);
    u_env.read_counter(node, u_env.REG_NODE_CNT + 12'(4 * event_index), value);
  endtask

  task automatic credit_wait_counter(input int node, input int event_index, input int at_least,
                                     input int cycles);
    int value;
    int waited;
    waited = 0;
    do begin
      credit_counter(node, event_index, value);
      u_env.wait_cycles(32);
      waited += 36;
    end while (value < at_least && waited < cycles && !u_env.apb_dead);
    if (value < at_least)
      u_env.fail($sformatf("node %0d: node event %0d counts %0d, expected at least %0d", node,
                           event_index, value, at_least));
  endtask

  // Unreserved space is read first, because it can only fall behind the free count
  task automatic credit_space(input int node, output int unreserved, output int free_slots);
    logic [31:0] data;
    u_env.apb_read(node, u_env.REG_EBUF_UNRESERVED, data);
    unreserved = int'(data[11:0]);
    u_env.apb_read(node, u_env.REG_EBUF_FREE, data);
    free_slots = int'(data[11:0]);
  endtask

  // Waits until both space registers hold still for 1,000 cycles
  task automatic credit_space_settled(input int node, input int cycles, output int unreserved,
                                      output int free_slots);
    int last_unreserved;
    int last_free;
    int waited;
    credit_space(node, unreserved, free_slots);
    waited = 0;
    do begin
      last_unreserved = unreserved;
      last_free = free_slots;
      u_env.wait_cycles(1000);
      waited += 1000;
      credit_space(node, unreserved, free_slots);
    end while ((unreserved != last_unreserved || free_slots != last_free) && waited < cycles);
    if (unreserved > free_slots)
      u_env.fail($sformatf("node %0d: unreserved space %0d above %0d free slots", node,
                           unreserved, free_slots));
  endtask

  task automatic credit_hooks_off();
    u_env.fe_hook_data  = 64'd0;
    u_env.fe_hook_entry = 64'd0;
  endtask

  // A jumbo packet and a short one behind it, the jumbo packet already sending
  task automatic credit_half_sent(output int head_id, output int tail_id);
    credit_send(CREDIT_SOURCE, CREDIT_DEST, 9216, head_id);
    credit_send(CREDIT_SOURCE, CREDIT_DEST, TAIL_BYTES, tail_id);
    credit_wait_accepted(tail_id, 4000);
    credit_wait_started(CREDIT_SOURCE, CREDIT_DEST, JUMBO_CELLS + TAIL_CELLS, 4000);
  endtask

  task automatic credit_follow_up(input int packets);
    for (int index = 0; index < packets; index++)
      u_env.send(CREDIT_SOURCE, CREDIT_DEST, 0, random_range(64, 3000));
  endtask

  // ----------------------------------------------------------------------------
  // C1
  // ----------------------------------------------------------------------------

  // Node 0 holds its output while node 2 fills its buffer, so a jumbo request
  // from node 1 waits unreserved. Node 1 then flushes that VOQ.
  task automatic test_credit_flush_unreserved_return();
    int id;
    int unreserved [3];
    int free_slots [3];
    int value;
    u_env.bring_up_all();
    if (u_env.errors != 0) return;

    u_env.sink_stall[16*CREDIT_DEST+:16] = 16'd1000;
    for (int index = 0; index < 7; index++) u_env.send(CREDIT_OTHER, CREDIT_DEST, 0, 9216);
    u_env.wait_cycles(4000);
    credit_space_settled(CREDIT_DEST, 60000, unreserved[0], free_slots[0]);
    $display("credit: node 0 filled, unreserved %0d, free %0d", unreserved[0], free_slots[0]);
    if (unreserved[0] >= JUMBO_CELLS)
      u_env.fail($sformatf("node 0 kept %0d unreserved cells with its output held",
                           unreserved[0]));
    if (unreserved[0] != free_slots[0])
      u_env.fail($sformatf("node 0 idle with %0d unreserved and %0d free", unreserved[0],
                           free_slots[0]));

    credit_send(CREDIT_SOURCE, CREDIT_DEST, 9216, id);
    credit_wait_accepted(id, 4000);
    u_env.wait_cycles(1500);
    credit_space(CREDIT_DEST, unreserved[1], free_slots[1]);
    if (unreserved[1] != unreserved[0])
      u_env.fail($sformatf("node 1 request changed unreserved space from %0d to %0d",
                           unreserved[0], unreserved[1]));

    credit_flush(CREDIT_SOURCE, CREDIT_DEST);
    u_env.u_sb.mark_flushed(id);
    credit_wait_counter(CREDIT_SOURCE, `GSF_EV_RETURN, 1, 4000);
    u_env.wait_cycles(1500);
    credit_space(CREDIT_DEST, unreserved[2], free_slots[2]);
    $display("credit: after the flush return, unreserved %0d, free %0d", unreserved[2],
             free_slots[2]);
    if (unreserved[2] != unreserved[1] || free_slots[2] != free_slots[1])
      u_env.fail($sformatf(
                 "flush return moved node 0 from %0d unreserved and %0d free to %0d and %0d",
                 unreserved[1],
                 free_slots[1],
                 unreserved[2],
                 free_slots[2]
                 ));
    credit_counter(CREDIT_DEST, `GSF_EV_RESERVE_WAIT, value);
    if (value == 0) u_env.fail("node 0 counted no RESERVE_WAIT");

    // Nothing was reserved for the flushed demand, so no grant for it may reach node 1
    u_env.sink_stall[16*CREDIT_DEST+:16] = 16'd0;
    u_env.drain(600000);
    credit_counter(CREDIT_SOURCE, `GSF_EV_GRANT_LATE, value);
    if (value != 0) u_env.fail($sformatf("node 1 counted %0d late grants after the flush", value));

    credit_follow_up(3);
    u_env.drain(600000);
    end_checks(1'b1);
  endtask

  // ----------------------------------------------------------------------------
  // C2
  // ----------------------------------------------------------------------------

  // Node 1 flushes a VOQ with its jumbo packet half sent, and the fabric blanks
  // the return entry that follows, so only a repeated return can free node 0.
  task automatic test_credit_return_lost();
    int head_id;
    int tail_id;
    int returns;
    int waited;
    u_env.bring_up_all();
    if (u_env.errors != 0) return;

    credit_half_sent(head_id, tail_id);
    u_env.fe_hook_entry = hook_entry_build(HOOK_DROP, u_env.id_of(CREDIT_SOURCE),
                                           u_env.id_of(CREDIT_DEST), 3'd0, 3'(ENTRY_RETURN), 0);
    credit_flush(CREDIT_SOURCE, CREDIT_DEST);
    u_env.u_sb.mark_flushed(tail_id);

    waited = 0;
    while (u_env.hook_entry_hits() == 0 && waited < 100000) begin
      @(posedge clk);
      waited++;
    end
    credit_hooks_off();
    if (u_env.hook_entry_hits() == 0) u_env.fail("no return entry reached the fabric");
    $display("credit: return entry blanked at cycle %0d", u_env.cycle);

    credit_follow_up(3);
    u_env.drain(600000);
    credit_counter(CREDIT_SOURCE, `GSF_EV_RETURN, returns);
    $display("credit: node 1 sent %0d return entries", returns);
    if (returns < 2) u_env.fail($sformatf("node 1 sent %0d return entries, no repeat", returns));
    end_checks(1'b1);
  endtask

  // ----------------------------------------------------------------------------
  // C3
  // ----------------------------------------------------------------------------

  // The last cell of node 1's half-sent jumbo packet is held 600 cycles in the
  // fabric, so the flush return reaches node 0 ahead of it.
  task automatic test_credit_return_overtakes_cell();
    int   head_id;
    int   tail_id;
    int   waited;
    logic overtaken;
    u_env.bring_up_all();
    if (u_env.errors != 0) return;

    credit_half_sent(head_id, tail_id);
    u_env.fe_hook_data = hook_data_build(HOOK_DELAY, u_env.id_of(CREDIT_SOURCE),
                                         u_env.id_of(CREDIT_DEST), 3'd0, 1'b1, 600);
    u_env.fe_hook_entry = hook_entry_build(HOOK_COUNT, u_env.id_of(CREDIT_SOURCE),
                                           u_env.id_of(CREDIT_DEST), 3'd0, 3'(ENTRY_RETURN), 0);
    credit_flush(CREDIT_SOURCE, CREDIT_DEST);
    u_env.u_sb.mark_flushed(tail_id);

    // The return passes while the last cell is still held or not yet sent
    waited = 0;
    while (u_env.hook_entry_hits() == 0 && waited < 100000) begin
      @(posedge clk);
      waited++;
    end
    overtaken = u_env.hook_entry_hits() != 0 &&
        (u_env.hook_held() != 0 || u_env.hook_data_hits() == 0);
    $display("credit: return passed at cycle %0d with %0d cells held", u_env.cycle,
             u_env.hook_held());
    if (!overtaken) u_env.fail("the return did not overtake the last cell");

    waited = 0;
    while ((u_env.hook_data_hits() == 0 || u_env.hook_held() != 0) && waited < 100000) begin
      @(posedge clk);
      waited++;
    end
    credit_hooks_off();

    credit_follow_up(3);
    u_env.drain(600000);
    end_checks(1'b1);
  endtask

  // ----------------------------------------------------------------------------
  // C4
  // ----------------------------------------------------------------------------

  // Every cell of node 1's flow sent after the flush command is held 1,500
  // cycles, so the return reaches node 0 with cells in flight. The loss
  // timeout is raised above that fabric latency.
  task automatic test_credit_return_cell_in_flight();
    int head_id;
    int tail_id;
    int held;
    int unreserved;
    int free_slots;
    int waited;
    u_env.bring_up_all();
    if (u_env.errors != 0) return;
    u_env.apb_write(CREDIT_DEST, u_env.REG_LOSS_TIMEOUT, 32'd4096);

    credit_half_sent(head_id, tail_id);
    u_env.fe_hook_data = hook_data_build(HOOK_DELAY, u_env.id_of(CREDIT_SOURCE),
                                         u_env.id_of(CREDIT_DEST), 3'd0, 1'b0, 1500);
    credit_flush(CREDIT_SOURCE, CREDIT_DEST);
    u_env.u_sb.mark_flushed(tail_id);

    credit_wait_counter(CREDIT_SOURCE, `GSF_EV_RETURN, 1, 100000);
    u_env.wait_cycles(300);
    held = u_env.hook_held();
    credit_space(CREDIT_DEST, unreserved, free_slots);
    $display("credit: return applied with %0d cells held, unreserved %0d, free %0d", held,
             unreserved, free_slots);
    if (held == 0) u_env.fail("no cell held in flight when the return arrived");
    else if (u_env.hook_held() != held) u_env.fail("held cells released while reading the space");
    else if (unreserved != free_slots - held)
      u_env.fail($sformatf("node 0 unreserved %0d with %0d free and %0d cells in flight",
                           unreserved, free_slots, held));

    waited = 0;
    while (u_env.hook_held() != 0 && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    credit_hooks_off();

    credit_follow_up(3);
    u_env.drain(600000);
    end_checks(1'b1);
  endtask

  // ----------------------------------------------------------------------------
  // C8
  // ----------------------------------------------------------------------------

  // Node 1 flushes in the middle of a jumbo packet, queues one packet while the
  // flush is held and more once it has taken effect.
  task automatic test_credit_flush_mid_packet();
    int head_id;
    int tail_id;
    int held_id;
    u_env.bring_up_all();
    if (u_env.errors != 0) return;

    credit_half_sent(head_id, tail_id);
    credit_flush(CREDIT_SOURCE, CREDIT_DEST);
    u_env.u_sb.mark_flushed(tail_id);
    credit_send(CREDIT_SOURCE, CREDIT_DEST, 200, held_id);
    credit_wait_accepted(held_id, 1000);
    u_env.u_sb.mark_flushed(held_id);

    credit_wait_counter(CREDIT_SOURCE, `GSF_EV_RETURN, 1, 100000);
    if (u_env.u_sb.packet_state[head_id] == u_env.u_sb.STATE_OFFERED)
      $display("credit: flush took effect at cycle %0d, jumbo packet still in flight",
               u_env.cycle);
    u_env.send(CREDIT_SOURCE, CREDIT_DEST, 0, 3000);
    u_env.send(CREDIT_SOURCE, CREDIT_DEST, 0, 64);
    credit_follow_up(2);
    u_env.drain(600000);
    end_checks(1'b1);
  endtask

  // ----------------------------------------------------------------------------
  // C10
  // ----------------------------------------------------------------------------

  // Node 1 queues and at once flushes seven jumbo packets for node 0 while the
  // fabric blanks every return entry, so node 0 reserves flushed demand until
  // its buffer is taken. New packets from nodes 1 and 2 follow the repair.
  task automatic test_credit_return_lost_large_demand();
    int id;
    int unreserved;
    int free_slots;
    int returns;
    u_env.bring_up_all();
    if (u_env.errors != 0) return;

    u_env.fe_hook_entry = hook_entry_build(HOOK_DROP, u_env.id_of(CREDIT_SOURCE),
                                           u_env.id_of(CREDIT_DEST), 3'd0, 3'(ENTRY_RETURN), 0);
    for (int round = 0; round < 7; round++) begin
      credit_send(CREDIT_SOURCE, CREDIT_DEST, 9216, id);
      credit_wait_accepted(id, 4000);
      credit_flush(CREDIT_SOURCE, CREDIT_DEST);
      u_env.u_sb.mark_flushed(id);
    end

    credit_space_settled(CREDIT_DEST, 20000, unreserved, free_slots);
    $display("credit: %0d returns blanked, node 0 unreserved %0d, free %0d",
             u_env.hook_entry_hits(), unreserved, free_slots);
    if (u_env.hook_entry_hits() < 7)
      u_env.fail($sformatf("%0d return entries blanked of 7", u_env.hook_entry_hits()));
    if (unreserved >= JUMBO_CELLS)
      u_env.fail($sformatf("node 0 kept %0d unreserved cells with the returns lost", unreserved));

    u_env.send(CREDIT_OTHER, CREDIT_DEST, 0, TAIL_BYTES);
    u_env.wait_cycles(500);
    credit_hooks_off();
    credit_follow_up(3);
    u_env.drain(600000);
    credit_counter(CREDIT_SOURCE, `GSF_EV_RETURN, returns);
    $display("credit: node 1 sent %0d return entries", returns);
    end_checks(1'b1);
  endtask

  // ----------------------------------------------------------------------------
  // Entry counters
  // ----------------------------------------------------------------------------

  // Entries for a peer that is not present never leave, so queued packets and
  // a flush toward it count no request or return. On its own traffic the
  // looped node counts exactly the request entries that reach its links.
  task automatic test_counts_sent();
    int         events[3];
    int         counts_before[3];
    int         counts_after[3];
    int         hits;
    logic [5:0] absent;
    u_env.bring_up_all();
    if (u_env.errors != 0) return;

    events = '{`GSF_EV_REQUEST, `GSF_EV_RETURN, `GSF_EV_GRANT};

    absent = 6'((int'(u_env.id_of(0)) + 1) % u_env.BUILD_NODES);
    for (int k = 0; k < 3; k++) credit_counter(0, events[k], counts_before[k]);
    for (int packet = 0; packet < 5; packet++) u_env.send_to_id(0, absent, 3'd0, 300);
    u_env.wait_cycles(3000);
    u_env.apb_write(0, u_env.REG_VOQ_SEL, 32'(int'(absent) * CLASSES));
    u_env.apb_write(0, u_env.REG_VOQ_CMD, 32'd4);
    u_env.wait_voq_idle(0);
    u_env.wait_cycles(1000);
    for (int k = 0; k < 3; k++) begin
      credit_counter(0, events[k], counts_after[k]);
      if (counts_after[k] != counts_before[k])
        u_env.fail($sformatf("node event %0d moved from %0d to %0d toward a peer not present",
                             events[k], counts_before[k], counts_after[k]));
    end

    u_env.fe_hook_entry = hook_entry_build(HOOK_COUNT, u_env.id_of(0), u_env.id_of(0), 3'd1,
                                           3'(`GSF_ET_REQUEST), 0);
    hits = u_env.hook_entry_hits();
    for (int packet = 0; packet < 4; packet++) u_env.send(0, 0, 1, 1500);
    u_env.drain(200000);
    u_env.wait_cycles(2000);
    hits = u_env.hook_entry_hits() - hits;
    credit_hooks_off();
    credit_counter(0, `GSF_EV_REQUEST, counts_after[0]);
    $display("credit: %0d request entries on the links, REQUEST moved by %0d", hits,
             counts_after[0] - counts_before[0]);
    if (hits == 0) u_env.fail("no request entry reached the links");
    if (counts_after[0] - counts_before[0] != hits)
      u_env.fail($sformatf("REQUEST moved by %0d for %0d request entries sent",
                           counts_after[0] - counts_before[0], hits));
    // The packets for the absent peer were accepted, which the node counter
    // check of end_checks leaves out, so only the scoreboard is checked
    u_env.u_sb.final_check();
  endtask
