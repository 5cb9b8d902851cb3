// ============================================================================
// gsf_tb_tests_deadlock.svh
// Control cell progress under repeated resyncs
// ============================================================================

  localparam int DL_ROUNDS            = 30;
  localparam int DL_CTRL_GAP          = 255;
  localparam int DL_RESYNC_TIMER      = 64;
  localparam int DL_LOSS_TIMEOUT      = 512;
  localparam int DL_PAIR_LOSS_TIMEOUT = 1024;
  localparam int DL_PAIR_CYCLES       = 80000;

  // Six messages of a resync reach their peer within LOSS_TIMEOUT each and
  // the drain takes at most twice LOSS_TIMEOUT plus one timer period. Four
  // more timer periods cover freeze, state and resync request cells that a
  // full control cell queue discards and the owner repeats.
  function automatic int dl_resync_bound(input int loss_timeout, input int resync_timer);
    return 8 * loss_timeout + 5 * (resync_timer + 1);
  endfunction

  // Fresh request, its grant and the first cell, each within LOSS_TIMEOUT
  function automatic int dl_restart_bound(input int loss_timeout, input int resync_timer);
    return 4 * loss_timeout + resync_timer + 1;
  endfunction

  // ----------------------------------------------------------------------------
  // Control cells of node 0 at the planes
  // ----------------------------------------------------------------------------
  longint dl_last_to_peer = 0;
  longint dl_last_to_self = 0;
  int     dl_cells_to_peer = 0;
  int     dl_cells_to_self = 0;

  for (genvar plane = 0; plane < LINKS; plane++) begin : g_dl_watch
    always @(posedge clk) begin
      logic [511:0] frame;
      for (int port = 0; port < NODES; port++) begin
        if (u_env.g_plane[plane].u_fe.cell_out_valid[port]) begin
          frame = u_env.g_plane[plane].u_fe.cell_out[512*port+:512];
          if (frame[`GSF_HDR_DELIM] == `GSF_K_CTRL && frame[`GSF_HDR_SRC] == u_env.id_of(0)) begin
            if (frame[`GSF_HDR_DEST] == PEER_ID) begin
              dl_last_to_peer = u_env.cycle;
              dl_cells_to_peer++;
            end else if (frame[`GSF_HDR_DEST] == u_env.id_of(0)) begin
              dl_last_to_self = u_env.cycle;
              dl_cells_to_self++;
            end
          end
        end
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Traffic
  // ----------------------------------------------------------------------------
  logic dl_load_run = 1'b0;

  // Node 0 at the full port rate, three packets in four for the peer. Its own
  // packets may be dropped at the ingress while grants to the peer stop.
  task automatic dl_node_load();
    while (dl_load_run) begin
      if (u_env.src_queued[0] < 8) begin
        if (random_range(0, 3) != 0) begin
          u_env.send_to_id(0, PEER_ID, 3'(random_range(0, CLASSES - 1)), random_range(64, 700));
        end else begin
          u_env.u_sb.refusal_allowed = 1'b1;
          u_env.send(0, 0, random_range(0, CLASSES - 1), random_range(64, 700));
          u_env.u_sb.refusal_allowed = 1'b0;
        end
      end
      @(posedge clk);
    end
  endtask

  // The peer keeps packets waiting in every class
  task automatic dl_peer_load();
    while (dl_load_run) begin
      for (int class_index = 0; class_index < CLASSES; class_index++) begin
        while (peer_queue[class_index].size() < 3)
          peer_queue_packet(class_index, random_range(64, 700));
      end
      @(posedge clk);
    end
  endtask

  function automatic int dl_peer_rx_cells();
    int total;
    total = 0;
    for (int class_index = 0; class_index < CLASSES; class_index++)
      total += peer_rx_cells[class_index];
    return total;
  endfunction

  function automatic int dl_peer_rx_packets();
    int total;
    total = 0;
    for (int class_index = 0; class_index < CLASSES; class_index++)
      total += peer_rx_packets[class_index];
    return total;
  endfunction

  function automatic int dl_peer_dequeued();
    int total;
    total = 0;
    for (int class_index = 0; class_index < CLASSES; class_index++)
      total += peer_dequeued[class_index];
    return total;
  endfunction

  // ----------------------------------------------------------------------------
  // Diagnosis
  // ----------------------------------------------------------------------------
  localparam int    DL_REPORTED[8] = '{
      `GSF_EV_PKT_IN, `GSF_EV_DROP_NOBUF, `GSF_EV_PKT_OUT, `GSF_EV_CTRL_TX,
      `GSF_EV_CTRL_RX, `GSF_EV_CTRL_DROP, `GSF_EV_RESYNC, `GSF_EV_STALE_EPOCH
  };
  localparam string DL_REPORTED_NAMES[8] = '{
      "PKT_IN", "DROP_NOBUF", "PKT_OUT", "CTRL_TX", "CTRL_RX", "CTRL_DROP", "RESYNC", "STALE_EPOCH"
  };

  task automatic dl_report(input int node, input string step);
    int          value;
    logic [31:0] low;
    logic [31:0] high;
    string       text;
    u_env.apb_read(node, u_env.REG_PEER_RESYNC_LO, low);
    u_env.apb_read(node, u_env.REG_PEER_RESYNC_HI, high);
    text = $sformatf("%0s: cycle %0d: node %0d PEER_RESYNC 0x%08h%08h", step, u_env.cycle, node,
                     high, low);
    foreach (DL_REPORTED[index]) begin
      u_env.read_counter(node, u_env.REG_NODE_CNT + 12'(4 * DL_REPORTED[index]), value);
      text = {text, $sformatf(" %0s %0d", DL_REPORTED_NAMES[index], value)};
    end
    $display("%0s", text);
  endtask

  task automatic dl_peer_report(input string step);
    $display("%0s: cycle %0d: peer owner state %0d epoch %0d freeze %0d dones sent %0d, source frozen 0x%02h copy %0d dones taken %0d states sent %0d",
             step, u_env.cycle, peer_own_state, peer_epoch, peer_freeze_epoch, peer_dones_sent,
             peer_frozen, peer_copy, peer_dones_taken, peer_states_sent);
    $display("%0s: last control cell of node 0 to the peer at cycle %0d (%0d cells), to itself at cycle %0d (%0d cells)",
             step, dl_last_to_peer, dl_cells_to_peer, dl_last_to_self, dl_cells_to_self);
  endtask

  // ----------------------------------------------------------------------------
  // Rounds of freezes and resync requests from a scripted peer
  // ----------------------------------------------------------------------------
  task automatic dl_read_resync(input int node, output logic [63:0] value);
    logic [31:0] low;
    logic [31:0] high;
    u_env.apb_read(node, u_env.REG_PEER_RESYNC_LO, low);
    u_env.apb_read(node, u_env.REG_PEER_RESYNC_HI, high);
    value = {high, low};
  endtask

  // Kind 0 freezes node 0, kind 1 asks node 0 for a resync, kind 2 does both
  task automatic dl_peer_round(input int round, output logic stuck);
    int          kind;
    int          owner_before;
    int          source_before;
    int          bound;
    int          cells_before;
    int          dequeued_before;
    longint      start;
    longint      ended;
    logic        owner_open;
    logic        source_open;
    logic [63:0] resync;
    stuck = 1'b0;
    kind = random_range(0, 2);
    bound = dl_resync_bound(DL_LOSS_TIMEOUT, DL_RESYNC_TIMER);
    owner_before = peer_dones_sent;
    source_before = peer_dones_taken;
    peer_drain = DL_LOSS_TIMEOUT + random_range(0, 200);
    start = u_env.cycle;
    if (kind != 1) peer_resync_start();
    if (kind != 0) peer_ask();

    // Both resyncs over at the peer, then PEER_RESYNC clear at node 0
    do begin
      @(posedge clk);
      owner_open = kind != 1 && (peer_own_state != PEER_OWN_RUN || peer_dones_sent == owner_before);
      source_open = kind != 0 && (peer_dones_taken == source_before || peer_frozen != 8'd0);
    end while ((owner_open || source_open) && u_env.cycle - start < longint'(bound));
    do dl_read_resync(0, resync);
    while (resync != 64'd0 && u_env.cycle - start < longint'(bound));
    ended = u_env.cycle;
    $display("dl: cycle %0d: round %0d kind %0d over after %0d cycles (drain %0d)", ended, round,
             kind, ended - start, peer_drain);
    if (owner_open || source_open || resync != 64'd0) begin
      u_env.fail($sformatf("round %0d kind %0d: resync %0s not over within %0d cycles of cycle %0d",
                           round, kind, owner_open ? "of node 0 to peer" :
                           source_open ? "of peer to node 0" : "at node 0 (PEER_RESYNC)", bound,
                           start));
      stuck = 1'b1;
      return;
    end

    // Data cells again both ways between node 0 and the peer
    cells_before = dl_peer_rx_cells();
    dequeued_before = dl_peer_dequeued();
    bound = dl_restart_bound(DL_LOSS_TIMEOUT, DL_RESYNC_TIMER);
    while ((dl_peer_rx_cells() == cells_before || dl_peer_dequeued() == dequeued_before) &&
           u_env.cycle - ended < longint'(bound))
      @(posedge clk);
    if (dl_peer_rx_cells() == cells_before || dl_peer_dequeued() == dequeued_before) begin
      u_env.fail($sformatf("round %0d: within %0d cycles of the resync, %0d cells node 0 to peer and %0d cells peer to node 0",
                           round, bound, dl_peer_rx_cells() - cells_before,
                           dl_peer_dequeued() - dequeued_before));
      stuck = 1'b1;
    end
  endtask

  task automatic test_peer_resync_storm();
    int   tx_last;
    int   rx_last;
    int   value;
    int   waited;
    int   offered;
    int   queued;
    int   nobuf;
    logic stuck;
    peer_rules_on = 1'b1;
    peer_rx_sprayed = 1'b1;
    if ($test$plusargs("cell_log")) begin
      peer_log = 1'b1;
      cell_log = 1'b1;
    end
    peer_delay_min = 4;
    peer_delay_max = 8;
    peer_bring_up(DL_RESYNC_TIMER, DL_CTRL_GAP, DL_LOSS_TIMEOUT);
    if (u_env.errors != 0) return;
    node_counter(`GSF_EV_CTRL_TX, tx_last);
    node_counter(`GSF_EV_CTRL_RX, rx_last);

    dl_load_run = 1'b1;
    stuck = 1'b0;
    fork
      dl_node_load();
      dl_peer_load();
      begin
        for (int round = 0; round < DL_ROUNDS && !stuck; round++) begin
          u_env.wait_cycles(random_range(0, 1000));
          dl_peer_round(round, stuck);

          // Control cells both ways since the last round
          node_counter(`GSF_EV_CTRL_TX, value);
          if (value <= tx_last) begin
            u_env.fail($sformatf("round %0d: CTRL_TX stayed at %0d", round, value));
            stuck = 1'b1;
          end
          tx_last = value;
          node_counter(`GSF_EV_CTRL_RX, value);
          if (value <= rx_last) begin
            u_env.fail($sformatf("round %0d: CTRL_RX stayed at %0d", round, value));
            stuck = 1'b1;
          end
          rx_last = value;
          if (stuck) begin
            dl_report(0, "dl");
            dl_peer_report("dl");
          end
        end
        dl_load_run = 1'b0;
      end
    join
    if (stuck) return;
    dl_report(0, "dl: load off");

    // Drain both directions
    ports_wait_input_idle(0, 20000);
    waited = 0;
    while ((u_env.scripted_out[0] < peer_sent_packets ||
            u_env.u_sb.outstanding() != 0) && waited < 200000) begin
      u_env.wait_cycles(256);
      waited += 256;
    end
    u_env.drain(20000);
    dl_report(0, "dl: drained");
    dl_peer_report("dl: drained");

    if (u_env.scripted_out[0] != peer_sent_packets || u_env.scripted_bad[0] != 0)
      u_env.fail($sformatf("%0d of %0d packets of the peer out, %0d bad", u_env.scripted_out[0],
                           peer_sent_packets, u_env.scripted_bad[0]));

    // Every packet queued at node 0 left, to the peer or to itself
    node_counter(`GSF_EV_PKT_IN, queued);
    node_counter(`GSF_EV_DROP_NOBUF, nobuf);
    offered = u_env.u_sb.offered[0];
    if (queued + nobuf != offered)
      u_env.fail($sformatf("node 0 PKT_IN %0d plus DROP_NOBUF %0d, %0d packets offered", queued,
                           nobuf, offered));
    if (queued != u_env.u_sb.delivered[0] + dl_peer_rx_packets())
      u_env.fail($sformatf("node 0 PKT_IN %0d, %0d packets out to itself and %0d at the peer",
                           queued, u_env.u_sb.delivered[0], dl_peer_rx_packets()));
    for (int event_index = `GSF_EV_CRC_BAD; event_index <= `GSF_EV_LOST; event_index++) begin
      node_counter(event_index, value);
      if (value != 0) u_env.fail($sformatf("node 0 node event %0d counted %0d", event_index, value));
    end
    u_env.u_sb.final_check();
    u_env.check_fabric();
    u_env.check_idle_space(0);
  endtask

  // ----------------------------------------------------------------------------
  // Two large nodes, lane losses and resets of node 1
  // ----------------------------------------------------------------------------
  task automatic dl_pair_timers(input int node);
    u_env.apb_write(node, RS_REG_RESYNC_TIMER, 32'(DL_RESYNC_TIMER));
    u_env.apb_write(node, RS_REG_CTRL_GAP, 32'(DL_CTRL_GAP));
    u_env.apb_write(node, u_env.REG_LOSS_TIMEOUT, 32'(DL_PAIR_LOSS_TIMEOUT));
  endtask

  // Timers are written before CTRL.ENABLE so that the first resync runs with them
  task automatic dl_pair_program(input int node, input logic [NODES-1:0] active);
    logic [63:0] mask;
    mask = ports_present(active);
    u_env.wait_init_done(node);
    u_env.apb_write(node, u_env.REG_NODE_ID, {26'd0, u_env.id_of(node)});
    u_env.apb_write(node, u_env.REG_PEER_PRESENT_LO, mask[31:0]);
    u_env.apb_write(node, u_env.REG_PEER_PRESENT_HI, mask[63:32]);
    dl_pair_timers(node);
    u_env.apb_write(node, u_env.REG_LINK_ENABLE, '1);
    u_env.apb_write(node, u_env.REG_CTRL, 32'd1);
    u_env.node_enabled[node] = 1'b1;
  endtask

  task automatic test_pair_resync_storm();
    logic [NODES-1:0] active;
    logic [     63:0] resync;
    int               bound;
    int               tx_before[2];
    int               rx_before[2];
    int               value;
    int               resets;
    longint           start;
    active = NODES'(3);
    for (int node = 0; node < NODES; node++) begin
      u_env.reset_assert(node);
      u_env.u_sb.node_present[node] = active[node];
    end
    u_env.wait_cycles(8);
    for (int node = 0; node < 2; node++) u_env.reset_release(node);
    for (int node = 0; node < 2; node++) dl_pair_program(node, active);
    for (int node = 0; node < 2; node++) u_env.wait_links_up(node, '1, 20000);
    for (int node = 0; node < 2; node++) u_env.wait_resync_done(node, 40000);
    if (u_env.errors != 0) return;

    // Full rate both ways with lanes failing and node 1 reset now and then
    u_env.u_sb.loss_allowed = 1'b1;
    ports_cross = 1'b1;
    ports_load_run = 1'b1;
    ports_lanes_run = 1'b1;
    resets = 0;
    start = u_env.cycle;
    fork
      ports_load(active, 64, 1518, 8);
      ports_lane_losses();
      begin
        while (u_env.cycle - start < longint'(DL_PAIR_CYCLES)) begin
          u_env.wait_cycles(random_range(8000, 20000));
          $display("dl: cycle %0d: node 1 reset", u_env.cycle);
          u_env.u_sb.open_loss_window(1);
          u_env.reset_node(1, random_range(1, 5));
          dl_pair_program(1, active);
          u_env.u_sb.close_loss_window(1);
          resets++;
        end
        ports_lanes_run = 1'b0;
        ports_load_run = 1'b0;
      end
    join
    for (int node = 0; node < 2; node++) begin
      u_env.wait_links_up(node, '1, 20000);
      dl_report(node, "dl: disturbances over");
    end

    // Every resync over within the bound once lanes stay up
    bound = dl_resync_bound(DL_PAIR_LOSS_TIMEOUT, DL_RESYNC_TIMER);
    start = u_env.cycle;
    for (int node = 0; node < 2; node++) begin
      do dl_read_resync(node, resync);
      while (resync != 64'd0 && u_env.cycle - start < longint'(bound));
      if (resync != 64'd0)
        u_env.fail($sformatf("node %0d: PEER_RESYNC 0x%016h %0d cycles after the last disturbance",
                             node, resync, u_env.cycle - start));
    end

    // Packets of the disturbed run leave, or are lost, and free the ingress
    u_env.drain(200000);
    for (int node = 0; node < 2; node++) begin
      u_env.apb_expect(node, u_env.REG_IBUF_FREE, 32'(u_env.IBUF_CELLS - `GSF_CTRL_SLOTS),
                       32'h0000_0FFF);
      node_counter_of(node, `GSF_EV_CTRL_TX, tx_before[node]);
      node_counter_of(node, `GSF_EV_CTRL_RX, rx_before[node]);
    end

    // Fresh packets both ways must all arrive
    u_env.u_sb.loss_allowed = 1'b0;
    for (int index = 0; index < 40; index++) begin
      u_env.send(0, 1, random_range(0, CLASSES - 1), random_range(64, 1518));
      u_env.send(1, 0, random_range(0, CLASSES - 1), random_range(64, 1518));
    end
    u_env.drain(200000);
    for (int node = 0; node < 2; node++) begin
      node_counter_of(node, `GSF_EV_CTRL_TX, value);
      if (value <= tx_before[node])
        u_env.fail($sformatf("node %0d CTRL_TX stayed at %0d with fresh packets", node, value));
      node_counter_of(node, `GSF_EV_CTRL_RX, value);
      if (value <= rx_before[node])
        u_env.fail($sformatf("node %0d CTRL_RX stayed at %0d with fresh packets", node, value));
      dl_report(node, "dl: drained");
    end
    $display("dl: %0d resets of node 1", resets);
    ports_end_checks(active, 1'b0);
  endtask

  task automatic node_counter_of(input int node, input int event_index, output int value);
    u_env.read_counter(node, u_env.REG_NODE_CNT + 12'(4 * event_index), value);
  endtask
