// ============================================================================
// gsf_tb_tests_takes.svh
// Egress free entries lost beside a full reservation
// ============================================================================

  // ----------------------------------------------------------------------------
  // Takes without a reservation before any slot is freed
  // ----------------------------------------------------------------------------

  // Nodes 1 to 3 fill the egress buffer of node 0 in class 0 with its output
  // held, so that a 150-cell packet from node 1 in class 1 is reserved with
  // exactly two cells of unreserved space left. The data cells of that packet
  // are held in the fabric for TAKES_DELAY cycles, which splits its grants
  // into bursts of 64, 64 and 22 cells with quiet gaps between them. One free
  // FIFO entry is hit in both copies before the packet is sent and one in
  // each gap, so every loss is read while reserved cells are still to come
  // and no slot is freed until the output is released.
  localparam int TAKES_FILL_LENGTH  = 2348;
  localparam int TAKES_FILL_PACKETS = 20;
  localparam int TAKES_CELLS        = 150;
  localparam int TAKES_DELAY        = 1500;
  localparam int TAKES_LOSS_TIMEOUT = 4096;
  localparam int TAKES_OWED_WAIT    = 30000;
  localparam int TAKES_SOURCE       = 1;
  localparam int TAKES_CLASS        = 1;
  localparam int TAKES_PROBE_SOURCE = 2;
  localparam int TAKES_PROBE_CLASS  = 2;
  localparam int TAKES_PROBE_LENGTH = 64;
  localparam int TAKES_INT_NO_SLOT  = 9;
  localparam int TAKES_INT_LOST     = 16;

  // ECC_UNCORR of the reassembly source, its cause and irq after one more loss
  task automatic takes_expect_loss(input int count);
    logic [31:0] status;
    ded_expect_counter(0, DED_ECC_UNCORR_CNT + 12'(4 * `GSF_ECC_REASM), "ECC_UNCORR source REASM",
                       count, count);
    u_env.apb_read(0, u_env.REG_INT_STATUS, status);
    if (!status[DED_INT_ECC_UNCORR])
      u_env.fail($sformatf("loss %0d: INT_STATUS 0x%08h without ECC_UNCORR", count, status));
    if (u_env.irq[0] !== 1'b1) u_env.fail($sformatf("loss %0d: irq of node 0 low", count));
  endtask

  task automatic takes_clear_cause();
    u_env.apb_write(0, u_env.REG_INT_STATUS, 32'(1) << DED_INT_ECC_UNCORR);
    @(negedge clk);
    if (u_env.irq[0] !== 1'b0) u_env.fail("irq of node 0 still high after clearing ECC_UNCORR");
  endtask

  // Next gap with cells held in the fabric, then both copies of an entry
  task automatic takes_hit_in_gap(input string label);
    int free;
    owed_wait_quiet(1'b1, free);
    owed_show($sformatf("gap before the %0s loss", label));
    if (u_env.hook_held() == 0 || free <= OWED_AHEAD + LINKS)
      u_env.fail($sformatf("no gap with grants outstanding before the %0s loss: EBUF_FREE %0d, %0d cells held",
                           label, free, u_env.hook_held()));
    owed_hit_entry(label);
  endtask

  // A request made while a cell is owed must wait. Until node 0 releases the
  // lost marker of the dropped cell, which repays it, nothing is reserved for
  // the probe packet and none of its cells takes a slot. A register read is
  // kept only when no marker has been released by its end, because the
  // discard of the open packet frees its slots right after the marker.
  task automatic takes_probe_owed(output int probe_id);
    logic [31:0] data;
    int          unreserved_seen;
    int          free_before;
    int          free_low;
    int          reads;
    int          lost;
    int          markers;
    int          waited;
    markers = u_env.g_node[0].lost_reported;
    u_env.apb_read(0, u_env.REG_EBUF_FREE, data);
    free_before = int'(data[15:0]);
    free_low = free_before;
    unreserved_seen = 0;
    reads = 0;
    probe_id = u_env.u_sb.packets;
    u_env.send(TAKES_PROBE_SOURCE, 0, TAKES_PROBE_CLASS, TAKES_PROBE_LENGTH);
    waited = 0;
    while (u_env.g_node[0].lost_reported == markers && waited < TAKES_OWED_WAIT) begin
      u_env.apb_read(0, u_env.REG_EBUF_UNRESERVED, data);
      if (u_env.g_node[0].lost_reported == markers && int'(data[15:0]) > unreserved_seen)
        unreserved_seen = int'(data[15:0]);
      u_env.apb_read(0, u_env.REG_EBUF_FREE, data);
      if (u_env.g_node[0].lost_reported == markers) begin
        reads++;
        if (int'(data[15:0]) < free_low) free_low = int'(data[15:0]);
      end
      u_env.wait_cycles(32);
      waited += 40;
    end
    recovery_counter(0, `GSF_EV_LOST, lost);
    $display("takes: cycle %0d: probe packet %0d waited %0d cycles, LOST %0d, over %0d reads before the marker highest EBUF_UNRESERVED %0d, EBUF_FREE %0d to %0d",
             u_env.cycle, probe_id, waited, lost, reads, unreserved_seen, free_before, free_low);
    if (reads == 0) u_env.fail("no register read while a cell was owed");
    if (unreserved_seen != 0)
      u_env.fail($sformatf("EBUF_UNRESERVED read %0d while a cell was owed", unreserved_seen));
    if (free_low != free_before)
      u_env.fail($sformatf("EBUF_FREE fell from %0d to %0d while a cell was owed", free_before,
                           free_low));
  endtask

  task automatic test_ras_efree_takes(input int takes);
    int          data_slots;
    int          fill_cells;
    int          unreserved;
    int          free;
    int          lost;
    int          no_slot;
    int          length;
    int          waited;
    int          packet_id;
    int          probe_id;
    int          value;
    logic        seen;
    logic [31:0] data;
    logic [31:0] allowed;
    if (NODES < 4 || u_env.IBUF_CELLS != 1024) begin
      u_env.fail("ras_efree takes tests need four nodes of the small build");
      return;
    end
    u_env.bring_up_all();
    if (u_env.errors != 0) return;
    data_slots = u_env.IBUF_CELLS - `GSF_CTRL_SLOTS;
    u_env.apb_write(0, u_env.REG_LOSS_TIMEOUT, 32'(TAKES_LOSS_TIMEOUT));
    u_env.apb_write(0, u_env.REG_SHAPER_RATE, 32'd0);
    u_env.apb_write(0, u_env.REG_INT_ENABLE, 32'(1) << DED_INT_ECC_UNCORR);
    u_env.sink_stall[15:0] = 16'd1000;

    // Fill
    fill_cells = 0;
    for (int index = 0; index < TAKES_FILL_PACKETS; index++) begin
      u_env.send(1 + index % (NODES - 1), 0, 0, TAKES_FILL_LENGTH);
      fill_cells += packet_cells(TAKES_FILL_LENGTH);
    end
    waited = 0;
    do begin
      u_env.wait_cycles(200);
      waited += 200;
      owed_read_state(unreserved, free, lost, no_slot);
    end while ((free != data_slots - fill_cells || unreserved != free) && waited < 10 * OWED_WAIT);
    owed_show("fill in");
    if (free != data_slots - fill_cells || unreserved != TAKES_CELLS + 2) begin
      u_env.fail($sformatf("fill of %0d cells left EBUF_FREE %0d and EBUF_UNRESERVED %0d, expected %0d",
                           fill_cells, free, unreserved, TAKES_CELLS + 2));
      return;
    end

    // Reservation down to two unreserved slots
    u_env.fe_hook_data = hook_data_build(HOOK_DELAY, u_env.id_of(TAKES_SOURCE), u_env.id_of(0),
                                         3'(TAKES_CLASS), 1'b0, TAKES_DELAY);
    owed_hit_entry("first");
    length = `GSF_PAYLOAD_BYTES * TAKES_CELLS - 4;
    packet_id = u_env.u_sb.packets;
    u_env.send(TAKES_SOURCE, 0, TAKES_CLASS, length);
    $display("takes: cycle %0d: packet %0d of %0d bytes (%0d cells) sent from node %0d class %0d",
             u_env.cycle, packet_id, length, TAKES_CELLS, TAKES_SOURCE, TAKES_CLASS);
    waited = 0;
    do begin
      u_env.apb_read(0, u_env.REG_EBUF_UNRESERVED, data);
      waited += 4;
    end while (data[15:0] != 16'd2 && waited < OWED_WAIT);
    owed_show("reserved");
    if (data[15:0] != 16'd2) begin
      u_env.fail($sformatf("reservation of %0d cells left EBUF_UNRESERVED %0d, expected 2",
                           TAKES_CELLS, data[15:0]));
      return;
    end

    // First loss
    owed_wait_lost(1, seen);
    owed_show("first entry read");
    if (!seen) begin
      u_env.fail("first hit free FIFO entry never read");
      return;
    end
    owed_expect_unreserved("after the first loss", 1);
    takes_expect_loss(1);
    takes_clear_cause();

    // Second loss
    takes_hit_in_gap("second");
    owed_wait_lost(2, seen);
    owed_show("second entry read");
    if (!seen) begin
      u_env.fail("second hit free FIFO entry never read");
      return;
    end
    owed_expect_unreserved("after the second loss", 0);
    takes_expect_loss(2);

    // Third loss with the counter at zero
    if (takes > 2) begin
      takes_clear_cause();
      takes_hit_in_gap("third");
      owed_wait_lost(3, seen);
      owed_show("third entry read");
      if (!seen) begin
        u_env.fail("third hit free FIFO entry never read");
        return;
      end
      u_env.permit_loss("third take with no unreserved space");
      owed_expect_unreserved("after the third loss", 0);
      takes_expect_loss(3);
    end

    // Every granted cell in or dropped, output still held
    owed_wait_quiet(1'b0, free);
    owed_read_state(unreserved, free, lost, no_slot);
    owed_show("packet in, output held");
    if (unreserved != 0 || free != 0)
      u_env.fail($sformatf("EBUF_UNRESERVED %0d and EBUF_FREE %0d with every granted cell in, expected 0 and 0",
                           unreserved, free));
    if (takes > 2) begin
      if (no_slot > 1) u_env.fail($sformatf("%0d granted cells dropped as NO_SLOT", no_slot));
      if (no_slot != 0) ded_allow_loss(packet_id);
      takes_probe_owed(probe_id);
      owed_show("after the probe");
    end else if (no_slot != 0) begin
      u_env.fail($sformatf("%0d granted cells dropped as NO_SLOT", no_slot));
      ded_allow_loss(packet_id);
    end

    // Output on
    u_env.fe_hook_data = 64'd0;
    u_env.sink_stall[15:0] = 16'd0;
    u_env.drain(400000);
    owed_show("drained");
    $display("takes: packet %0d of %0d cells %0s", packet_id, TAKES_CELLS,
             u_env.u_sb.packet_state[packet_id] == DED_STATE_DELIVERED ? "delivered" :
             "not delivered");
    if (takes == 2 && u_env.u_sb.packet_state[packet_id] != DED_STATE_DELIVERED)
      u_env.fail($sformatf("packet %0d not delivered after two losses", packet_id));
    if (takes > 2 && u_env.u_sb.packet_state[probe_id] != DED_STATE_DELIVERED)
      u_env.fail($sformatf("probe packet %0d not delivered", probe_id));
    recovery_show_events(0, "takes: after the drain");
    for (int index = 0; index < 4; index++) u_env.send(TAKES_SOURCE, 0, TAKES_CLASS, 1500);
    ras_traffic();

    // Idle
    u_env.u_sb.final_check();
    u_env.check_fabric();
    for (int node = 0; node < NODES; node++) begin
      u_env.check_node_counters(node, node != 0 || takes == 2);
      u_env.check_losses(node);
      if (node == 0) ras_expect_leak(0, 0, takes);
      else begin
        u_env.check_idle_space(node);
        u_env.check_clean_interrupts(node);
      end
    end
    u_env.apb_expect(0, u_env.REG_IBUF_FREE, 32'(data_slots), 32'h0000_0FFF);
    owed_show("idle");
    u_env.idle_request[0] <= 1'b1;
    @(posedge clk);
    u_env.idle_request[0] <= 1'b0;
    @(posedge clk);
    ded_expect_counter(0, DED_ECC_UNCORR_CNT + 12'(4 * `GSF_ECC_REASM), "ECC_UNCORR source REASM",
                       takes, takes);
    ded_expect_ecc(0, ded_source(`GSF_ECC_REASM), '0);
    if (takes == 2) begin
      ded_expect_interrupts(0, 32'(1) << DED_INT_ECC_UNCORR);
    end else begin
      // One owed cell may be dropped and declared lost, and nothing else
      recovery_link_counter(0, `GSF_LEV_NO_SLOT, value);
      if (value > 1) u_env.fail($sformatf("node 0 NO_SLOT %0d, expected at most 1", value));
      recovery_counter(0, `GSF_EV_LOST, value);
      if (value > 1) u_env.fail($sformatf("node 0 LOST %0d, expected at most 1", value));
      recovery_counter(0, `GSF_EV_INCOMPLETE, value);
      if (value > 1) u_env.fail($sformatf("node 0 INCOMPLETE %0d, expected at most 1", value));
      for (int event_index = `GSF_EV_CRC_BAD; event_index <= `GSF_EV_LOST; event_index++) begin
        if (event_index == `GSF_EV_INCOMPLETE || event_index == `GSF_EV_LOST) continue;
        recovery_counter(0, event_index, value);
        if (value != 0) u_env.fail($sformatf("node 0 node event %0d counted %0d", event_index, value));
      end
      allowed = (32'(1) << TAKES_INT_NO_SLOT) | (32'(1) << TAKES_INT_LOST);
      u_env.apb_read(0, u_env.REG_INT_STATUS, data);
      $display("takes: node 0 INT_STATUS 0x%08h", data);
      if ((data & 32'h0003_3F3F & ~allowed) != 32'(1) << DED_INT_ECC_UNCORR)
        u_env.fail($sformatf("node 0 INT_STATUS 0x%08h, expected ECC_UNCORR with at most NO_SLOT and LOST",
                             data));
    end
  endtask
