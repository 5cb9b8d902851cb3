// ============================================================================
// gsf_tb_tests_owed.svh
// Owed free-space loss and corrupt credit word tests
// ============================================================================

// Node 0 takes every error, and its RAM models are reached by name
`define GSF_OWED_TOP u_env.g_node[0].u_dut.u_top
`define GSF_OWED_CREDIT `GSF_OWED_TOP.u_credit_tbl.u_cnt_ram.u_core.u_copy0.u_model

  // ----------------------------------------------------------------------------
  // Second egress free entry lost with nothing unreserved
  // ----------------------------------------------------------------------------

  // Nodes 1 to 3 fill the egress buffer of node 0, whose output is held and
  // whose shaper is off, in class 0. Once every fill cell is in, one packet
  // from node 1 in class 1 asks for all but one cell of the unreserved
  // space, so its reservation leaves EBUF_UNRESERVED at 1. Its data cells
  // are held in the fabric for OWED_DELAY cycles, so its grants stay
  // outstanding while the free entries are read. The first lost entry takes
  // the spare slot and the counter to zero, and the second is read while the
  // counter is zero and the rest of that packet is granted and in the fabric.
  localparam int OWED_FILL_LENGTH  = 2348;
  localparam int OWED_FILL_PACKETS = 7;
  localparam int OWED_DELAY        = 1500;
  localparam int OWED_LOSS_TIMEOUT = 4096;
  localparam int OWED_AHEAD        = 8;
  localparam int OWED_WAIT         = 20000;
  localparam int OWED_QUIET        = 300;
  localparam int OWED_SOURCE       = 1;
  localparam int OWED_CLASS        = 1;

  task automatic owed_read_state(output int unreserved, output int free, output int lost,
                                 output int no_slot);
    logic [31:0] data;
    u_env.apb_read(0, u_env.REG_EBUF_UNRESERVED, data);
    unreserved = int'(data[15:0]);
    u_env.apb_read(0, u_env.REG_EBUF_FREE, data);
    free = int'(data[15:0]);
    u_env.read_counter(0, DED_ECC_UNCORR_CNT + 12'(4 * `GSF_ECC_REASM), lost);
    recovery_link_counter(0, `GSF_LEV_NO_SLOT, no_slot);
  endtask

  task automatic owed_show(input string label);
    int unreserved;
    int free;
    int lost;
    int no_slot;
    owed_read_state(unreserved, free, lost, no_slot);
    $display("owed: cycle %0d: %0s: EBUF_UNRESERVED %0d, EBUF_FREE %0d, ECC_UNCORR REASM %0d, NO_SLOT %0d, cells held in the fabric %0d",
             u_env.cycle, label, unreserved, free, lost, no_slot, u_env.hook_held());
  endtask

  task automatic owed_expect_unreserved(input string label, input int expected);
    logic [31:0] data;
    u_env.apb_read(0, u_env.REG_EBUF_UNRESERVED, data);
    if (int'(data[15:0]) != expected)
      u_env.fail($sformatf("%0s: EBUF_UNRESERVED %0d, expected %0d", label, data[15:0], expected));
  endtask

  // Both copies of the free FIFO entry a few reads ahead
  task automatic owed_hit_entry(input string label);
    int address;
    @(negedge clk);
    address = (int'(`GSF_OWED_TOP.u_reasm.u_free.rd_ptr_reg) + OWED_AHEAD) % u_env.IBUF_CELLS;
    ras_flip(RAS_EFREE, 0, address, 0);
    ras_flip(RAS_EFREE, 0, address, 3);
    ras_flip(RAS_EFREE, 1, address, 1);
    ras_flip(RAS_EFREE, 1, address, 5);
    $display("owed: cycle %0d: both copies of egress free FIFO entry %0d of node 0 hit (%0s)",
             u_env.cycle, address, label);
  endtask

  task automatic owed_wait_lost(input int count, output logic seen);
    int waited;
    int lost;
    waited = 0;
    do begin
      u_env.read_counter(0, DED_ECC_UNCORR_CNT + 12'(4 * `GSF_ECC_REASM), lost);
      waited += 4;
    end while (lost < count && waited < OWED_WAIT);
    seen = lost >= count;
  endtask

  // Free count unchanged over OWED_QUIET cycles, with cells held in the
  // fabric or with none
  task automatic owed_wait_quiet(input logic want_held, output int free);
    logic [31:0] data;
    int          earlier;
    int          waited;
    waited = 0;
    u_env.apb_read(0, u_env.REG_EBUF_FREE, data);
    free = int'(data[15:0]);
    do begin
      earlier = free;
      u_env.wait_cycles(OWED_QUIET);
      waited += OWED_QUIET;
      u_env.apb_read(0, u_env.REG_EBUF_FREE, data);
      free = int'(data[15:0]);
    end while ((free != earlier || (u_env.hook_held() > 0) != want_held) &&
               waited < 4 * OWED_WAIT);
  endtask

  task automatic test_ras_efree_owed();
    int          data_slots;
    int          fill_cells;
    int          unreserved;
    int          free;
    int          lost;
    int          no_slot;
    int          cells;
    int          length;
    int          waited;
    int          first_burst;
    int          owed_id;
    logic        seen;
    logic [31:0] data;
    if (NODES < 4) begin
      u_env.fail("ras_efree_owed needs four nodes");
      return;
    end
    u_env.bring_up_all();
    if (u_env.errors != 0) return;
    data_slots = u_env.IBUF_CELLS - `GSF_CTRL_SLOTS;
    u_env.apb_write(0, u_env.REG_LOSS_TIMEOUT, 32'(OWED_LOSS_TIMEOUT));
    u_env.apb_write(0, u_env.REG_SHAPER_RATE, 32'd0);
    u_env.sink_stall[15:0] = 16'd1000;

    // Fill
    fill_cells = 0;
    for (int index = 0; index < OWED_FILL_PACKETS; index++) begin
      for (int source = 1; source < NODES; source++) begin
        u_env.send(source, 0, 0, OWED_FILL_LENGTH);
        fill_cells += packet_cells(OWED_FILL_LENGTH);
      end
    end
    waited = 0;
    do begin
      u_env.wait_cycles(200);
      waited += 200;
      owed_read_state(unreserved, free, lost, no_slot);
    end while ((free != data_slots - fill_cells || unreserved != free) && waited < 10 * OWED_WAIT);
    owed_show("fill in");
    if (free != data_slots - fill_cells || unreserved != free) begin
      u_env.fail($sformatf("fill of %0d cells not settled: EBUF_FREE %0d, EBUF_UNRESERVED %0d",
                           fill_cells, free, unreserved));
      return;
    end

    // One packet of all but one unreserved cell, held in the fabric
    cells = unreserved - 1;
    length = `GSF_PAYLOAD_BYTES * cells - 4;
    if (cells < `GSF_WINDOW + 2 * OWED_AHEAD || length > 9216) begin
      u_env.fail($sformatf("%0d cells unreserved after the fill, no packet to leave one", unreserved));
      return;
    end
    u_env.fe_hook_data = hook_data_build(HOOK_DELAY, u_env.id_of(OWED_SOURCE), u_env.id_of(0),
                                         3'(OWED_CLASS), 1'b0, OWED_DELAY);
    owed_hit_entry("first");
    owed_id = u_env.u_sb.packets;
    u_env.send(OWED_SOURCE, 0, OWED_CLASS, length);
    $display("owed: cycle %0d: packet of %0d bytes (%0d cells) sent from node %0d class %0d",
             u_env.cycle, length, cells, OWED_SOURCE, OWED_CLASS);
    waited = 0;
    do begin
      u_env.apb_read(0, u_env.REG_EBUF_UNRESERVED, data);
      waited += 4;
    end while (data[15:0] != 16'd1 && waited < OWED_WAIT);
    owed_show("reserved");
    if (data[15:0] != 16'd1) begin
      u_env.fail($sformatf("reservation of %0d cells left EBUF_UNRESERVED %0d, expected 1", cells,
                           data[15:0]));
      return;
    end

    // First loss takes the spare slot
    owed_wait_lost(1, seen);
    owed_show("first entry read");
    if (!seen) begin
      u_env.fail("first hit free FIFO entry never read");
      return;
    end
    owed_expect_unreserved("after the first loss", 0);

    // Nothing unreserved, rest of the packet granted and in the fabric
    owed_wait_quiet(1'b1, free);
    first_burst = data_slots - fill_cells - 1 - free;
    owed_show("first burst in");
    if (u_env.hook_held() == 0 || free <= OWED_AHEAD + LINKS) begin
      u_env.fail($sformatf("no grant outstanding after the first loss: EBUF_FREE %0d, %0d cells held",
                           free, u_env.hook_held()));
      return;
    end
    owed_expect_unreserved("with grants outstanding", 0);
    $display("owed: cycle %0d: EBUF_UNRESERVED 0 with %0d cells in, %0d granted cells held in the fabric and %0d slots free",
             u_env.cycle, first_burst, u_env.hook_held(), free);

    // Second loss while nothing is unreserved
    owed_hit_entry("second");
    owed_wait_lost(2, seen);
    owed_show("second entry read");
    if (!seen) begin
      u_env.fail("second hit free FIFO entry never read");
      return;
    end
    owed_expect_unreserved("after the second loss", 0);

    // Every granted cell in, output still held
    owed_wait_quiet(1'b0, free);
    owed_read_state(unreserved, free, lost, no_slot);
    owed_show("packet in, output held");
    // A dropped cell takes its packet with it, and the drains would wait for
    // that packet to their limit, so it is let go once the drop is reported
    if (no_slot != 0) begin
      u_env.fail($sformatf("%0d granted cells dropped as NO_SLOT", no_slot));
      ded_allow_loss(owed_id);
    end

    // Output on, then the hit flow and every flow again
    u_env.fe_hook_data = 64'd0;
    u_env.sink_stall[15:0] = 16'd0;
    u_env.drain(400000);
    owed_show("drained");
    $display("owed: packet %0d of %0d cells %0s", owed_id, cells,
             u_env.u_sb.packet_state[owed_id] == DED_STATE_DELIVERED ? "delivered" :
             "not delivered");
    recovery_show_events(0, "owed: after the drain");
    for (int index = 0; index < 4; index++) u_env.send(OWED_SOURCE, 0, OWED_CLASS, 1500);
    ras_traffic();

    u_env.u_sb.final_check();
    u_env.check_fabric();
    for (int node = 0; node < NODES; node++) begin
      u_env.check_node_counters(node, 1'b1);
      u_env.check_losses(node);
      if (node != 0) begin
        u_env.check_idle_space(node);
        u_env.check_clean_interrupts(node);
      end
    end

    // Two egress slots leak, the counter pays back what it owed
    u_env.apb_expect(0, u_env.REG_IBUF_FREE, 32'(data_slots), 32'h0000_0FFF);
    u_env.apb_expect(0, u_env.REG_EBUF_FREE, 32'(data_slots - 2), 32'h0000_0FFF);
    u_env.apb_expect(0, u_env.REG_EBUF_UNRESERVED, 32'(data_slots - 2), 32'h0000_0FFF);
    owed_show("idle");
    u_env.idle_request[0] <= 1'b1;
    @(posedge clk);
    u_env.idle_request[0] <= 1'b0;
    @(posedge clk);
    ded_expect_counter(0, DED_ECC_UNCORR_CNT + 12'(4 * `GSF_ECC_REASM), "ECC_UNCORR source REASM",
                       2, 2);
    ded_expect_ecc(0, ded_source(`GSF_ECC_REASM), '0);
    ded_expect_interrupts(0, 32'(1) << DED_INT_ECC_UNCORR);
  endtask

  // ----------------------------------------------------------------------------
  // Credit count word with corrupt data, resync of the relation
  // ----------------------------------------------------------------------------

  // The corrupt word gives no credit, and the source asks its destination to
  // resync the relation, after which the queued packets go out. Node 0 holds
  // CREDIT_QUEUED packets on VOQ (node 1, class 1) when two data bits of its
  // credit count word are flipped. Later, the word of the idle VOQ (node 2,
  // class 2) is hit the same way, and packets follow on it. Every packet of
  // every relation must be delivered once, the queued ones within
  // credit_bound() cycles of the read that found the error, and the VOQs and
  // the ingress buffer must be empty at idle.
  localparam int CREDIT_QUEUED       = 8;
  localparam int CREDIT_LENGTH       = 1000;
  localparam int CREDIT_TIMER        = 512;
  localparam int CREDIT_HIT_DEST     = 1;
  localparam int CREDIT_HIT_CLASS    = 1;
  localparam int CREDIT_IDLE_DEST    = 2;
  localparam int CREDIT_IDLE_CLASS   = 2;
  localparam int CREDIT_IDLE_PACKETS = 4;
  localparam int CREDIT_SLOW_RATE    = 32'h0000_0100;
  localparam int CREDIT_WAIT         = 60000;
  localparam int CREDIT_SCAN_WAIT    = 2 * 32'h0000_0800;
  localparam int CREDIT_DRAIN        = 150000;

  // Four crossings for request, freeze, state and done, the longest drain,
  // one more RESYNC_TIMER for the opcode turns of the peer, then per window
  // of 64 cells a request or grant batch and three crossings, and the cells
  // at the port rate. Every crossing is within LOSS_TIMEOUT.
  function automatic int credit_bound(input int cells, input int ctrl_gap);
    int rounds;
    rounds = (cells + `GSF_WINDOW - 1) / `GSF_WINDOW;
    return 4 * CREDIT_TIMER + (2 * CREDIT_TIMER + CREDIT_TIMER) + CREDIT_TIMER +
        rounds * (2 * ctrl_gap + 3 * CREDIT_TIMER) + SCHED_PORT_CYCLES * cells;
  endfunction

  task automatic credit_flip(input int address, input int position[2]);
    @(negedge clk);
    `GSF_OWED_CREDIT.flip_bit(address, position[0]);
    `GSF_OWED_CREDIT.flip_bit(address, position[1]);
  endtask

  task automatic credit_voq_state(input int voq, output int occupancy);
    logic [31:0] data;
    recovery_voq_command(voq, 32'd1, 32'd0);
    u_env.apb_read(0, u_env.REG_VOQ_OCC, data);
    occupancy = int'(data[15:0]);
  endtask

  function automatic logic credit_all_out(input int first, input int last);
    for (int id = first; id < last; id++)
      if (u_env.u_sb.packet_state[id] != DED_STATE_DELIVERED) return 1'b0;
    return 1'b1;
  endfunction

  task automatic credit_background(input int rounds);
    int dest;
    for (int index = 0; index < rounds; index++) begin
      for (int node = 0; node < NODES; node++) begin
        for (int class_index = 0; class_index < CLASSES; class_index++) begin
          dest = random_range(0, NODES - 1);
          if (node == 0 && dest == CREDIT_HIT_DEST && class_index == CREDIT_HIT_CLASS) continue;
          if (node == 0 && dest == CREDIT_IDLE_DEST && class_index == CREDIT_IDLE_CLASS) continue;
          u_env.send(node, dest, class_index, random_range(64, 1518));
        end
      end
    end
  endtask

  task automatic test_ded_credit_resync();
    int           hit_voq;
    int           idle_voq;
    int           data_width;
    int           depth;
    int           position      [2];
    int           occupancy;
    int           ctrl_gap;
    int           base_errors;
    int           errors_now;
    int           resync_before [NODES];
    int           resync_after;
    int           hit_first;
    int           hit_last;
    int           idle_first;
    int           idle_last;
    int           other_first;
    int           other_last;
    int           missing;
    int           cells;
    int           bound;
    int           waited;
    longint       placed;
    longint       found;
    longint       done;
    logic [511:0] earlier_word;
    logic [511:0] difference;
    logic [ 31:0] data;
    if (NODES < 4) begin
      u_env.fail("ded_credit_resync needs four nodes");
      return;
    end
    u_env.bring_up_all();
    if (u_env.errors != 0) return;
    for (int node = 0; node < NODES; node++) begin
      u_env.apb_write(node, u_env.REG_LOSS_TIMEOUT, 32'(CREDIT_TIMER));
      u_env.apb_write(node, RAS_REG_RESYNC_TIMER, 32'(CREDIT_TIMER));
    end
    sched_read(0, SCHED_REG_CTRL_GAP, ctrl_gap);
    hit_voq = int'(u_env.id_of(CREDIT_HIT_DEST)) * CLASSES + CREDIT_HIT_CLASS;
    idle_voq = int'(u_env.id_of(CREDIT_IDLE_DEST)) * CLASSES + CREDIT_IDLE_CLASS;
    data_width = $bits(`GSF_OWED_TOP.u_credit_tbl.u_cnt_ram.rdata);
    depth = $size(`GSF_OWED_CREDIT.mem);
    if (depth != u_env.BUILD_NODES * CLASSES) begin
      u_env.fail($sformatf("credit count RAM of %0d words, expected one per VOQ", depth));
      return;
    end

    // Count bits of the word, from one packet on the hit VOQ
    earlier_word = 512'(`GSF_OWED_CREDIT.mem[hit_voq]);
    u_env.send(0, CREDIT_HIT_DEST, CREDIT_HIT_CLASS, CREDIT_LENGTH);
    u_env.drain(100000);
    difference = (512'(`GSF_OWED_CREDIT.mem[hit_voq]) ^ earlier_word) & ((512'd1 << data_width) - 1);
    position[0] = recovery_lowest_bit(difference);
    if (position[0] < 0) begin
      u_env.fail($sformatf("credit count word %0d unchanged by a packet on its VOQ", hit_voq));
      return;
    end
    difference[position[0]] = 1'b0;
    position[1] = recovery_lowest_bit(difference);
    if (position[1] < 0) position[1] = position[0] == 0 ? 1 : 0;
    $display("ded: credit count bits %0d and %0d of %0d data bits are hit", position[0],
             position[1], data_width);
    for (int node = 0; node < NODES; node++)
      u_env.read_counter(node, u_env.REG_NODE_CNT + 12'(4 * `GSF_EV_RESYNC), resync_before[node]);
    u_env.read_counter(0, DED_ECC_UNCORR_CNT + 12'(4 * `GSF_ECC_CREDIT), base_errors);

    // Packets queued on the hit VOQ behind a slow shaper at node 1, and
    // traffic on other relations once the word is hit
    u_env.apb_write(CREDIT_HIT_DEST, SCHED_REG_SHAPER_RATE, 32'(CREDIT_SLOW_RATE));
    hit_first = u_env.u_sb.packets;
    for (int index = 0; index < CREDIT_QUEUED; index++)
      u_env.send(0, CREDIT_HIT_DEST, CREDIT_HIT_CLASS, CREDIT_LENGTH);
    hit_last = u_env.u_sb.packets;
    while (u_env.u_sb.packet_state[hit_last-1] == DED_STATE_QUEUED) @(posedge clk);
    credit_voq_state(hit_voq, occupancy);
    credit_flip(hit_voq, position);
    placed = u_env.cycle;
    $display("ded: cycle %0d: credit count word of VOQ %0d of node 0 hit with %0d cells queued",
             placed, hit_voq, occupancy);
    if (occupancy == 0) u_env.fail("hit VOQ empty when its word was hit");
    u_env.apb_write(CREDIT_HIT_DEST, SCHED_REG_SHAPER_RATE, 32'(SCHED_SHAPER_DEFAULT));
    other_first = u_env.u_sb.packets;
    credit_background(2);
    other_last = u_env.u_sb.packets;

    // Error found, then the queued packets out within the bound
    found = -1;
    done = -1;
    waited = 0;
    while ((found < 0 || done < 0) && waited < CREDIT_WAIT) begin
      if (found < 0) begin
        u_env.read_counter(0, DED_ECC_UNCORR_CNT + 12'(4 * `GSF_ECC_CREDIT), errors_now);
        if (errors_now > base_errors) found = u_env.cycle;
      end else begin
        @(posedge clk);
      end
      if (done < 0 && credit_all_out(hit_first, hit_last)) done = u_env.cycle;
      waited = int'(u_env.cycle - placed);
    end
    ded_rq_missing(hit_first, hit_last, missing, cells);
    bound = credit_bound(CREDIT_QUEUED * packet_cells(CREDIT_LENGTH), ctrl_gap);
    if (found < 0) begin
      u_env.fail($sformatf("hit credit word never read within %0d cycles", CREDIT_WAIT));
    end else begin
      $display("ded: cycle %0d: error found %0d cycles after the hit", found, found - placed);
      if (done < 0)
        u_env.fail($sformatf("%0d of %0d queued packets (%0d cells) of the hit VOQ not out %0d cycles after the error was found",
                             missing, CREDIT_QUEUED, cells, waited));
      else begin
        $display("ded: queued packets of the hit VOQ out %0d cycles after the error was found (bound %0d)",
                 done - found, bound);
        if (done - found > bound)
          u_env.fail($sformatf("queued packets of the hit VOQ out %0d cycles after the error was found, bound %0d",
                               done - found, bound));
      end
    end
    u_env.drain(CREDIT_DRAIN);
    credit_voq_state(hit_voq, occupancy);
    $display("ded: VOQ %0d of node 0 holds %0d cells after the drain", hit_voq, occupancy);
    if (occupancy != 0)
      u_env.fail($sformatf("VOQ_OCC of the hit VOQ %0d at idle, expected 0", occupancy));
    for (int node = 0; node < NODES; node++) recovery_show_events(node, "ded: hit VOQ");

    // Idle VOQ hit, then packets on it
    u_env.read_counter(0, DED_ECC_UNCORR_CNT + 12'(4 * `GSF_ECC_CREDIT), base_errors);
    credit_flip(idle_voq, position);
    $display("ded: cycle %0d: credit count word of idle VOQ %0d of node 0 hit", u_env.cycle,
             idle_voq);
    // Two periods of the default REFRESH_TIME, so a scan reads the idle word
    // before packets do
    u_env.wait_cycles(CREDIT_SCAN_WAIT);
    u_env.read_counter(0, DED_ECC_UNCORR_CNT + 12'(4 * `GSF_ECC_CREDIT), errors_now);
    $display("ded: cycle %0d: ECC_UNCORR source CREDIT %0d before packets on the idle VOQ",
             u_env.cycle, errors_now);
    idle_first = u_env.u_sb.packets;
    for (int index = 0; index < CREDIT_IDLE_PACKETS; index++)
      u_env.send(0, CREDIT_IDLE_DEST, CREDIT_IDLE_CLASS, CREDIT_LENGTH);
    idle_last = u_env.u_sb.packets;
    credit_background(1);
    u_env.drain(CREDIT_DRAIN);
    ded_rq_missing(idle_first, idle_last, missing, cells);
    $display("ded: idle VOQ: %0d of %0d packets not delivered", missing, CREDIT_IDLE_PACKETS);
    if (missing != 0)
      u_env.fail($sformatf("%0d of %0d packets sent on the idle VOQ after its word was hit not delivered",
                           missing, CREDIT_IDLE_PACKETS));
    credit_voq_state(idle_voq, occupancy);
    if (occupancy != 0)
      u_env.fail($sformatf("VOQ_OCC of the idle VOQ %0d at idle, expected 0", occupancy));
    ded_rq_missing(other_first, other_last, missing, cells);
    $display("ded: other relations: %0d of %0d packets not delivered", missing,
             other_last - other_first);

    // Resync of each hit relation, counted at its destination
    for (int node = 0; node < NODES; node++) begin
      u_env.read_counter(node, u_env.REG_NODE_CNT + 12'(4 * `GSF_EV_RESYNC), resync_after);
      $display("ded: node %0d RESYNC %0d to %0d", node, resync_before[node], resync_after);
      if ((node == CREDIT_HIT_DEST || node == CREDIT_IDLE_DEST) &&
          resync_after == resync_before[node])
        u_env.fail($sformatf("no resync counted at node %0d after a corrupt credit word toward it",
                             node));
    end

    // A packet still held on main would stretch every later drain to its
    // limit, so the drains here are kept short
    credit_background(packet_count(3));
    u_env.drain(CREDIT_DRAIN);
    u_env.u_sb.final_check();
    u_env.check_fabric();
    for (int node = 0; node < NODES; node++) begin
      u_env.check_node_counters(node, 1'b1);
      u_env.check_idle_space(node);
      u_env.check_losses(node);
      if (node != 0) u_env.check_clean_interrupts(node);
    end
    ded_expect_ecc(0, ded_source(`GSF_ECC_CREDIT), '0);
    u_env.apb_read(0, u_env.REG_INT_STATUS, data);
    if (!data[DED_INT_ECC_UNCORR]) u_env.fail("ECC_UNCORR interrupt cause of node 0 not set");
  endtask

  // ----------------------------------------------------------------------------
  // Ready queue word lost under full load
  // ----------------------------------------------------------------------------

  // Every source keeps random traffic to every node going, so every link
  // runs at full load, while the links into node 0 are skewed and release
  // runs queue up. Both copies of a ready queue word of node 0 are hit after
  // a write and before its read. The repair queues the flow again from its
  // kept start, so no cell may be declared lost, no packet discarded and no
  // slot leaked, and every packet of every flow, later ones included, must
  // be delivered in order.
  localparam int LOAD_CYCLES  = 24000;
  localparam int LOAD_WARMUP  = 4000;
  localparam int LOAD_DRAIN   = 400000;

  task automatic test_ded_reseq_ready_load();
    int          address;
    int          hit_flow;
    int          attempts;
    int          lost;
    int          incomplete;
    int          headless;
    logic        hit;
    if (NODES < 4) begin
      u_env.fail("ded_reseq_ready_load needs four nodes");
      return;
    end
    u_env.bring_up_all();
    if (u_env.errors != 0) return;
    set_skew(0, 64 / (LINKS - 1) + 1);
    u_env.link_delay[16*u_env.fabric_port(0, LINKS-1)+:16] = 16'd64;
    u_env.apb_write(0, u_env.REG_INT_ENABLE, 32'(1) << DED_INT_ECC_UNCORR);

    hit = 1'b0;
    fork
      saturate(u_env.cycle + LOAD_CYCLES, 64, 1518);
      begin
        u_env.wait_cycles(LOAD_WARMUP);
        ded_rq_place(DED_RQ_READY, hit, address, hit_flow, attempts);
        if (hit)
          $display("ded: cycle %0d: both copies of ready queue word %0d of node 0 hit and read under load (attempt %0d)",
                   u_env.cycle, address, attempts);
      end
    join
    if (!hit) begin
      u_env.fail($sformatf("no ready queue word of node 0 read back after %0d hits", attempts));
      return;
    end
    u_env.drain(LOAD_DRAIN);
    $display("ded: %0d packets delivered at node 0 under load", u_env.u_sb.delivered[0]);

    // Later packets of every flow
    ded_traffic_again();
    u_env.u_sb.final_check();
    u_env.check_fabric();
    for (int node = 0; node < NODES; node++) begin
      u_env.check_node_counters(node, node != 0);
      u_env.check_idle_space(node);
      u_env.check_losses(node);
      if (node != 0) u_env.check_clean_interrupts(node);
    end
    u_env.read_counter(0, u_env.REG_NODE_CNT + 12'(4 * `GSF_EV_LOST), lost);
    u_env.read_counter(0, u_env.REG_NODE_CNT + 12'(4 * `GSF_EV_INCOMPLETE), incomplete);
    u_env.read_counter(0, u_env.REG_NODE_CNT + 12'(4 * `GSF_EV_HEADLESS), headless);
    $display("ded: node 0 LOST %0d, INCOMPLETE %0d, HEADLESS %0d", lost, incomplete, headless);
    for (int event_index = `GSF_EV_CRC_BAD; event_index <= `GSF_EV_LOST; event_index++)
      ded_expect_counter(0, u_env.REG_NODE_CNT + 12'(4 * event_index), $sformatf(
                         "node event %0d", event_index), 0, 0);
    ded_expect_ecc(0, ded_source(`GSF_ECC_RESEQ), '0);
    ded_expect_interrupts(0, 32'(1) << DED_INT_ECC_UNCORR);
    if (u_env.irq[0] !== 1'b1) u_env.fail("irq of node 0 low after the uncorrectable read");
  endtask

`undef GSF_OWED_CREDIT
`undef GSF_OWED_TOP
