  // ============================================================================
  // gsf_tb_tests_ingress.svh
  // Admission, drop hand-over and unreachable destinations
  // ============================================================================

  // ----------------------------------------------------------------------------
  // Helpers
  // ----------------------------------------------------------------------------
  task automatic ingress_voq_read(input int node, input int voq, output int threshold,
                                  output int occupancy);
    logic [31:0] data;
    u_env.apb_write(node, u_env.REG_VOQ_SEL, 32'(voq));
    u_env.apb_write(node, u_env.REG_VOQ_CMD, 32'd1);
    u_env.wait_voq_idle(node);
    u_env.apb_read(node, u_env.REG_VOQ_DATA, data);
    threshold = int'(data[15:0]);
    u_env.apb_read(node, u_env.REG_VOQ_OCC, data);
    occupancy = int'(data[15:0]);
  endtask

  task automatic ingress_threshold(input int node, input int voq, input int threshold);
    u_env.apb_write(node, u_env.REG_VOQ_SEL, 32'(voq));
    u_env.apb_write(node, u_env.REG_VOQ_DATA, 32'(threshold));
    u_env.apb_write(node, u_env.REG_VOQ_CMD, 32'd2);
    u_env.wait_voq_idle(node);
  endtask

  task automatic ingress_flush(input int node, input int voq);
    u_env.apb_write(node, u_env.REG_VOQ_SEL, 32'(voq));
    u_env.apb_write(node, u_env.REG_VOQ_CMD, 32'd4);
    u_env.wait_voq_idle(node);
  endtask

  // Longest run of cycles with tready low while a started packet offers a beat
  int ingress_stall_run[NODES];
  int ingress_stall_worst[NODES];
  logic ingress_in_packet[NODES];

  initial begin
    for (int node = 0; node < NODES; node++) begin
      ingress_stall_run[node]   = 0;
      ingress_stall_worst[node] = 0;
      ingress_in_packet[node]   = 1'b0;
    end
  end

  always @(posedge clk) begin
    for (int node = 0; node < NODES; node++) begin
      if (!u_env.node_rst_n[node]) begin
        ingress_in_packet[node] = 1'b0;
        ingress_stall_run[node] = 0;
      end else begin
        if (ingress_in_packet[node] && u_env.s_axis_tvalid[node] && !u_env.s_axis_tready[node])
        begin
          ingress_stall_run[node]++;
          if (ingress_stall_run[node] > ingress_stall_worst[node])
            ingress_stall_worst[node] = ingress_stall_run[node];
        end else begin
          ingress_stall_run[node] = 0;
        end
        if (u_env.s_axis_tvalid[node] && u_env.s_axis_tready[node])
          ingress_in_packet[node] = !u_env.s_axis_tlast[node];
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Admission sees the packet accepted just before
  // ----------------------------------------------------------------------------
  // The destination is absent, so nothing leaves the VOQ. Packets of 64 bytes
  // take two cells, and the seventh finds 12 cells against a threshold of 11.
  task automatic test_admission_back_to_back();
    int voq;
    int threshold;
    int occupancy;
    int refused;
    logic [5:0] absent;
    u_env.bring_up_all();
    if (u_env.errors != 0) return;
    absent = 6'((u_env.id_of(0) + 2) % u_env.BUILD_NODES);
    voq = int'(absent) * CLASSES;
    ingress_threshold(0, voq, 11);
    for (int index = 0; index < 20; index++) u_env.send_to_id(0, absent, 3'd0, 64);
    u_env.wait_cycles(3000);
    ingress_voq_read(0, voq, threshold, occupancy);
    u_env.read_counter(0, u_env.REG_NODE_CNT + 12'(4 * `GSF_EV_DROP_REFUSED), refused);
    $display("admission_back_to_back: threshold %0d, VOQ_OCC %0d, DROP_REFUSED %0d", threshold,
             occupancy, refused);
    if (occupancy != 12 || refused != 14)
      u_env.fail($sformatf("VOQ_OCC %0d and DROP_REFUSED %0d, expected 12 and 14", occupancy,
                           refused));

    // Jumbo packets back to back: the second is refused at 166 cells
    ingress_flush(0, voq);
    ingress_threshold(0, voq, 100);
    for (int index = 0; index < 4; index++) u_env.send_to_id(0, absent, 3'd0, 9216);
    u_env.wait_cycles(8000);
    ingress_voq_read(0, voq, threshold, occupancy);
    u_env.read_counter(0, u_env.REG_NODE_CNT + 12'(4 * `GSF_EV_DROP_REFUSED), refused);
    $display("admission_back_to_back: jumbo VOQ_OCC %0d, DROP_REFUSED %0d", occupancy, refused);
    if (occupancy != 165 || refused != 17)
      u_env.fail($sformatf("jumbo VOQ_OCC %0d and DROP_REFUSED %0d, expected 165 and 17",
                           occupancy, refused));
    ingress_flush(0, voq);
    ingress_threshold(0, voq, u_env.IBUF_CELLS);
    u_env.send(0, 0, 0, 200);
    u_env.drain(100000);
    end_checks_lossy();
  endtask

  // ----------------------------------------------------------------------------
  // Dropped packets never hold the input
  // ----------------------------------------------------------------------------
  task automatic test_drop_handover();
    u_env.bring_up_all();
    if (u_env.errors != 0) return;
    for (int round = 0; round < 3; round++) begin
      u_env.send(0, 0, 0, 9217 + 40 * round);
      u_env.send(0, 0, 1, 56);
      u_env.send(0, 0, 2, 63);
      u_env.send(0, 0, 3 % CLASSES, 328);
      u_env.send(0, 0, 0, 200);
      u_env.send(0, 0, 1, 5);
      u_env.send(0, 0, 1, 300);
      for (int index = 0; index < 12; index++)
        u_env.send(0, 0, random_range(0, CLASSES - 1), (index % 3 == 0) ? random_range(1, 8) :
                   random_range(25, 63));
      u_env.send(0, 0, 2, 9300);
      u_env.send(0, 0, 2, 1500);
      u_env.send(0, 0, 3 % CLASSES, 64);
    end
    u_env.drain(400000);
    $display("drop_handover: longest tready low inside a packet %0d cycles",
             ingress_stall_worst[0]);
    if (ingress_stall_worst[0] > 1)
      u_env.fail($sformatf("s_axis_tready low for %0d cycles in a row inside a packet",
                           ingress_stall_worst[0]));
    end_checks(1'b1);
  endtask

  // Runts of two beats ahead of long packets
  task automatic test_drop_handover_short();
    u_env.bring_up_all();
    if (u_env.errors != 0) return;
    for (int index = 0; index < 20; index++) begin
      u_env.send(0, 0, random_range(0, CLASSES - 1), random_range(9, 16));
      u_env.send(0, 0, random_range(0, CLASSES - 1), random_range(200, 1500));
    end
    u_env.drain(400000);
    $display("drop_handover_short: longest tready low inside a packet %0d cycles",
             ingress_stall_worst[0]);
    if (ingress_stall_worst[0] > 1)
      u_env.fail($sformatf("s_axis_tready low for %0d cycles in a row inside a packet",
                           ingress_stall_worst[0]));
    end_checks(1'b1);
  endtask

  // Runts of one to eight beats, refused or not, between long packets and
  // giants. The VOQ of an absent destination refuses every packet, so each
  // packet of 64 bytes or more sent there counts as DROP_REFUSED and each
  // runt as DROP_RUNT.
  task automatic test_drop_handover_refused();
    logic [5:0] absent;
    int voq;
    int refused;
    int nobuf;
    int expect_refused;
    u_env.bring_up_all();
    if (u_env.errors != 0) return;
    absent = 6'((u_env.id_of(0) + 2) % u_env.BUILD_NODES);
    voq = int'(absent) * CLASSES;
    ingress_threshold(0, voq, 0);
    expect_refused = 0;
    for (int round = 0; round < 30; round++) begin
      u_env.send_to_id(0, absent, 3'd0, random_range(17, 24));
      u_env.send(0, 0, random_range(0, CLASSES - 1), random_range(200, 1500));
      u_env.send_to_id(0, absent, 3'd0, random_range(9, 63));
      u_env.send(0, 0, random_range(0, CLASSES - 1), random_range(9, 63));
      u_env.send_to_id(0, absent, 3'd0, random_range(64, 700));
      expect_refused++;
      u_env.send(0, 0, random_range(0, CLASSES - 1), random_range(1, 63));
      u_env.send_to_id(0, absent, 3'd0, random_range(1, 63));
      if (round % 5 == 0) u_env.send(0, 0, random_range(0, CLASSES - 1), 9217 + round);
      u_env.send(0, 0, random_range(0, CLASSES - 1), random_range(64, 300));
    end
    u_env.drain(400000);
    $display("drop_handover_refused: longest tready low inside a packet %0d cycles",
             ingress_stall_worst[0]);
    if (ingress_stall_worst[0] > 1)
      u_env.fail($sformatf("s_axis_tready low for %0d cycles in a row inside a packet",
                           ingress_stall_worst[0]));
    u_env.read_counter(0, u_env.REG_NODE_CNT + 12'(4 * `GSF_EV_DROP_REFUSED), refused);
    u_env.read_counter(0, u_env.REG_NODE_CNT + 12'(4 * `GSF_EV_DROP_NOBUF), nobuf);
    $display("drop_handover_refused: DROP_REFUSED %0d, expected %0d", refused, expect_refused);
    if (refused != expect_refused || nobuf != 0)
      u_env.fail($sformatf("DROP_REFUSED %0d and DROP_NOBUF %0d, expected %0d and 0", refused,
                           nobuf, expect_refused));
    u_env.u_sb.final_check();
    u_env.check_fabric();
    u_env.check_node_counters(0, 1'b0);
    u_env.check_idle_space(0);
  endtask

  // ----------------------------------------------------------------------------
  // A destination that no link reaches holds up no other
  // ----------------------------------------------------------------------------
  // Node 1 keeps plane 2 alone, then node 0 loses its lane on plane 2. Node 0
  // and node 1 can no longer reach each other, and every other relation must
  // end its resync and carry traffic while the lane stays down.
  task automatic wait_resync_except(input int node, input int peer, input int cycles);
    logic [31:0] low;
    logic [31:0] high;
    logic [63:0] others;
    int waited;
    others = u_env.present_mask();
    others[u_env.id_of(peer)] = 1'b0;
    waited = 0;
    do begin
      u_env.apb_read(node, u_env.REG_PEER_RESYNC_LO, low);
      u_env.apb_read(node, u_env.REG_PEER_RESYNC_HI, high);
      waited += 8;
    end while ((({high, low} & others) != 0) && waited < cycles && !u_env.apb_dead);
    if (({high, low} & others) != 0)
      u_env.fail($sformatf("node %0d: resync still running with 0x%016h after %0d cycles", node,
                           {high, low} & others, waited));
    else
      $display("unreachable_peer: cycle %0d: node %0d resyncs done but with node %0d",
               u_env.cycle, node, peer);
  endtask

  task automatic test_unreachable_peer();
    int lone;
    int plane;
    int port;
    int waiting;
    lone  = 1;
    plane = 2;
    u_env.bring_up_all();
    if (u_env.errors != 0) return;

    // Node 1 keeps one plane
    for (int link = 0; link < LINKS; link++) if (link != plane) set_link_enable(lone, link, 1'b0);
    wait_mask_acked(lone, 20000);
    for (int link = 0; link < LINKS; link++)
      if (link != plane) wait_link_state(lone, link, `GSF_LINK_DISABLED, 40000);
    u_env.wait_cycles(2000);

    // Traffic between every pair, then the lane of node 0 on that plane goes
    for (int node = 0; node < NODES; node++) u_env.src_gap[16*node+:16] = 16'd300;
    traffic_run = 1'b1;
    fork
      background_traffic(2000);
      begin
        u_env.wait_cycles(4000);
        u_env.u_sb.open_loss_window(lone);
        u_env.u_sb.mark_all_lossy();
        port = u_env.fabric_port(0, plane);
        $display("unreachable_peer: cycle %0d: lane of node 0 link %0d lost", u_env.cycle, plane);
        u_env.link_alive[port] = 1'b0;
        u_env.wait_cycles(300);
        u_env.u_sb.mark_all_lossy();
        for (int node = 0; node < NODES; node++)
          if (node != lone) wait_resync_except(node, lone, 80000);
        traffic_run = 1'b0;
      end
    join
    u_env.wait_cycles(2000);
    u_env.u_sb.mark_all_lossy();

    // Fresh packets between the nodes that still reach each other
    for (int round = 0; round < 4; round++) begin
      for (int source = 0; source < NODES; source++) begin
        for (int dest = 0; dest < NODES; dest++) begin
          if (source != lone && dest != lone)
            u_env.send(source, dest, random_range(0, CLASSES - 1), random_range(64, 1500));
        end
      end
    end
    u_env.drain(200000);
    waiting = u_env.u_sb.outstanding();
    $display("unreachable_peer: cycle %0d: %0d packets between reachable nodes outstanding",
             u_env.cycle, waiting);
    if (waiting != 0)
      u_env.fail($sformatf("%0d packets between reachable nodes not delivered", waiting));

    // Lane and planes back, and every flow again
    u_env.link_alive[port] = 1'b1;
    u_env.wait_links_up(0, '1, 20000);
    for (int link = 0; link < LINKS; link++) if (link != plane) set_link_enable(lone, link, 1'b1);
    u_env.wait_links_up(lone, '1, 20000);
    for (int node = 0; node < NODES; node++) u_env.wait_resync_done(node, 80000);
    u_env.u_sb.close_loss_window(lone);
    every_flow_traffic();
    u_env.drain(800000);
    end_checks_lossy();
  endtask
