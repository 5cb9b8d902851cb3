// ============================================================================
// gsf_tb_tests_recovery.svh
// Shaper rate and corrupt-data recovery tests
// ============================================================================

// Node 0 takes every error, and its RAM models are reached by name
`define GSF_RECOVERY_TOP u_env.g_node[0].u_dut.u_top
`define GSF_RECOVERY_THRESHOLD `GSF_RECOVERY_TOP.u_voq_mgr.u_thr.u_core.u_copy0.u_model
`define GSF_RECOVERY_CREDIT `GSF_RECOVERY_TOP.u_credit_tbl.u_cnt_ram.u_core.u_copy0.u_model

  // ----------------------------------------------------------------------------
  // Shaper at the port rate
  // ----------------------------------------------------------------------------

  // Nodes 1 to 3 keep class 0 to node 0 backlogged with 9-cell packets of
  // 449 bytes, which leave the port in 57 beats, so the output can take more
  // than 1/7 cell per cycle and the shaper alone sets the rate. The port rate
  // is SHAPER_RATE / 65,536 cells per cycle. Cells are counted at the port as
  // whole packets delivered. The tolerance adds the bucket at the window start,
  // one credit of grant granularity at each end, one packet per source for
  // whole-packet counting, and the rate times the latency of test_egress_sched
  // (two CTRL_GAP holds and three fabric crossings within LOSS_TIMEOUT), which
  // bounds how far the window at the port lags the window at the shaper.
  // LOSS_TIMEOUT of node 0 is lowered to 256 cycles, still above any fabric
  // latency of this traffic, to keep that term below 1% of the window.
  localparam int RECOVERY_PORT_RATE   = 32'h0000_2492;
  localparam int RECOVERY_RATE_LENGTH = 449;
  localparam int RECOVERY_RATE_CELLS  = 9;
  localparam int RECOVERY_RATE_DEPTH  = 24;
  localparam int RECOVERY_RATE_LOSS   = 256;
  localparam int RECOVERY_RATE_WARMUP = 8000;
  localparam int RECOVERY_RATE_WINDOW = 150000;

  function automatic int recovery_rate_cells();
    int total;
    total = 0;
    for (int source = 1; source < NODES; source++) total += sched_delivered(source, 0, 0);
    return RECOVERY_RATE_CELLS * total;
  endfunction

  task automatic test_shaper_port_rate();
    int               burst;
    int               loss_timeout;
    int               ctrl_gap;
    int               latency;
    int               begin_cells;
    int               cells;
    real              rate;
    real              expected;
    real              slack;
    logic [NODES-1:0] sources;
    if (NODES < 4) begin
      u_env.fail("shaper_port_rate needs four nodes");
      return;
    end
    if (!$value$plusargs("burst=%d", burst)) burst = 8;
    u_env.bring_up_all();
    if (u_env.errors != 0) return;
    u_env.apb_write(0, SCHED_REG_LOSS_TIMEOUT, 32'(RECOVERY_RATE_LOSS));
    sched_read(0, SCHED_REG_LOSS_TIMEOUT, loss_timeout);
    sched_read(0, SCHED_REG_CTRL_GAP, ctrl_gap);
    latency = 2 * ctrl_gap + 3 * loss_timeout;
    sources = '1;
    sources[0] = 1'b0;

    u_env.apb_write(0, SCHED_REG_SHAPER_BURST, 32'(burst));
    u_env.apb_write(0, SCHED_REG_SHAPER_RATE, 32'(RECOVERY_PORT_RATE));
    fork
      sched_feed(sources, 0, 8'h01, RECOVERY_RATE_DEPTH, RECOVERY_RATE_LENGTH, -1, 0,
                 u_env.cycle + RECOVERY_RATE_WARMUP + RECOVERY_RATE_WINDOW);
      begin
        u_env.wait_cycles(RECOVERY_RATE_WARMUP);
        begin_cells = recovery_rate_cells();
        u_env.wait_cycles(RECOVERY_RATE_WINDOW);
        cells = recovery_rate_cells() - begin_cells;
      end
    join

    rate = real'(RECOVERY_PORT_RATE) / 65536.0;
    expected = rate * real'(RECOVERY_RATE_WINDOW);
    slack = real'(burst + 2 * SCHED_CREDIT_CELLS + (NODES - 1) * RECOVERY_RATE_CELLS) +
        rate * real'(latency);
    $display("shaper_port_rate: burst %0d, %0d cells out in %0d cycles, %0.5f per cycle for %0.5f (%0.2f%%), tolerance %0.1f cells",
             burst, cells, RECOVERY_RATE_WINDOW, real'(cells) / real'(RECOVERY_RATE_WINDOW), rate,
             100.0 * (real'(cells) - expected) / expected, slack);
    if (real'(cells) > expected + slack || real'(cells) < expected - slack)
      u_env.fail($sformatf("egress rate with SHAPER_BURST %0d: %0d cells in %0d cycles, expected %0.1f within %0.1f",
                           burst, cells, RECOVERY_RATE_WINDOW, expected, slack));

    u_env.apb_write(0, SCHED_REG_SHAPER_BURST, 32'(SCHED_BURST_DEFAULT));
    u_env.drain(400000);
    end_checks(1'b1);
  endtask

  // ----------------------------------------------------------------------------
  // Helpers for corrupt data words
  // ----------------------------------------------------------------------------
  task automatic recovery_voq_command(input int voq, input logic [31:0] command,
                                 input logic [31:0] threshold);
    u_env.apb_write(0, u_env.REG_VOQ_SEL, 32'(voq));
    if (command == 32'd2) u_env.apb_write(0, u_env.REG_VOQ_DATA, threshold);
    u_env.apb_write(0, u_env.REG_VOQ_CMD, command);
    u_env.wait_voq_idle(0);
    u_env.wait_cycles(4);
  endtask

  function automatic int recovery_lowest_bit(input logic [511:0] bits);
    for (int index = 0; index < 512; index++) if (bits[index]) return index;
    return -1;
  endfunction

  task automatic recovery_counter(input int node, input int event_index, output int value);
    u_env.read_counter(node, u_env.REG_NODE_CNT + 12'(4 * event_index), value);
  endtask

  task automatic recovery_link_counter(input int node, input int event_index, output int value);
    int count;
    value = 0;
    for (int link = 0; link < LINKS; link++) begin
      u_env.read_counter(node, u_env.REG_LINK_CNT + 12'(64 * link + 4 * event_index), count);
      value += count;
    end
  endtask

  // Node events of the egress that a corrupt word can provoke
  task automatic recovery_show_events(input int node, input string label);
    int value;
    string text;
    text = "";
    for (int event_index = `GSF_EV_DROP_REFUSED; event_index <= `GSF_EV_LOST; event_index++) begin
      if (event_index == `GSF_EV_PKT_OUT) continue;
      recovery_counter(node, event_index, value);
      if (value != 0) text = {text, $sformatf(" event %0d: %0d", event_index, value)};
    end
    recovery_link_counter(node, `GSF_LEV_NO_SLOT, value);
    if (value != 0) text = {text, $sformatf(" NO_SLOT: %0d", value)};
    $display("%0s: node %0d counts%0s", label, node, text == "" ? " nothing" : text);
  endtask

  // ----------------------------------------------------------------------------
  // VOQ threshold word with corrupt data
  // ----------------------------------------------------------------------------

  // Threshold bits 0 and 1 of the VOQ (node 1, class 1) are located in the
  // RAM word by writing thresholds through VOQ_DATA. The threshold is set to 3
  // and both bits are flipped, so the word reads back as 0. Used as read, the
  // threshold refuses every packet of the VOQ at admission and VOQ_DATA reads
  // 0. A threshold write from software then re-encodes the word, and the VOQ
  // carries traffic again with no further ECC_UNCORR count.
  localparam int RECOVERY_THRESHOLD_REFUSED = 4;
  localparam int RECOVERY_THRESHOLD_AGAIN   = 6;

  task automatic test_ded_voq_threshold_data();
    int           dest;
    int           class_index;
    int           voq;
    int           data_width;
    int           position      [2];
    int           first;
    int           refused;
    int           count_before;
    int           count_after;
    logic [511:0] word_zero;
    logic [511:0] difference;
    logic [ 31:0] data;
    dest = NODES > 1 ? 1 : 0;
    class_index = 1;
    u_env.bring_up_all();
    if (u_env.errors != 0) return;
    voq = int'(u_env.id_of(dest)) * CLASSES + class_index;
    data_width = $bits(`GSF_RECOVERY_TOP.u_voq_mgr.u_thr.rdata);

    // Threshold bits in the word
    recovery_voq_command(voq, 32'd2, 32'd0);
    word_zero = 512'(`GSF_RECOVERY_THRESHOLD.mem[voq]);
    for (int bit_index = 0; bit_index < 2; bit_index++) begin
      recovery_voq_command(voq, 32'd2, 32'd1 << bit_index);
      difference = (512'(`GSF_RECOVERY_THRESHOLD.mem[voq]) ^ word_zero) & ((512'd1 << data_width) - 1);
      position[bit_index] = recovery_lowest_bit(difference);
      if ($countones(difference) != 1) begin
        u_env.fail($sformatf("threshold bit %0d of VOQ %0d not found in the word (0x%0h)",
                             bit_index, voq, difference));
        return;
      end
    end
    $display("ded: threshold bits 0 and 1 of VOQ %0d at word bits %0d and %0d of %0d", voq,
             position[0], position[1], data_width);

    recovery_voq_command(voq, 32'd2, 32'd3);
    @(negedge clk);
    `GSF_RECOVERY_THRESHOLD.flip_bit(voq, position[0]);
    `GSF_RECOVERY_THRESHOLD.flip_bit(voq, position[1]);
    $display("ded: cycle %0d: two data bits of the threshold word of VOQ %0d of node 0 hit",
             u_env.cycle, voq);

    // Threshold used as read
    recovery_voq_command(voq, 32'd1, 32'd0);
    u_env.apb_read(0, u_env.REG_VOQ_DATA, data);
    if (data[15:0] != 16'd0)
      u_env.fail($sformatf("VOQ_DATA reads %0d after the error, expected the threshold as read, 0",
                           data[15:0]));
    recovery_counter(0, `GSF_EV_DROP_REFUSED, count_before);
    first = u_env.u_sb.packets;
    u_env.u_sb.refusal_allowed = 1'b1;
    for (int index = 0; index < RECOVERY_THRESHOLD_REFUSED; index++) u_env.send(0, dest, class_index, 500);
    u_env.u_sb.refusal_allowed = 1'b0;
    for (int other = 0; other < CLASSES; other++)
      if (other != class_index) u_env.send(0, dest, other, 500);
    u_env.drain(200000);
    recovery_counter(0, `GSF_EV_DROP_REFUSED, count_after);
    refused = count_after - count_before;
    $display("ded: %0d of %0d packets of the hit VOQ refused", refused, RECOVERY_THRESHOLD_REFUSED);
    if (refused != RECOVERY_THRESHOLD_REFUSED)
      u_env.fail($sformatf("%0d packets refused at a threshold of 0, expected %0d", refused,
                           RECOVERY_THRESHOLD_REFUSED));
    for (int id = first; id < first + RECOVERY_THRESHOLD_REFUSED; id++)
      if (u_env.u_sb.packet_state[id] == DED_STATE_DELIVERED)
        u_env.fail($sformatf("packet %0d delivered through a threshold of 0", id));

    // Software rewrites the threshold
    recovery_voq_command(voq, 32'd2, 32'(u_env.IBUF_CELLS));
    recovery_voq_command(voq, 32'd1, 32'd0);
    u_env.apb_expect(0, u_env.REG_VOQ_DATA, 32'(u_env.IBUF_CELLS), 32'h0000_FFFF);
    u_env.read_counter(0, DED_ECC_UNCORR_CNT + 12'(4 * `GSF_ECC_VOQ), count_before);
    for (int index = 0; index < RECOVERY_THRESHOLD_AGAIN; index++) u_env.send(0, dest, class_index, 500);
    u_env.drain(200000);
    ded_traffic_again();
    u_env.read_counter(0, DED_ECC_UNCORR_CNT + 12'(4 * `GSF_ECC_VOQ), count_after);
    if (count_after != count_before)
      u_env.fail($sformatf("ECC_UNCORR of the VOQ source rose from %0d to %0d after the rewrite",
                           count_before, count_after));

    u_env.u_sb.final_check();
    u_env.check_fabric();
    for (int node = 0; node < NODES; node++) begin
      u_env.check_node_counters(node, node != 0);
      u_env.check_idle_space(node);
      u_env.check_losses(node);
      if (node != 0) u_env.check_clean_interrupts(node);
    end
    ded_expect_counter(0, u_env.REG_NODE_CNT + 12'(4 * `GSF_EV_DROP_REFUSED), "DROP_REFUSED",
                       RECOVERY_THRESHOLD_REFUSED, RECOVERY_THRESHOLD_REFUSED);
    ded_expect_discards(0, 0, 0);
    ded_expect_ecc(0, ded_source(`GSF_ECC_VOQ), '0);
    ded_expect_interrupts(0, 32'(1) << DED_INT_ECC_UNCORR);
  endtask

  // ----------------------------------------------------------------------------
  // Credit count word with corrupt data
  // ----------------------------------------------------------------------------

  // The credit count word of the VOQ (node 1, class 1) is found as the word
  // that one packet on that VOQ alone changes. At idle, the two lowest data
  // bits that the packet changed are flipped. Six packets are then queued on
  // the VOQ beside one packet of every other flow. Node 0 must ask node 1 for
  // a resync of the relation and send the six packets after it, all within
  // RECOVERY_CREDIT_BOUND cycles plus the time every packet of this phase
  // takes at one port. Nothing may be lost anywhere, and the node comes back
  // idle with every slot free and no reset.
  localparam int RECOVERY_CREDIT_PACKETS = 6;
  localparam int RECOVERY_CREDIT_LENGTH = 1000;
  localparam logic [11:0] RECOVERY_REG_RESYNC_TIMER = 12'h0CC;

  task automatic test_ded_credit_data();
    int           dest;
    int           class_index;
    int           voq;
    int           data_width;
    int           depth;
    int           address;
    int           changed;
    int           position      [2];
    int           hit_first;
    int           hit_last;
    int           other_first;
    int           other_last;
    int           missing;
    int           cells;
    int           loss_timeout;
    int           resync_timer;
    int           port_cycles;
    int           bound;
    int           waited;
    int           resync_before [NODES];
    int           resync_after;
    longint       start;
    logic [511:0] snapshot        [];
    logic [511:0] difference;
    logic [ 31:0] status;
    dest = NODES > 1 ? 1 : 0;
    class_index = 1;
    u_env.bring_up_all();
    if (u_env.errors != 0) return;
    voq = int'(u_env.id_of(dest)) * CLASSES + class_index;
    data_width = $bits(`GSF_RECOVERY_TOP.u_credit_tbl.u_cnt_ram.rdata);
    depth = $size(`GSF_RECOVERY_CREDIT.mem);
    u_env.apb_read(0, u_env.REG_LOSS_TIMEOUT, status);
    loss_timeout = int'(status[15:0]);
    u_env.apb_read(0, RECOVERY_REG_RESYNC_TIMER, status);
    resync_timer = int'(status[15:0]);

    // Word of the VOQ
    snapshot = new[depth];
    for (int index = 0; index < depth; index++) snapshot[index] = 512'(`GSF_RECOVERY_CREDIT.mem[index]);
    u_env.send(0, dest, class_index, RECOVERY_CREDIT_LENGTH);
    u_env.drain(100000);
    address = -1;
    changed = 0;
    for (int index = 0; index < depth; index++) begin
      if (((512'(`GSF_RECOVERY_CREDIT.mem[index]) ^ snapshot[index]) &
           ((512'd1 << data_width) - 1)) != '0) begin
        changed++;
        if (address < 0 || index == voq) address = index;
      end
    end
    if (address < 0) begin
      u_env.fail($sformatf("no credit count word changed by a packet on VOQ %0d", voq));
      return;
    end
    difference = (512'(`GSF_RECOVERY_CREDIT.mem[address]) ^ snapshot[address]) &
        ((512'd1 << data_width) - 1);
    position[0] = recovery_lowest_bit(difference);
    difference[position[0]] = 1'b0;
    position[1] = recovery_lowest_bit(difference);
    if (position[1] < 0) position[1] = position[0] == 0 ? 1 : 0;
    for (int node = 0; node < NODES; node++)
      recovery_counter(node, `GSF_EV_RESYNC, resync_before[node]);
    @(negedge clk);
    `GSF_RECOVERY_CREDIT.flip_bit(address, position[0]);
    `GSF_RECOVERY_CREDIT.flip_bit(address, position[1]);
    $display("ded: cycle %0d: data bits %0d and %0d of credit count word %0d of node 0 hit (VOQ %0d, %0d words changed by its packet)",
             u_env.cycle, position[0], position[1], address, voq, changed);

    // Traffic on the hit VOQ and on every other flow
    start = u_env.cycle;
    hit_first = u_env.u_sb.packets;
    for (int index = 0; index < RECOVERY_CREDIT_PACKETS; index++)
      u_env.send(0, dest, class_index, RECOVERY_CREDIT_LENGTH);
    hit_last = u_env.u_sb.packets;
    other_first = u_env.u_sb.packets;
    for (int node = 0; node < NODES; node++) begin
      for (int other = 0; other < CLASSES; other++) begin
        if (node == 0 && other == class_index) continue;
        u_env.send(node, random_range(0, NODES - 1), other, random_range(64, 3000));
      end
    end
    other_last = u_env.u_sb.packets;

    // Bound: the resync path of the specification, plus every byte of this
    // phase once through one 8-byte port
    port_cycles = 0;
    for (int id = hit_first; id < other_last; id++)
      port_cycles += (u_env.u_sb.packet_length[id] + 7) / 8;
    bound = 8 * loss_timeout + resync_timer + port_cycles;
    waited = 0;
    do begin
      ded_rq_missing(hit_first, hit_last, missing, cells);
      if (missing == 0) break;
      u_env.wait_cycles(16);
      waited += 16;
    end while (waited < 4 * bound);
    $display("ded: hit VOQ: last packet delivered %0d cycles after it was offered, bound %0d (LOSS_TIMEOUT %0d, RESYNC_TIMER %0d, port %0d)",
             u_env.cycle - start, bound, loss_timeout, resync_timer, port_cycles);
    if (missing != 0)
      u_env.fail($sformatf("hit VOQ: %0d of %0d packets not delivered after %0d cycles", missing,
                           hit_last - hit_first, waited));
    else if (u_env.cycle - start > bound)
      u_env.fail($sformatf("hit VOQ: delivered after %0d cycles, bound %0d", u_env.cycle - start,
                           bound));
    u_env.drain(300000);

    // Idle state of node 0
    ded_rq_missing(other_first, other_last, missing, cells);
    if (missing != 0)
      u_env.fail($sformatf("other flows: %0d of %0d packets not delivered", missing,
                           other_last - other_first));
    recovery_voq_command(voq, 32'd1, 32'd0);
    u_env.apb_read(0, u_env.REG_VOQ_OCC, status);
    if (status[15:0] != 16'd0)
      u_env.fail($sformatf("VOQ %0d of node 0 holds %0d cells at idle", voq, status[15:0]));
    u_env.check_idle_space(0);

    // One resync, of the hit relation, owned by its destination
    for (int node = 0; node < NODES; node++) begin
      recovery_counter(node, `GSF_EV_RESYNC, resync_after);
      $display("ded: node %0d RESYNC %0d after the hit", node, resync_after - resync_before[node]);
      if (resync_after - resync_before[node] != (node == dest ? 1 : 0))
        u_env.fail($sformatf("node %0d counted %0d resyncs after the hit", node,
                             resync_after - resync_before[node]));
    end
    ded_expect_ecc(0, ded_source(`GSF_ECC_CREDIT), '0);
    ded_expect_interrupts(0, 32'(1) << DED_INT_ECC_UNCORR);

    // Every flow again
    ded_traffic_again();
    ded_end_checks(1'b1);
  endtask

  // ----------------------------------------------------------------------------
  // Egress buffer payload with corrupt data at the output read
  // ----------------------------------------------------------------------------

  // As top_ded_ebuf_output, but two data bits of the half are flipped after
  // the CRC pass read. The output read finds the error and sends the beat as
  // read, so the first packet comes out once with exactly those two payload
  // bits in error and counts in PKT_OUT. ECC_UNCORR counts exactly once, no
  // drop, discard or loss counts anywhere, the two packets behind it are
  // intact and every slot is free at idle.
  task automatic test_ded_ebuf_output_data();
    int     source;
    int     class_index;
    int     ids           [3];
    int     flow_sequence;
    int     slot;
    int     address;
    int     bank;
    int     halves;
    int     waited;
    int     reads;
    longint placed;
    source = NODES > 1 ? 1 : 0;
    class_index = 1 % CLASSES;
    u_env.bring_up_all();
    if (u_env.errors != 0) return;
    set_skew(0, 64 / (LINKS - 1) + 1);
    u_env.apb_write(0, u_env.REG_INT_ENABLE, 32'(1) << DED_INT_ECC_UNCORR);
    u_env.sink_stall[15:0] = 16'd1000;

    for (int index = 0; index < 3; index++) begin
      ids[index] = u_env.u_sb.packets;
      u_env.send(source, 0, class_index, DED_EBUF_LENGTH);
    end

    // Middle cell of the first packet with both halves just written
    bank = -1;
    waited = 0;
    while (bank < 0 && waited < 100000) begin
      @(negedge clk);
      waited++;
      ded_ebuf_handoff(source, class_index, slot, flow_sequence);
      if (slot < 0) continue;
      address = slot / 2;
      halves = 0;
      for (int half = 0; half < 2; half++) begin
        if (ded_ebuf_written[2*(slot%2)+half][address] >= u_env.cycle - DED_EBUF_WINDOW)
          halves++;
      end
      if (halves == 2) bank = 2 * (slot % 2);
    end
    if (bank < 0) begin
      u_env.fail("no middle cell of the first packet found with its two halves");
      return;
    end

    // CRC pass read, then the error
    ded_ebuf_wait_reads(bank, address, 1, DED_OUT_WAIT, reads);
    if (reads != 1) begin
      u_env.fail($sformatf("bank %0d word %0d (slot %0d) never read by reassembly", bank, address,
                           slot));
      return;
    end
    @(negedge clk);
    ded_ebuf_flip(bank, address);
    placed = u_env.cycle;
    u_env.corrupt_id[0] = ids[0];
    u_env.corrupt_bits[0] = 2;
    $display("ded: cycle %0d: two data bits of egress buffer bank %0d word %0d (slot %0d, flow sequence %0d) of node 0 hit after its CRC pass read",
             placed, bank, address, slot, flow_sequence);

    ded_ebuf_wait_reads(bank, address, 1, DED_OUT_HOLD, reads);
    if (reads != 0) u_env.fail("word read again with m_axis_tready low");
    u_env.sink_stall[15:0] = 16'd0;
    ded_ebuf_wait_reads(bank, address, 1, DED_OUT_WAIT, reads);
    if (reads != 1) u_env.fail("output never read the word after m_axis_tready was released");

    u_env.drain(200000);
    for (int index = 0; index < 3; index++) begin
      if (u_env.u_sb.packet_state[ids[index]] != DED_STATE_DELIVERED)
        u_env.fail($sformatf("packet %0d of the hit flow not delivered", ids[index]));
    end
    if (u_env.corrupt_seen[0] != 1)
      u_env.fail($sformatf("hit packet out %0d times with exactly two payload bits in error",
                           u_env.corrupt_seen[0]));
    if (u_env.irq[0] !== 1'b1) u_env.fail("irq of node 0 low after the uncorrectable output read");

    ded_traffic_again();
    ded_end_checks(1'b1);
    ded_expect_counter(0, DED_ECC_UNCORR_CNT + 12'(4 * `GSF_ECC_EBUF), "ECC_UNCORR source EBUF",
                       1, 1);
    ded_expect_ecc(0, ded_source(`GSF_ECC_EBUF), '0);
    ded_expect_interrupts(0, 32'(1) << DED_INT_ECC_UNCORR);
  endtask

  // ----------------------------------------------------------------------------
  // Egress free entry lost while nothing is unreserved
  // ----------------------------------------------------------------------------

  // Nodes 1 to 3 send 8-cell packets in classes 0 and 1 to node 0, whose
  // output is held. Five flows ask for 192 cells and one for 32, so the
  // requests add up to the 992 data slots and EBUF_UNRESERVED reaches 0 with
  // most cells still to be granted or to arrive. Both copies of a free FIFO
  // entry 16 ahead of the read pointer are then hit. No granted cell may be
  // dropped as NO_SLOT, the slot checker must never see more cells reserved
  // than free slots, and once the output runs every packet is delivered with
  // one egress slot leaked.
  localparam int RECOVERY_EFREE_LENGTH = 444;
  localparam int RECOVERY_EFREE_FULL   = 24;
  localparam int RECOVERY_EFREE_SHORT  = 4;
  localparam int RECOVERY_EFREE_AHEAD  = 16;
  localparam int RECOVERY_EFREE_WAIT   = 20000;

  task automatic test_ras_efree_unreserved_zero();
    int          address;
    int          waited;
    int          count;
    int          no_slot;
    logic [31:0] unreserved;
    logic [31:0] free;
    if (NODES < 4 || u_env.IBUF_CELLS != 1024) begin
      u_env.fail("ras_efree_unreserved_zero needs four nodes of the small build");
      return;
    end
    u_env.bring_up_all();
    if (u_env.errors != 0) return;
    u_env.sink_stall[15:0] = 16'd1000;

    for (int index = 0; index < RECOVERY_EFREE_FULL; index++) begin
      for (int source = 1; source < NODES; source++) begin
        for (int class_index = 0; class_index < 2; class_index++) begin
          if (source != NODES - 1 || class_index == 0 || index < RECOVERY_EFREE_SHORT)
            u_env.send(source, 0, class_index, RECOVERY_EFREE_LENGTH);
        end
      end
    end

    // Nothing unreserved, grants outstanding
    waited = 0;
    do begin
      u_env.apb_read(0, u_env.REG_EBUF_UNRESERVED, unreserved);
      waited += 8;
    end while (unreserved != 0 && waited < RECOVERY_EFREE_WAIT);
    u_env.apb_read(0, u_env.REG_EBUF_FREE, free);
    $display("ras: cycle %0d: node 0 EBUF_UNRESERVED %0d, EBUF_FREE %0d", u_env.cycle, unreserved,
             free);
    if (unreserved != 0 || free <= 2 * RECOVERY_EFREE_AHEAD) begin
      u_env.fail($sformatf("EBUF_UNRESERVED %0d and EBUF_FREE %0d, no state with nothing unreserved and cells to come",
                           unreserved, free));
      return;
    end

    @(negedge clk);
    address = (int'(`GSF_RECOVERY_TOP.u_reasm.u_free.rd_ptr_reg) + RECOVERY_EFREE_AHEAD) % u_env.IBUF_CELLS;
    ras_flip(RAS_EFREE, 0, address, 0);
    ras_flip(RAS_EFREE, 0, address, 3);
    ras_flip(RAS_EFREE, 1, address, 1);
    ras_flip(RAS_EFREE, 1, address, 5);
    $display("ras: cycle %0d: both copies of egress free FIFO entry %0d of node 0 hit",
             u_env.cycle, address);

    // The entry is read while cells are still to come
    waited = 0;
    do begin
      u_env.read_counter(0, DED_ECC_UNCORR_CNT + 12'(4 * `GSF_ECC_REASM), count);
      waited += 16;
    end while (count == 0 && waited < RECOVERY_EFREE_WAIT);
    u_env.apb_read(0, u_env.REG_EBUF_UNRESERVED, unreserved);
    u_env.apb_read(0, u_env.REG_EBUF_FREE, free);
    $display("ras: cycle %0d: entry read, EBUF_UNRESERVED %0d, EBUF_FREE %0d", u_env.cycle,
             unreserved, free);
    if (count == 0) u_env.fail("hit free FIFO entry never read");
    if (free == 0) u_env.fail("hit entry read after every reserved cell had arrived");

    // Every grant the held output allows
    u_env.wait_cycles(RECOVERY_EFREE_WAIT);
    u_env.apb_read(0, u_env.REG_EBUF_UNRESERVED, unreserved);
    u_env.apb_read(0, u_env.REG_EBUF_FREE, free);
    recovery_link_counter(0, `GSF_LEV_NO_SLOT, no_slot);
    $display("ras: cycle %0d: output held, EBUF_UNRESERVED %0d, EBUF_FREE %0d, NO_SLOT %0d",
             u_env.cycle, unreserved, free, no_slot);
    if (no_slot != 0) u_env.fail($sformatf("%0d granted cells dropped as NO_SLOT", no_slot));

    u_env.sink_stall[15:0] = 16'd0;
    u_env.drain(400000);
    ras_traffic();

    u_env.u_sb.final_check();
    u_env.check_fabric();
    for (int node = 0; node < NODES; node++) begin
      u_env.check_node_counters(node, 1'b1);
      if (node == 0) ras_expect_leak(0, 0, 1);
      else u_env.check_idle_space(node);
      u_env.check_losses(node);
      if (node != 0) u_env.check_clean_interrupts(node);
    end
    ded_expect_ecc(0, ded_source(`GSF_ECC_REASM), '0);
    ded_expect_interrupts(0, 32'(1) << DED_INT_ECC_UNCORR);
  endtask

`undef GSF_RECOVERY_THRESHOLD
`undef GSF_RECOVERY_CREDIT
`undef GSF_RECOVERY_TOP
