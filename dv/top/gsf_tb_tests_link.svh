// ============================================================================
// gsf_tb_tests_link.svh
// Link removal, lane loss, node reset and flush tests
// ============================================================================

  // ----------------------------------------------------------------------------
  // Traffic and plane helpers
  // ----------------------------------------------------------------------------
  logic traffic_run;

  initial traffic_run = 1'b0;

  // Random packets of every class between every pair while traffic_run is set
  task automatic background_traffic(input int max_length);
    while (traffic_run) begin
      for (int node = 0; node < NODES; node++) begin
        if (u_env.node_rst_n[node] && u_env.src_queued[node] < 4)
          u_env.send(node, random_range(0, NODES - 1), random_range(0, CLASSES - 1), random_range(
                     64, max_length));
      end
      @(posedge clk);
    end
  endtask

  // Two packets on every flow, every class included
  task automatic every_flow_traffic();
    for (int round = 0; round < 2; round++) begin
      for (int class_index = 0; class_index < CLASSES; class_index++) begin
        for (int source = 0; source < NODES; source++) begin
          for (int dest = 0; dest < NODES; dest++)
            u_env.send(source, dest, class_index, random_range(64, 2000));
        end
      end
    end
  endtask

  task automatic link_state(input int node, input int link, output logic [31:0] status);
    u_env.apb_read(node, u_env.REG_LINK_STATUS + 12'(4 * link), status);
  endtask

  task automatic wait_link_state(input int node, input int link, input logic [2:0] state,
                                 input int cycles);
    logic [31:0] status;
    int          waited;
    waited = 0;
    do begin
      link_state(node, link, status);
      waited += 3;
    end while (status[2:0] != state && waited < cycles && !u_env.apb_dead);
    if (status[2:0] != state)
      u_env.fail($sformatf(
                 "node %0d link %0d: state %0d after %0d cycles, expected %0d",
                 node,
                 link,
                 status[2:0],
                 waited,
                 state
                 ));
  endtask

  task automatic expect_local_mask(input int node, input logic [LINKS-1:0] mask);
    logic [31:0] status;
    u_env.apb_read(node, u_env.REG_STATUS, status);
    if (status[8+:LINKS] != mask)
      u_env.fail($sformatf(
                 "node %0d: STATUS.LOCAL_MASK 0x%0h, expected 0x%0h", node, status[8+:LINKS], mask));
  endtask

  task automatic wait_mask_acked(input int node, input int cycles);
    logic [31:0] status;
    int          waited;
    waited = 0;
    do begin
      u_env.apb_read(node, u_env.REG_STATUS, status);
      waited += 3;
    end while (!status[1] && waited < cycles && !u_env.apb_dead);
    if (!status[1]) u_env.fail($sformatf("node %0d: STATUS.MASK_ACKED not set", node));
  endtask

  task automatic set_link_enable(input int node, input int link, input logic enable);
    logic [31:0] value;
    u_env.apb_read(node, u_env.REG_LINK_ENABLE, value);
    value[link] = enable;
    u_env.apb_write(node, u_env.REG_LINK_ENABLE, value);
  endtask

  // Links other than the listed ones must keep a zero CELL_LOST
  task automatic check_cell_lost(input int node, input logic [LINKS-1:0] allowed);
    int value;
    for (int link = 0; link < LINKS; link++) begin
      u_env.read_counter(node, u_env.REG_LINK_CNT + 12'(64 * link + 4 * `GSF_LEV_CELL_LOST), value);
      if (value != 0 && !allowed[link])
        u_env.fail($sformatf("node %0d link %0d CELL_LOST %0d", node, link, value));
    end
  endtask

  task automatic expect_link_down_causes(input int node, input logic [LINKS-1:0] expected);
    logic [31:0] status;
    u_env.apb_read(node, u_env.REG_INT_STATUS, status);
    if (status[LINKS-1:0] != expected)
      u_env.fail($sformatf(
                 "node %0d: INT_STATUS.LINK_DOWN 0x%0h, expected 0x%0h",
                 node,
                 status[LINKS-1:0],
                 expected
                 ));
  endtask

  // ----------------------------------------------------------------------------
  // Hitless removal by register
  // ----------------------------------------------------------------------------

  // Clears the enable bits, checks the drain, waits for disabled and sets them again
  task automatic remove_and_readmit(input int node_a, input int link_a, input int node_b,
                                    input int link_b);
    int               nodes       [2];
    int               links       [2];
    int               count;
    int               from_before [2];
    int               to_before   [2];
    logic [     31:0] status;
    logic [LINKS-1:0] full;
    nodes[0] = node_a;
    links[0] = link_a;
    nodes[1] = node_b;
    links[1] = link_b;
    count = node_b < 0 ? 1 : 2;
    full = '1;

    for (int index = 0; index < count; index++) begin
      $display("link test: cycle %0d: node %0d link %0d removed", u_env.cycle, nodes[index],
               links[index]);
      set_link_enable(nodes[index], links[index], 1'b0);
    end
    for (int index = 0; index < count; index++) begin
      link_state(nodes[index], links[index], status);
      if (status[2:0] != `GSF_LINK_DRAINING)
        u_env.fail($sformatf(
                   "node %0d link %0d: state %0d just after removal, expected draining",
                   nodes[index],
                   links[index],
                   status[2:0]
                   ));
      expect_local_mask(nodes[index], full & ~(LINKS'(1) << links[index]));
    end
    for (int index = 0; index < count; index++) begin
      wait_mask_acked(nodes[index], 20000);
      wait_link_state(nodes[index], links[index], `GSF_LINK_DISABLED, 40000);
      $display("link test: cycle %0d: node %0d link %0d disabled", u_env.cycle, nodes[index],
               links[index]);
      link_state(nodes[index], links[index], status);
      if (!status[9])
        u_env.fail($sformatf(
                   "node %0d link %0d disabled with cells unacknowledged", nodes[index], links[index]
                   ));
    end

    // Traffic on the remaining planes only
    u_env.wait_cycles(4000);

    for (int index = 0; index < count; index++) begin
      from_before[index] = u_env.plane_from[u_env.fabric_port(nodes[index], links[index])];
      to_before[index]   = u_env.plane_to[u_env.fabric_port(nodes[index], links[index])];
      set_link_enable(nodes[index], links[index], 1'b1);
    end
    for (int index = 0; index < count; index++) begin
      u_env.wait_links_up(nodes[index], '1, 20000);
      $display("link test: cycle %0d: node %0d link %0d up again", u_env.cycle, nodes[index],
               links[index]);
      expect_local_mask(nodes[index], full);
      wait_mask_acked(nodes[index], 20000);
    end
    u_env.wait_cycles(6000);
    for (int index = 0; index < count; index++) begin
      if (u_env.plane_from[u_env.fabric_port(nodes[index], links[index])] == from_before[index] ||
          u_env.plane_to[u_env.fabric_port(nodes[index], links[index])] == to_before[index])
        u_env.fail($sformatf(
                   "node %0d link %0d re-admitted but carries no data (%0d out, %0d in)",
                   nodes[index],
                   links[index],
                   u_env.plane_from[u_env.fabric_port(nodes[index], links[index])] - from_before[index],
                   u_env.plane_to[u_env.fabric_port(nodes[index], links[index])] - to_before[index]
                   ));
    end
  endtask

  // The enable bit set again while the link drains must not cut the drain short
  task automatic remove_and_reenable_draining(input int node, input int link);
    logic   [     31:0] status;
    logic   [LINKS-1:0] full;
    longint             removed;
    int                 waited;
    full = '1;
    $display("link test: cycle %0d: node %0d link %0d removed and enabled again", u_env.cycle, node,
             link);
    set_link_enable(node, link, 1'b0);
    removed = u_env.cycle;
    set_link_enable(node, link, 1'b1);
    link_state(node, link, status);
    if (status[2:0] != `GSF_LINK_DRAINING)
      u_env.fail($sformatf("node %0d link %0d: state %0d after the enable bit was set again",
                           node, link, status[2:0]));
    expect_local_mask(node, full & ~(LINKS'(1) << link));
    waited = 0;
    do begin
      link_state(node, link, status);
      waited += 3;
    end while (status[2:0] == `GSF_LINK_DRAINING && waited < 40000 && !u_env.apb_dead);
    $display("link test: cycle %0d: node %0d link %0d left draining for state %0d", u_env.cycle,
             node, link, status[2:0]);
    if (status[2:0] == `GSF_LINK_UP || status[2:0] == `GSF_LINK_DOWN ||
        status[2:0] == `GSF_LINK_DRAINING)
      u_env.fail($sformatf("node %0d link %0d: state %0d after draining", node, link, status[2:0]));
    if (u_env.cycle - removed < 1024)
      u_env.fail($sformatf("node %0d link %0d drained in %0d cycles, below LOSS_TIMEOUT", node, link,
                           u_env.cycle - removed));
    u_env.wait_links_up(node, '1, 20000);
    expect_local_mask(node, full);
    wait_mask_acked(node, 20000);
    u_env.wait_cycles(4000);
  endtask

  function automatic int fabric_dropped();
    int total;
    total = 0;
    for (int port = 0; port < NODES * LINKS; port++) total += u_env.fe_count(port, FC_DROPPED);
    return total;
  endfunction

  task automatic test_link_remove_readmit();
    int dropped;
    u_env.bring_up_all();
    if (u_env.errors != 0) return;

    // Control cells sent during bring-up toward ports still training are dropped, as the
    // initial plane masks allow, so only drops after bring-up count.
    dropped = fabric_dropped();
    for (int node = 0; node < NODES; node++) u_env.src_gap[16*node+:16] = 16'd300;
    traffic_run = 1'b1;
    fork
      background_traffic(3000);
      begin
        u_env.wait_cycles(5000);
        remove_and_readmit(0, 2, -1, 0);
        remove_and_readmit(1, 1, NODES - 1, 0);
        remove_and_reenable_draining(NODES / 2, LINKS - 1);
        traffic_run = 1'b0;
      end
    join
    every_flow_traffic();
    u_env.drain(800000);
    end_checks(1'b1);
    for (int node = 0; node < NODES; node++) u_env.check_link_counters(node);

    // A cell sprayed on a removed plane would be dropped by its fabric element
    if (fabric_dropped() != dropped)
      u_env.fail($sformatf("fabric elements dropped %0d cells after bring-up", fabric_dropped() -
                           dropped));
  endtask

  // ----------------------------------------------------------------------------
  // Lane loss and re-admission
  // ----------------------------------------------------------------------------
  task automatic test_lane_loss_readmit();
    int               victim;
    int               link;
    int               port;
    int               from_before;
    int               to_before;
    logic [     31:0] status;
    logic [LINKS-1:0] full;
    victim = NODES > 1 ? 1 : 0;
    link = LINKS - 1;
    full = '1;
    u_env.bring_up_all();
    if (u_env.errors != 0) return;
    port = u_env.fabric_port(victim, link);
    for (int node = 0; node < NODES; node++) u_env.src_gap[16*node+:16] = 16'd300;
    traffic_run = 1'b1;
    fork
      background_traffic(3000);
      begin
        u_env.wait_cycles(5000);

        // Only flows to and from the victim may lose packets, and only until its resyncs end
        u_env.u_sb.open_loss_window(victim);
        $display("link test: cycle %0d: lane of node %0d link %0d lost", u_env.cycle, victim, link);
        u_env.link_alive[port] = 1'b0;
        u_env.wait_cycles(300);
        link_state(victim, link, status);
        if (status[2:0] != `GSF_LINK_DOWN || status[14:12] != 3'd1)
          u_env.fail($sformatf("node %0d link %0d status 0x%08h after lane loss", victim, link,
                               status));
        expect_local_mask(victim, full & ~(LINKS'(1) << link));
        for (int node = 0; node < NODES; node++) u_env.wait_resync_done(node, 80000);
        u_env.u_sb.close_loss_window(victim);
        $display("link test: cycle %0d: resyncs done, loss window of node %0d closed", u_env.cycle,
                 victim);

        // Lane back, link trains and rejoins the mask
        u_env.wait_cycles(3000);
        $display("link test: cycle %0d: lane of node %0d link %0d back", u_env.cycle, victim, link);
        from_before = u_env.plane_from[port];
        to_before = u_env.plane_to[port];
        u_env.link_alive[port] = 1'b1;
        u_env.wait_links_up(victim, '1, 20000);
        expect_local_mask(victim, full);
        wait_mask_acked(victim, 20000);
        u_env.wait_cycles(6000);
        if (u_env.plane_from[port] == from_before || u_env.plane_to[port] == to_before)
          u_env.fail($sformatf(
                     "node %0d link %0d re-admitted but carries no data (%0d out, %0d in)",
                     victim,
                     link,
                     u_env.plane_from[port] - from_before,
                     u_env.plane_to[port] - to_before
                     ));
        traffic_run = 1'b0;
      end
    join
    every_flow_traffic();
    u_env.drain(800000);
    end_checks_lossy();
    for (int node = 0; node < NODES; node++) begin
      check_cell_lost(node, node == victim ? LINKS'(1) << link : '0);
      expect_link_down_causes(node, node == victim ? LINKS'(1) << link : '0);
    end
    link_state(victim, link, status);
    if (status[2:0] != `GSF_LINK_UP || status[14:12] != 3'd1)
      u_env.fail($sformatf("node %0d link %0d status 0x%08h at the end", victim, link, status));
  endtask

  // ----------------------------------------------------------------------------
  // Reset of one node under traffic, APB at the first cycle after reset and init
  // ----------------------------------------------------------------------------
  task automatic test_reset_peer_access();
    int          victim;
    logic [31:0] data;
    logic        slverr;
    victim = NODES > 2 ? 2 : 0;
    u_env.bring_up_all();
    if (u_env.errors != 0) return;
    for (int node = 0; node < NODES; node++) u_env.src_gap[16*node+:16] = 16'd300;
    traffic_run = 1'b1;
    fork
      background_traffic(3000);
      begin
        u_env.wait_cycles(6000);
        u_env.u_sb.open_loss_window(victim);
        u_env.reset_assert(victim);
        u_env.wait_cycles(5);

        // Write in the cycle rst_n is first seen high, read back at once
        fork
          u_env.reset_release(victim);
          u_env.apb_access(victim, 1'b1, u_env.REG_INT_ENABLE, 32'h0000_8000, 4'hF, data, slverr);
        join
        if (slverr) u_env.fail("INT_ENABLE write in the first cycle after reset gave pslverr");
        u_env.apb_expect(victim, u_env.REG_INT_ENABLE, 32'h0000_8000, 32'hFFFF_FFFF);

        // The INIT_DONE interrupt is the first sign of the end of initialization at the ports
        if (u_env.irq[victim] === 1'b1) u_env.fail("initialization ended before it could be awaited");
        while (u_env.irq[victim] !== 1'b1) @(negedge clk);
        u_env.apb_access(victim, 1'b0, u_env.REG_STATUS, 32'd0, 4'd0, data, slverr);
        if (slverr || !data[0])
          u_env.fail($sformatf("STATUS read as initialization ends gave 0x%08h", data));
        u_env.apb_expect(victim, u_env.REG_IBUF_FREE, 32'(u_env.IBUF_CELLS - `GSF_CTRL_SLOTS),
                         32'h0000_0FFF);
        u_env.apb_expect(victim, u_env.REG_EBUF_FREE, 32'(u_env.IBUF_CELLS - `GSF_CTRL_SLOTS),
                         32'h0000_0FFF);
        u_env.apb_expect(victim, u_env.REG_EBUF_UNRESERVED, 32'(u_env.IBUF_CELLS -
                         `GSF_CTRL_SLOTS), 32'h0000_0FFF);
        u_env.apb_write(victim, u_env.REG_INT_ENABLE, 32'd0);
        u_env.apb_write(victim, u_env.REG_INT_STATUS, 32'hFFFF_FFFF);

        u_env.node_program(victim, '1);
        for (int node = 0; node < NODES; node++) begin
          u_env.wait_links_up(node, '1, 20000);
          u_env.wait_resync_done(node, 80000);
        end
        u_env.u_sb.close_loss_window(victim);
        $display("link test: cycle %0d: resyncs done, loss window of node %0d closed", u_env.cycle,
                 victim);
        u_env.wait_cycles(6000);
        traffic_run = 1'b0;
      end
    join
    every_flow_traffic();
    u_env.drain(800000);
    end_checks_lossy();
  endtask

  // ----------------------------------------------------------------------------
  // Flush held at a packet boundary, grants in flight
  // ----------------------------------------------------------------------------

  // Position of the next cell of a flow within its packet
  task automatic flow_position(input int source, input int dest, input int class_index,
                               output int offset, output int remaining);
    int flow;
    int id;
    int first;
    int last;
    flow = u_env.u_sb.flow_of(source, dest, class_index);
    u_env.u_sb.flow_locate(flow, u_env.u_sb.flow_cells_sent[flow], id, first, last);
    offset    = u_env.u_sb.flow_cells_sent[flow] - first;
    remaining = last - u_env.u_sb.flow_cells_sent[flow];
  endtask

  // Packets queued while the flush is held go with it, later ones stay, and
  // another class of the same destination is untouched. The destination's
  // shaper is turned down so that the VOQ backs up behind the flushed packet.
  task automatic test_flush_grant();
    int     source;
    int     flow;
    int     voq;
    int     offset;
    int     remaining;
    int     waited;
    int     late;
    int     held_packets;
    int     jumbo_ids    [4];
    int     expected;
    longint observed;
    source = NODES > 1 ? 1 : 0;
    u_env.bring_up_all();
    if (u_env.errors != 0) return;
    flow = u_env.u_sb.flow_of(source, 0, 0);
    voq  = u_env.id_of(0) * CLASSES;
    u_env.apb_write(0, u_env.REG_SHAPER_RATE, 32'h0000_0800);
    for (int index = 0; index < 4; index++) begin
      jumbo_ids[index] = u_env.u_sb.packets;
      u_env.send(source, 0, 0, 9216);
    end
    for (int index = 0; index < 6; index++) u_env.send(source, 0, 1, random_range(64, 1000));
    u_env.apb_write(source, u_env.REG_VOQ_SEL, 32'(voq));

    // Flush well inside the second jumbo packet, once every packet is queued
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      flow_position(source, 0, 0, offset, remaining);
    end while (!(offset >= 20 && remaining >= 120 && u_env.u_sb.flow_cells_sent[flow] > 165 &&
                 u_env.src_queued[source] == 0) && waited < 400000);
    if (waited >= 400000) begin
      u_env.fail("flushed flow never reached the middle of its second packet");
      return;
    end
    u_env.u_sb.flush_written(source, 0, 0);
    u_env.apb_write(source, u_env.REG_VOQ_CMD, 32'd4);
    u_env.wait_voq_idle(source);
    observed = u_env.u_sb.now;

    // Small packets join the held flush until its packet is nearly sent
    held_packets = 0;
    fork
      begin
        u_env.wait_cycles(u_env.u_sb.FLUSH_LATENCY);
        u_env.u_sb.flush_accepted(source, 0, 0, observed);
      end
      begin
        flow_position(source, 0, 0, offset, remaining);
        while (remaining >= 70) begin
          if (u_env.src_queued[source] == 0) begin
            u_env.send(source, 0, 0, random_range(64, 400));
            held_packets++;
          end
          u_env.wait_cycles(200);
          flow_position(source, 0, 0, offset, remaining);
        end
      end
    join
    $display("flush test: cycle %0d: %0d packets sent while the flush was held", u_env.cycle,
             held_packets);

    waited = 0;
    while (u_env.u_sb.flush_stage[flow] != u_env.u_sb.FLUSH_NONE && waited < 400000) begin
      @(posedge clk);
      waited++;
    end
    if (u_env.u_sb.flush_stage[flow] != u_env.u_sb.FLUSH_NONE)
      u_env.fail("the held flush never reached its packet boundary");
    $display("flush test: cycle %0d: boundary of packet %0d seen", u_env.cycle,
             u_env.u_sb.flush_partial[flow]);
    expected = held_packets;
    for (int index = 0; index < 4; index++)
      if (jumbo_ids[index] > u_env.u_sb.flush_partial[flow]) expected++;

    // Packets after the flush, at the default shaper rate
    u_env.wait_cycles(300);
    u_env.apb_write(0, u_env.REG_SHAPER_RATE, 32'h0000_2492);
    for (int index = 0; index < 20; index++) u_env.send(source, 0, 0, random_range(64, 3000));
    u_env.drain(800000);
    u_env.read_counter(source, u_env.REG_NODE_CNT + 12'(4 * `GSF_EV_GRANT_LATE), late);
    $display("flush test: %0d packets flushed, GRANT_LATE %0d", u_env.u_sb.flushed[source], late);
    if (u_env.u_sb.flushed[source] != expected)
      u_env.fail($sformatf("%0d packets predicted flushed, expected %0d", u_env.u_sb.flushed[source],
                           expected));
    end_checks(1'b1);
  endtask

  // ----------------------------------------------------------------------------
  // Malformed control cells
  // ----------------------------------------------------------------------------
  localparam logic [11:0] LINK_REG_RESYNC_TIMER = 12'h0CC;

  task automatic ctrl_drops(output int total);
    int value;
    total = 0;
    for (int node = 0; node < NODES; node++) begin
      u_env.read_counter(node, u_env.REG_NODE_CNT + 12'(4 * `GSF_EV_CTRL_DROP), value);
      total += value;
    end
  endtask

  // The fabric elements rewrite every mask cell of one node, first to a
  // destination that no node holds and then to 14 to 63 entries, while a
  // link of that node is removed and re-admitted under traffic. Every such
  // cell must be discarded whole and counted as CTRL_DROP, so the new mask
  // is acknowledged only after the rewrite stops.
  task automatic test_malformed_ctrl();
    int          source;
    int          link;
    int          drops_before;
    int          drops_after;
    int          mangled_before;
    int          mangled;
    logic [31:0] status;
    source = NODES > 1 ? 1 : 0;
    link = LINKS - 1;
    u_env.bring_up_all();
    if (u_env.errors != 0) return;
    for (int node = 0; node < NODES; node++) begin
      u_env.apb_write(node, LINK_REG_RESYNC_TIMER, 32'd256);
      u_env.src_gap[16*node+:16] = 16'd300;
    end
    traffic_run = 1'b1;
    fork
      background_traffic(3000);
      begin
        u_env.wait_cycles(3000);
        for (int mode = MANGLE_DEST; mode <= MANGLE_COUNT; mode++) begin
          ctrl_drops(drops_before);
          u_env.ctrl_mangled_total(mangled_before);
          u_env.fe_ctrl_mangle = mangle_build(mode, u_env.id_of(source));
          set_link_enable(source, link, mode == MANGLE_COUNT);
          if (mode == MANGLE_COUNT) u_env.wait_links_up(source, '1, 20000);
          u_env.wait_cycles(1500);
          u_env.apb_read(source, u_env.REG_STATUS, status);
          if (status[1])
            u_env.fail($sformatf("node %0d: mask acknowledged while its mask cells were malformed",
                                 source));
          u_env.fe_ctrl_mangle = 32'd0;
          u_env.ctrl_mangled_total(mangled);
          mangled -= mangled_before;
          wait_mask_acked(source, 20000);
          if (mode == MANGLE_DEST)
            wait_link_state(source, link, `GSF_LINK_DISABLED, 40000);
          u_env.wait_cycles(500);
          ctrl_drops(drops_after);
          $display("malformed_ctrl: mode %0d: %0d mask cells rewritten, CTRL_DROP rose by %0d", mode,
                   mangled, drops_after - drops_before);
          if (mangled < 2 * NODES)
            u_env.fail($sformatf("only %0d mask cells rewritten in mode %0d", mangled, mode));
          if (drops_after - drops_before != mangled)
            u_env.fail($sformatf("CTRL_DROP rose by %0d for %0d malformed control cells",
                                 drops_after - drops_before, mangled));
        end
        traffic_run = 1'b0;
      end
    join
    every_flow_traffic();
    u_env.drain(800000);
    end_checks(1'b1);
  endtask
