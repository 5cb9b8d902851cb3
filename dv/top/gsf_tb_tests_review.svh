// ============================================================================
// gsf_tb_tests_review.svh
// System tests of the design review cases
// ============================================================================

  // ----------------------------------------------------------------------------
  // Monitors
  // ----------------------------------------------------------------------------

  // Cycles in which every link of node 0 starts a cell
  int     all_starts = 0;
  int     all_starts_free = 0;
  logic   hold_last = 1'b0;

  always @(posedge clk) begin : start_monitor
    int   starts;
    logic holding;
    starts  = 0;
    holding = 1'b0;
    for (int link = 0; link < LINKS; link++) begin
      if (u_env.pcs_tx_ready[0][link] && u_env.pcs_tx_ctl[0][link] &&
          (u_env.pcs_tx_data[0][32*link+:8] == `GSF_K_DATA ||
           u_env.pcs_tx_data[0][32*link+:8] == `GSF_K_CTRL))
        starts++;
      holding |= u_env.tx_hold[u_env.fabric_port(0, link)];
    end
    if (starts == LINKS) begin
      all_starts++;
      if (!hold_last) all_starts_free++;
    end
    hold_last = holding;
  end

  // Matching control cells sent by one node, as the fabric element sees them
  int     watch_node = -1;
  int     watch_discards = 0;
  longint watch_discard_cycle = 0;
  int     watch_seen = 0;
  longint watch_seen_cycle = 0;

  always @(posedge clk) begin : control_monitor
    for (int port = 0; port < NODES * LINKS; port++) begin
      if (port % NODES == watch_node) begin
        if (u_env.fe_ctrl_discarded[port]) begin
          if (watch_discards == 0) watch_discard_cycle = u_env.cycle;
          watch_discards++;
        end else if (u_env.fe_ctrl_seen[port]) begin
          if (watch_seen == 0) watch_seen_cycle = u_env.cycle;
          watch_seen++;
        end
      end
    end
  end

  // First cycle of the NO_SLOT interrupt at node 0, once it is enabled
  localparam logic [11:0] REG_INT_ENABLE = 12'h084;
  localparam logic [31:0] INT_NO_SLOT = 32'h0000_0200;
  longint                 no_slot_cycle = 0;

  always @(posedge clk) if (u_env.irq[0] && no_slot_cycle == 0) no_slot_cycle = u_env.cycle;

  // Output of node 0, cells per source and the packet being waited for
  int     egress_packets[NODES];
  int     egress_cells = 0;
  int     awaited_id = -1;
  longint awaited_cycle = 0;
  logic   awaited_out = 1'b0;

  initial for (int node = 0; node < NODES; node++) egress_packets[node] = 0;

  always @(posedge clk) begin : egress_monitor
    if (u_env.sink_valid[0]) begin
      if (int'(u_env.sink_id[0]) == awaited_id) begin
        awaited_out   = 1'b1;
        awaited_cycle = u_env.cycle;
      end else begin
        egress_cells += packet_cells(int'(u_env.sink_length[0]));
        for (int node = 0; node < NODES; node++)
          if (u_env.id_of(node) == u_env.sink_tid[0]) egress_packets[node]++;
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Every transmitter of node 0 starts a cell in one cycle
  // ----------------------------------------------------------------------------

  // Each round holds every link of node 0 at its next cell start and lets them
  // all go in one cycle, with data queued behind every link. The longest hold
  // (200 + 32 cycles) is kept below the 256-cycle replay timeout of the fabric
  // element, because the node's ACKs wait behind the held cell.
  localparam int HOLD_ROUNDS = 12;

  task automatic test_tx_all_links_start();
    logic [LINKS-1:0] held;
    int               waited;
    int               released;
    logic             stop;
    u_env.bring_up_all();
    if (u_env.errors != 0) return;
    u_env.apb_write(0, u_env.REG_SHAPER_RATE, LINKS == 6 ? 32'h0000_6000 : 32'h0000_4000);
    all_starts = 0;
    all_starts_free = 0;
    released = 0;
    stop = 1'b0;

    fork
      begin
        while (!stop) begin
          if (u_env.src_queued[0] < 8)
            u_env.send(0, 0, random_range(0, CLASSES - 1), random_range(64, 600));
          else @(posedge clk);
        end
      end
      begin
        for (int round = 0; round < HOLD_ROUNDS && u_env.errors == 0; round++) begin
          u_env.wait_cycles(random_range(300, 700));
          for (int link = 0; link < LINKS; link++) u_env.tx_hold[u_env.fabric_port(0, link)] <= 1'b1;
          waited = 0;
          do begin
            @(posedge clk);
            waited++;
            for (int link = 0; link < LINKS; link++)
              held[link] = u_env.tx_held[u_env.fabric_port(0, link)];
          end while (held != '1 && waited < 200);
          if (held == '1) begin
            u_env.wait_cycles(32);
            released++;
          end else begin
            u_env.fail($sformatf("round %0d: links 0x%0h of node 0 reached a cell start", round, held
                       ));
          end
          for (int link = 0; link < LINKS; link++) u_env.tx_hold[u_env.fabric_port(0, link)] <= 1'b0;
        end
        stop = 1'b1;
      end
    join

    $display("tx_all_links_start: %0d releases, %0d cycles with all %0d links starting, %0d of them outside a release",
             released, all_starts, LINKS, all_starts_free);
    if (all_starts < released)
      u_env.fail($sformatf("%0d cycles with every link starting, %0d releases", all_starts, released
                 ));
    u_env.drain(200000);
    end_checks(1'b1);
  endtask

  // ----------------------------------------------------------------------------
  // Last request or last grant lost with a discarded control cell
  // ----------------------------------------------------------------------------

  // The refresh must bring the lost count back within two refresh periods,
  // because the order of examinations within a period is free, plus the
  // batching hold (CTRL_GAP) and 64 cycles for the cell to reach the fabric
  // element behind one data cell, one control cell and an LCW.
  localparam int REFRESH_CYCLES = 32'h0000_0800;
  localparam int BATCH_CYCLES = 32'h0000_0040;
  localparam int REPAIR_BOUND = 2 * REFRESH_CYCLES + BATCH_CYCLES + 64;

  task automatic lost_control_case(input int source, input int dest, input int class_index,
                                   input logic grant_case, output int discards);
    int lengths[6] = '{1000, 300, 1500, 64, 700, 2000};
    int total;
    int flow;
    int sender;
    int waited;
    total = 0;
    foreach (lengths[index]) total += packet_cells(lengths[index]);
    sender = grant_case ? dest : source;
    flow = u_env.u_sb.flow_of(source, dest, class_index);

    u_env.fe_ctrl_match = ctrl_match_build(u_env.id_of(grant_case ? source : dest),
                                           grant_case ? ENTRY_GRANT : ENTRY_REQUEST,
                                           3'(class_index), 15'(total));
    watch_node = sender;
    watch_discards = 0;
    watch_seen = 0;
    for (int link = 0; link < LINKS; link++) u_env.fe_ctrl_discard[u_env.fabric_port(sender, link)] = 1'b1;

    foreach (lengths[index]) begin
      u_env.send(source, dest, class_index, lengths[index]);
      u_env.wait_cycles(300);
    end

    waited = 0;
    while (watch_discards == 0 && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    u_env.fe_ctrl_discard = '0;
    if (watch_discards == 0) begin
      u_env.fail($sformatf("no %0s of %0d cells for class %0d left node %0d", grant_case ? "grant" :
                 "request", total, class_index, sender));
      discards = 0;
      return;
    end

    waited = 0;
    while (watch_seen == 0 && waited < 2 * REPAIR_BOUND) begin
      @(posedge clk);
      waited++;
    end
    discards = watch_discards;
    if (watch_seen == 0) begin
      u_env.fail($sformatf("%0s of %0d cells for class %0d not sent again within %0d cycles",
                           grant_case ? "grant" : "request", total, class_index, 2 * REPAIR_BOUND));
      return;
    end
    $display("lost_control_cell: %0s of %0d cells discarded at cycle %0d, sent again %0d cycles later (bound %0d), %0d of 6 packets out by then",
             grant_case ? "grant" : "request", total, watch_discard_cycle,
             watch_seen_cycle - watch_discard_cycle, REPAIR_BOUND, u_env.u_sb.flow_delivered[flow]);
    if (watch_seen_cycle - watch_discard_cycle > REPAIR_BOUND)
      u_env.fail($sformatf("lost %0s repaired after %0d cycles, bound %0d", grant_case ? "grant" :
                 "request", watch_seen_cycle - watch_discard_cycle, REPAIR_BOUND));
    if (u_env.u_sb.flow_delivered[flow] >= 6)
      u_env.fail("the flow finished before the lost count was sent again");
    u_env.drain(100000);
  endtask

  task automatic test_lost_control_cell();
    int discards_at[NODES];
    int discards;
    int value;
    u_env.bring_up_all();
    if (u_env.errors != 0) return;
    for (int node = 0; node < NODES; node++) discards_at[node] = 0;

    lost_control_case(1, 0, 1, 1'b0, discards);
    discards_at[0] += discards;
    if (u_env.errors == 0) begin
      lost_control_case(1, 0, 2, 1'b1, discards);
      discards_at[1] += discards;
    end
    watch_node = -1;
    u_env.fe_ctrl_match = 32'd0;

    u_env.drain(100000);
    end_checks(1'b1);
    for (int node = 0; node < NODES; node++) begin
      u_env.read_counter(node, u_env.REG_NODE_CNT + 12'(4 * `GSF_EV_CTRL_DROP), value);
      if (value != discards_at[node])
        u_env.fail($sformatf("node %0d CTRL_DROP %0d, expected %0d", node, value, discards_at[node]
                   ));
    end
  endtask

  // ----------------------------------------------------------------------------
  // Jumbo reservation among streams of small packets
  // ----------------------------------------------------------------------------

  // Sources 0 to 2 stream 2- to 4-cell packets into node 0 and source 3 sends
  // one 9,216-byte packet, all in class 0, while node 0 takes its output
  // slowly enough for its buffer to fill. Counted from the jumbo request,
  // node 0 may send at most its data slots (everything committed when the
  // request arrives), one 192-cell reservation of each other source ahead of
  // the jumbo in the source round-robin, and one credit of each other source
  // per grant of the jumbo (21 grants of 8 cells with WEIGHT at 1) before the
  // jumbo leaves.
  localparam int JUMBO_PACKET_CELLS = 165;
  localparam int OTHER_SOURCES = 3;
`ifdef GSF_TB_LARGE
  localparam int DATA_SLOTS = 2048 - `GSF_CTRL_SLOTS;
`else
  localparam int DATA_SLOTS = 1024 - `GSF_CTRL_SLOTS;
`endif
  localparam int ORDER_BOUND = DATA_SLOTS + OTHER_SOURCES * 192 +
      OTHER_SOURCES * 8 * ((JUMBO_PACKET_CELLS + 7) / 8);

  task automatic test_reserve_order();
    int          sent          [NODES];
    int          waited;
    int          start_cells;
    int          other_cells;
    int          value;
    logic [31:0] unreserved;
    logic [31:0] free;
    logic [31:0] least_free;
    logic [31:0] last_free;
    logic [31:0] last_unreserved;
    logic        stop;
    logic        stressed;
    logic        no_slot_shown;
    if (NODES < 4) begin
      u_env.fail("reserve_order needs four nodes");
      return;
    end
    u_env.bring_up_all();
    if (u_env.errors != 0) return;
    for (int node = 0; node < NODES; node++) sent[node] = 0;
    no_slot_cycle = 0;
    u_env.apb_write(0, REG_INT_ENABLE, INT_NO_SLOT);
    least_free = 32'hFFFF_FFFF;
    last_free = 32'd0;
    last_unreserved = 32'd0;
    no_slot_shown = 1'b0;
    u_env.sink_stall[15:0] = 16'd600;
    u_env.fe_ctrl_match = ctrl_match_build(u_env.id_of(0), ENTRY_REQUEST, 3'd0, 15'(JUMBO_PACKET_CELLS));
    watch_node = -1;
    watch_seen = 0;
    awaited_out = 1'b0;
    start_cells = 0;
    stop = 1'b0;
    stressed = 1'b0;

    fork
      begin
        while (!stop) begin
          for (int node = 0; node < OTHER_SOURCES; node++) begin
            if (u_env.src_queued[node] < 4 && sent[node] - egress_packets[node] < 150) begin
              u_env.send(node, 0, 0, random_range(64, 180));
              sent[node]++;
            end
          end
          @(posedge clk);
        end
      end
      begin
        // Egress space at node 0 while it fills, and at the first NO_SLOT drop
        waited = 0;
        do begin
          u_env.wait_cycles(40);
          waited += 40;
          u_env.apb_read(0, u_env.REG_EBUF_UNRESERVED, unreserved);
          u_env.apb_read(0, u_env.REG_EBUF_FREE, free);
          if (free < least_free) least_free = free;
          if (no_slot_cycle != 0 && !no_slot_shown) begin
            no_slot_shown = 1'b1;
            $display("reserve_order: NO_SLOT at node 0 in cycle %0d, EBUF_FREE %0d then %0d, EBUF_UNRESERVED %0d then %0d",
                     no_slot_cycle, last_free, free, last_unreserved, unreserved);
          end
          last_free = free;
          last_unreserved = unreserved;
        end while (unreserved >= JUMBO_PACKET_CELLS && waited < 100000);
        $display("reserve_order: least EBUF_FREE at node 0 while it filled %0d", least_free);
        if (unreserved >= JUMBO_PACKET_CELLS) begin
          u_env.fail($sformatf("node 0 unreserved space still %0d after %0d cycles", unreserved,
                               waited));
        end else begin
          stressed = 1'b1;
          $display("reserve_order: %0d cells unreserved at node 0 when the jumbo packet is sent",
                   unreserved);
          watch_node = 3;
          awaited_id = u_env.u_sb.packets;
          u_env.send(3, 0, 0, 9216);
          while (watch_seen == 0 && !awaited_out) @(posedge clk);
          start_cells = egress_cells;
          while (!awaited_out && egress_cells - start_cells <= ORDER_BOUND) @(posedge clk);
        end
        stop = 1'b1;
      end
    join

    if (stressed) begin
      other_cells = egress_cells - start_cells;
      $display("reserve_order: jumbo request seen at cycle %0d, %0d cells of other flows out before the jumbo packet (bound %0d)",
               watch_seen_cycle, other_cells, ORDER_BOUND);
      if (!awaited_out)
        u_env.fail($sformatf("jumbo packet still held after %0d cells of other flows, bound %0d",
                             other_cells, ORDER_BOUND));
    end
    for (int node = 0; node < OTHER_SOURCES; node++)
      $display("reserve_order: source %0d sent %0d small packets", node, sent[node]);
    if (no_slot_cycle != 0)
      $display("reserve_order: first NO_SLOT interrupt at node 0 in cycle %0d", no_slot_cycle);
    u_env.read_counter(0, u_env.REG_NODE_CNT + 12'(4 * `GSF_EV_RESERVE_WAIT), value);
    $display("reserve_order: node 0 RESERVE_WAIT %0d", value);

    u_env.apb_write(0, REG_INT_ENABLE, 32'd0);
    u_env.sink_stall[15:0] = 16'd0;
    watch_node = -1;
    u_env.fe_ctrl_match = 32'd0;
    u_env.drain(400000);
    end_checks(1'b1);
  endtask
