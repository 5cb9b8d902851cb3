// ============================================================================
// gsf_tb_tests_resync.svh
// System tests of control cells and resync
// ============================================================================

  localparam logic [11:0] RS_REG_RESYNC_TIMER = 12'h0CC;
  localparam logic [11:0] RS_REG_CTRL_GAP = 12'h0D0;
  localparam int          RS_CELL_FAULTS_SHOWN = 12;

  // ----------------------------------------------------------------------------
  // Control cell monitor
  // ----------------------------------------------------------------------------

  // Every control cell that a plane accepts from a node, checked against the
  // entry rules, and the entries of each type counted per source node
  int     cell_faults = 0;
  int     cells_watched = 0;
  int     entries_seen[64*8];
  int     ctrl_cells_seen[64];
  logic   cell_log = 1'b0;

  initial for (int index = 0; index < 64 * 8; index++) entries_seen[index] = 0;
  initial for (int index = 0; index < 64; index++) ctrl_cells_seen[index] = 0;

  function automatic string cell_text(input logic [511:0] frame);
    string text;
    text = $sformatf("op %0d from %0d to %0d entries %0d w0 %08h:", frame[`GSF_HDR_CLASS],
                     frame[`GSF_HDR_SRC], frame[`GSF_HDR_DEST], frame[`GSF_HDR_BCNT],
                     frame[64+:32]);
    for (int entry = 1; entry <= 13 && entry <= int'(frame[`GSF_HDR_BCNT]); entry++)
      text = {text, $sformatf(" %08h", frame[64+32*entry+:32])};
    return text;
  endfunction

  task automatic cell_fault(input string message);
    cell_faults++;
    if (cell_faults <= RS_CELL_FAULTS_SHOWN)
      $display("resync: cycle %0d: %0s", u_env.cycle, message);
    if (cell_faults == 1) u_env.fail(message);
  endtask

  // A state or done set counts only whole, once per class, in a cell of its own opcode
  task automatic cell_set_check(input logic [511:0] frame, input logic [2:0] kind,
                                input logic [2:0] opcode, input string name);
    logic [7:0] classes;
    logic       twice;
    int         count;
    logic [31:0] word;
    classes = 8'd0;
    twice = 1'b0;
    count = 0;
    for (int entry = 1; entry <= 13 && entry <= int'(frame[`GSF_HDR_BCNT]); entry++) begin
      word = frame[64+32*entry+:32];
      if (word[`GSF_ENT_TYPE] == kind) begin
        count++;
        if (classes[word[`GSF_ENT_CLASS]]) twice = 1'b1;
        classes[word[`GSF_ENT_CLASS]] = 1'b1;
      end
    end
    if (count == 0 && frame[`GSF_HDR_CLASS] != opcode) return;
    if (frame[`GSF_HDR_CLASS] != opcode || twice || count != CLASSES ||
        classes != 8'((1 << CLASSES) - 1))
      cell_fault($sformatf("%0s set not whole and once in a cell of opcode %0d: %0s", name, opcode,
                           cell_text(frame)));
  endtask

  task automatic cell_watch(input logic [511:0] frame);
    logic [31:0] word;
    cells_watched++;
    ctrl_cells_seen[frame[`GSF_HDR_SRC]]++;
    if (cell_log) $display("resync: cycle %0d: %0s", u_env.cycle, cell_text(frame));
    cell_set_check(frame, `GSF_ET_STATE, `GSF_OP_STATE, "state");
    cell_set_check(frame, `GSF_ET_DONE, `GSF_OP_DONE, "done");
    for (int entry = 1; entry <= 13 && entry <= int'(frame[`GSF_HDR_BCNT]); entry++) begin
      word = frame[64+32*entry+:32];
      entries_seen[8*frame[`GSF_HDR_SRC]+word[`GSF_ENT_TYPE]]++;
    end
    peer_take(frame);
  endtask

  for (genvar plane = 0; plane < LINKS; plane++) begin : g_cell_watch
    always @(posedge clk) begin
      logic [511:0] frame;
      for (int port = 0; port < NODES; port++) begin
        if (u_env.g_plane[plane].u_fe.cell_out_valid[port]) begin
          frame = u_env.g_plane[plane].u_fe.cell_out[512*port+:512];
          if (frame[`GSF_HDR_DELIM] == `GSF_K_CTRL) cell_watch(frame);
          else peer_take(frame);
        end
      end
    end
  end

  function automatic int entries_of(input int node, input logic [2:0] kind);
    return entries_seen[8*u_env.id_of(node)+kind];
  endfunction

  // ----------------------------------------------------------------------------
  // Bring-up with every link up before CTRL.ENABLE
  // ----------------------------------------------------------------------------
  task automatic resync_bring_up(input int resync_timer);
    logic [63:0] mask;
    mask = u_env.present_mask();
    for (int node = 0; node < NODES; node++) u_env.reset_assert(node);
    u_env.wait_cycles(8);
    for (int node = 0; node < NODES; node++) u_env.reset_release(node);
    for (int node = 0; node < NODES; node++) begin
      u_env.wait_init_done(node);
      u_env.apb_write(node, u_env.REG_NODE_ID, {26'd0, u_env.id_of(node)});
      u_env.apb_write(node, u_env.REG_PEER_PRESENT_LO, mask[31:0]);
      u_env.apb_write(node, u_env.REG_PEER_PRESENT_HI, mask[63:32]);
      if (resync_timer != 0) u_env.apb_write(node, RS_REG_RESYNC_TIMER, 32'(resync_timer));
      u_env.apb_write(node, u_env.REG_LINK_ENABLE, 32'((1 << LINKS) - 1));
    end
    for (int node = 0; node < NODES; node++) u_env.wait_links_up(node, '1, 20000);
    for (int node = 0; node < NODES; node++) begin
      u_env.apb_write(node, u_env.REG_CTRL, 32'd1);
      u_env.node_enabled[node] = 1'b1;
    end
    for (int node = 0; node < NODES; node++) u_env.wait_resync_done(node, 40000);
  endtask

  // ----------------------------------------------------------------------------
  // State and done sets at each rise of CTRL.ENABLE
  // ----------------------------------------------------------------------------

  // The first rise comes with every link up. Each later fall waits for the
  // packet input to go idle, so that the input closes at once, and the rise
  // follows with cells of short packets still on their way.
  task automatic test_resync_cells_enable();
    resync_bring_up(0);
    if (u_env.errors != 0 && cell_faults == 0) return;
    for (int round = 0; round < 3; round++) begin
      random_traffic(packet_count(16), 64, 600, 1'b1);
      while (u_env.src_queued[0] != 0) @(posedge clk);
      u_env.wait_cycles(random_range(20, 400));
      for (int node = 0; node < NODES; node++) u_env.apb_write(node, u_env.REG_CTRL, 32'd0);
      u_env.wait_cycles(random_range(100, 1500));
      for (int node = 0; node < NODES; node++) u_env.apb_write(node, u_env.REG_CTRL, 32'd1);
      for (int node = 0; node < NODES; node++) u_env.wait_resync_done(node, 60000);
    end
    u_env.drain(200000);
    $display("resync_cells_enable: %0d control cells seen, %0d break the entry rules",
             cells_watched, cell_faults);
    end_checks(1'b1);
  endtask

  // ----------------------------------------------------------------------------
  // State and done sets around lane losses
  // ----------------------------------------------------------------------------

  // Each round drops the lane of one link under traffic, long enough for the
  // link to fail, and waits for the resyncs that follow. A RESYNC_TIMER of 128
  // repeats state cells while the nodes still owe each other their freezes.
  task automatic test_resync_cells_lane_loss(input int resync_timer);
    int node;
    int port;
    resync_bring_up(resync_timer);
    if (u_env.errors != 0 && cell_faults == 0) return;
    for (int round = 0; round < 4; round++) begin
      random_traffic(packet_count(12), 64, 3000, 1'b1);
      random_traffic(packet_count(24), 64, 300, 1'b1);
      u_env.wait_cycles(random_range(1000, 4000));
      node = round % NODES;
      port = u_env.fabric_port(node, round % LINKS);
      u_env.u_sb.mark_all_lossy();
      u_env.link_alive[port] = 1'b0;
      u_env.wait_cycles(random_range(200, 600));
      u_env.u_sb.mark_all_lossy();
      u_env.link_alive[port] = 1'b1;
      u_env.wait_links_up(node, '1, 20000);
      for (int index = 0; index < NODES; index++) u_env.wait_resync_done(index, 80000);
      u_env.u_sb.mark_all_lossy();
    end
    random_traffic(packet_count(12), 64, 3000, 1'b1);
    u_env.drain(600000);
    $display("resync_cells_lane_loss: %0d control cells seen, %0d break the entry rules",
             cells_watched, cell_faults);
    end_checks_lossy();
  endtask

  // ----------------------------------------------------------------------------
  // Entry counters against the entries that leave
  // ----------------------------------------------------------------------------
  int counted_base[3];
  int seen_base[3];
  logic [2:0] counted_kind[3] = '{`GSF_ET_REQUEST, `GSF_ET_RETURN, `GSF_ET_GRANT};
  int counted_event[3] = '{`GSF_EV_REQUEST, `GSF_EV_RETURN, `GSF_EV_GRANT};
  string counted_name[3] = '{"REQUEST", "RETURN", "GRANT"};

  task automatic counted_mark(input int node);
    for (int index = 0; index < 3; index++) begin
      u_env.read_counter(node, u_env.REG_NODE_CNT + 12'(4 * counted_event[index]),
                         counted_base[index]);
      seen_base[index] = entries_of(node, counted_kind[index]);
    end
  endtask

  task automatic counted_compare(input int node, input string step);
    int value;
    int seen;
    for (int index = 0; index < 3; index++) begin
      u_env.read_counter(node, u_env.REG_NODE_CNT + 12'(4 * counted_event[index]), value);
      seen = entries_of(node, counted_kind[index]) - seen_base[index];
      value -= counted_base[index];
      $display("counted_entries: %0s: node %0d %0s counted %0d, %0d entries left in cells", step,
               node, counted_name[index], value, seen);
      if (value != seen)
        u_env.fail($sformatf("%0s: node %0d %0s counted %0d but %0d entries left in cells", step,
                             node, counted_name[index], value, seen));
    end
  endtask

  // A peer keeps one plane and node 0 loses its lane on that plane for 3,000
  // cycles with packets queued both ways, so the spray unit of node 0
  // discards the control cells for the peer. CTRL_TX and the entry counters
  // must count only what the planes accepted from node 0. On plane 0 the
  // discarded slots meet the releases of the failed link on its port.
  task automatic test_ctrl_counts_one_plane(input int plane);
    int lone;
    int port;
    int value;
    int cells_base;
    lone  = 1;
    u_env.bring_up_all();
    if (u_env.errors != 0) return;
    for (int link = 0; link < LINKS; link++) if (link != plane) set_link_enable(lone, link, 1'b0);
    wait_mask_acked(lone, 20000);
    for (int link = 0; link < LINKS; link++)
      if (link != plane) wait_link_state(lone, link, `GSF_LINK_DISABLED, 40000);
    u_env.wait_cycles(2000);

    counted_mark(0);
    u_env.read_counter(0, u_env.REG_NODE_CNT + 12'(4 * `GSF_EV_CTRL_TX), value);
    cells_base = ctrl_cells_seen[u_env.id_of(0)] - value;

    for (int packet = 0; packet < 24; packet++) begin
      u_env.send(0, lone, packet % CLASSES, random_range(64, 1500));
      u_env.send(lone, 0, packet % CLASSES, random_range(64, 1500));
    end
    u_env.wait_cycles(500);
    u_env.u_sb.open_loss_window(lone);
    u_env.u_sb.mark_all_lossy();
    port = u_env.fabric_port(0, plane);
    u_env.link_alive[port] = 1'b0;
    u_env.wait_cycles(3000);
    u_env.u_sb.mark_all_lossy();
    u_env.link_alive[port] = 1'b1;
    u_env.wait_links_up(0, '1, 20000);
    for (int node = 0; node < NODES; node++) u_env.wait_resync_done(node, 80000);
    u_env.u_sb.mark_all_lossy();
    u_env.drain(400000);
    u_env.wait_cycles(4000);

    u_env.read_counter(0, u_env.REG_NODE_CNT + 12'(4 * `GSF_EV_CTRL_TX), value);
    $display("counted_entries: node 0 CTRL_TX counted %0d, %0d control cells left on links",
             value, ctrl_cells_seen[u_env.id_of(0)] - cells_base);
    if (value != ctrl_cells_seen[u_env.id_of(0)] - cells_base)
      u_env.fail($sformatf("node 0 CTRL_TX %0d but %0d control cells left on links", value,
                           ctrl_cells_seen[u_env.id_of(0)] - cells_base));
    counted_compare(0, "after the lane loss on the peer's one plane");
    for (int link = 0; link < LINKS; link++) if (link != plane) set_link_enable(lone, link, 1'b1);
    u_env.wait_links_up(lone, '1, 20000);
    for (int node = 0; node < NODES; node++) u_env.wait_resync_done(node, 80000);
    end_checks_lossy();
  endtask

  // Packets for a destination that is not present, then a flush of their VOQ
  task automatic test_counted_entries_absent();
    logic [5:0] absent;
    int         value;
    u_env.bring_up_all();
    if (u_env.errors != 0) return;
    absent = 6'((u_env.id_of(0) + 1) % u_env.BUILD_NODES);
    u_env.wait_cycles(2000);
    counted_mark(0);
    for (int index = 0; index < 5; index++) u_env.send_to_id(0, absent, 3'd0, 500);
    u_env.wait_cycles(3000);
    counted_compare(0, "five packets queued for an absent node");

    u_env.apb_write(0, u_env.REG_VOQ_SEL, 32'(absent * CLASSES));
    u_env.apb_write(0, u_env.REG_VOQ_CMD, 32'd4);
    u_env.wait_voq_idle(0);
    u_env.wait_cycles(3000);
    counted_compare(0, "after the flush of their VOQ");

    random_traffic(packet_count(10), 64, 2000, 1'b0);
    u_env.drain(200000);
    counted_compare(0, "after traffic to the node itself");

    // Packets for a node that is not present are still accepted and queued
    u_env.read_counter(0, u_env.REG_NODE_CNT + 12'(4 * `GSF_EV_PKT_IN), value);
    if (value != packet_count(10) + 5)
      u_env.fail($sformatf("PKT_IN %0d, expected %0d", value, packet_count(10) + 5));
    u_env.u_sb.final_check();
    u_env.check_fabric();
    u_env.check_idle_space(0);
  endtask

  // Three falls and rises of CTRL.ENABLE while cells are on their way. Each
  // fall waits for the packet input to go idle, so that the input closes at
  // once.
  task automatic test_counted_entries_toggle();
    u_env.bring_up_all();
    if (u_env.errors != 0) return;
    counted_mark(0);
    for (int round = 0; round < 3; round++) begin
      random_traffic(packet_count(16), 64, 3000, 1'b1);
      while (u_env.src_queued[0] != 0) @(posedge clk);
      u_env.wait_cycles(random_range(20, 400));
      u_env.apb_write(0, u_env.REG_CTRL, 32'd0);
      u_env.wait_cycles(random_range(100, 1500));
      u_env.apb_write(0, u_env.REG_CTRL, 32'd1);
      u_env.wait_resync_done(0, 60000);
    end
    u_env.drain(400000);
    u_env.wait_cycles(4000);
    counted_compare(0, "after three CTRL.ENABLE toggles");
    end_checks(1'b1);
  endtask

  // ----------------------------------------------------------------------------
  // Scripted peer
  // ----------------------------------------------------------------------------

  // A node that exists only in the testbench. Its control and data cells are
  // written into the fabric queues toward node 0, and the cells that node 0
  // sends to it are taken from the planes. It owns the relation node 0 to
  // peer and answers as a source for the relation peer to node 0, following
  // the resync steps and the entry rules of the control cells.
  localparam logic [5:0] PEER_ID = 6'd9;
  localparam int         PEER_OWN_IDLE = 0;
  localparam int         PEER_OWN_FREEZE = 1;
  localparam int         PEER_OWN_DRAIN = 2;
  localparam int         PEER_OWN_RUN = 3;
  localparam int         PEER_PACKETS = 4096;

  logic         peer_on = 1'b0;
  logic         peer_log = 1'b0;
  int           peer_timer = 2048;
  int           peer_delay_min = 4;
  int           peer_delay_max = 4;
  int           peer_plane = 0;
  longint       peer_data_due = 0;

  // Cells to node 0, each with its plane and release cycle
  logic [511:0] peer_out_frame[$];
  int           peer_out_plane[$];
  longint       peer_out_due[$];

  // Owner side, relation node 0 to peer
  int           peer_own_state = PEER_OWN_IDLE;
  logic [  7:0] peer_epoch = 8'd0;
  logic [  7:0] peer_freeze_epoch = 8'd0;
  longint       peer_freeze_due = 0;
  longint       peer_state_taken = 0;
  int           peer_drain = 600;
  logic [ 10:0] peer_mark[8];
  logic [ 14:0] peer_granted[8];
  logic [ 14:0] peer_accounted[8];
  logic [  7:0] peer_done_empty = 8'd0;
  int           peer_dones_sent = 0;
  longint       peer_repeat_cycle = -1;
  longint       peer_partial_cycle = 0;
  longint       peer_done_cycle = 0;
  logic [ 10:0] peer_rx_seq[8];
  int           peer_rx_cells[8];
  int           peer_rx_packets[8];
  int           peer_rx_faults = 0;
  logic [  7:0] peer_rx_barred = 8'd0;

  // With peer_rx_sprayed set, cells of node 0 may arrive in any order within
  // the 64-entry window, as cells sprayed over several planes do under load
  logic         peer_rx_sprayed = 1'b0;
  logic [ 63:0] peer_rx_window[8];

  // Source side, relation peer to node 0
  logic [  7:0] peer_copy = 8'd0;
  logic [  7:0] peer_frozen = 8'd0;
  logic [  7:0] peer_freeze_seen = 8'd0;
  logic [  7:0] peer_reported = 8'd0;
  logic         peer_asking = 1'b0;
  longint       peer_ask_due = 0;
  longint       peer_state_due = 0;
  longint       peer_refresh_due = 0;
  logic [  7:0] peer_state_empty = 8'd0;
  int           peer_states_sent = 0;
  int           peer_freezes_taken = 0;
  int           peer_dones_taken = 0;
  longint       peer_done_taken_cycle = 0;
  logic [ 10:0] peer_tx_seq[8];
  logic [ 14:0] peer_demand[8];
  logic [ 14:0] peer_gv[8];
  logic [ 14:0] peer_used[8];
  logic [ 14:0] peer_asked[8];
  int           peer_dequeued[8];
  int           peer_drop_low[8];
  int           peer_drop_high[8];
  int           peer_stop[8];

  // Packets of the source side, one list per class
  int           peer_packet_id[PEER_PACKETS];
  int           peer_packet_length[PEER_PACKETS];
  int           peer_packet_class[PEER_PACKETS];
  int           peer_packets = 0;
  int           peer_queue[8][$];
  int           peer_cursor[8];
  int           peer_sent_packets = 0;

  // Grants and done cells of node 0, and the state cells that drain them
  logic         peer_rules_on = 1'b0;
  int           peer_loss_timeout = 1024;
  int           peer_rule_faults = 0;
  logic [  7:0] peer_node_freeze = 8'd0;
  logic         peer_node_open = 1'b0;
  logic [255:0] peer_node_ended = '0;
  longint       peer_echo_cycle[256];

  initial begin
    for (int index = 0; index < 8; index++) begin
      peer_mark[index] = 11'd0;
      peer_granted[index] = 15'd0;
      peer_accounted[index] = 15'd0;
      peer_rx_seq[index] = 11'd0;
      peer_rx_window[index] = 64'd0;
      peer_rx_cells[index] = 0;
      peer_rx_packets[index] = 0;
      peer_tx_seq[index] = 11'd0;
      peer_demand[index] = 15'd0;
      peer_gv[index] = 15'd0;
      peer_used[index] = 15'd0;
      peer_asked[index] = 15'd0;
      peer_dequeued[index] = 0;
      peer_drop_low[index] = 0;
      peer_drop_high[index] = 0;
      peer_stop[index] = 1 << 30;
      peer_cursor[index] = 0;
    end
    for (int index = 0; index < 256; index++) peer_echo_cycle[index] = -1;
  end

  function automatic logic newer(input logic [14:0] value, input logic [14:0] stored);
    logic [14:0] step;
    step = value - stored;
    return step != 15'd0 && step < 15'h4000;
  endfunction

  function automatic logic [7:0] epoch_after(input logic [7:0] epoch);
    return epoch == 8'd255 ? 8'd1 : epoch + 8'd1;
  endfunction

  function automatic string peer_cell_text(input logic [2:0] opcode, input logic [31:0] word0,
                                           input logic [31:0] entries[$]);
    string text;
    text = $sformatf("op %0d w0 %08h:", opcode, word0);
    foreach (entries[index]) text = {text, $sformatf(" %08h", entries[index])};
    return text;
  endfunction

  task automatic peer_fault(input string message);
    peer_rule_faults++;
    if (peer_rule_faults <= RS_CELL_FAULTS_SHOWN)
      $display("peer: cycle %0d: %0s", u_env.cycle, message);
    u_env.fail(message);
  endtask

  // ----------------------------------------------------------------------------
  // Peer output
  // ----------------------------------------------------------------------------
  task automatic peer_send(input logic [511:0] frame);
    int plane;
    plane = peer_plane;
    for (int step = 0; step < LINKS; step++) begin
      plane = (peer_plane + step) % LINKS;
      if (u_env.fe_link_up[u_env.fabric_port(0, plane)]) break;
    end
    peer_plane = (plane + 1) % LINKS;
    peer_out_frame.push_back(frame);
    peer_out_plane.push_back(plane);
    peer_out_due.push_back(u_env.cycle + longint'(random_range(peer_delay_min, peer_delay_max)));
  endtask

  task automatic peer_control(input logic [2:0] opcode, input logic [31:0] word0,
                              input logic [31:0] entries[$]);
    logic [511:0] frame;
    frame = '0;
    frame[`GSF_HDR_DELIM] = `GSF_K_CTRL;
    frame[`GSF_HDR_DEST] = u_env.id_of(0);
    frame[`GSF_HDR_SRC] = PEER_ID;
    frame[`GSF_HDR_CLASS] = opcode;
    frame[29+:6] = 6'((1 << LINKS) - 1);
    frame[`GSF_HDR_POS] = 2'b11;
    frame[`GSF_HDR_BCNT] = 6'(entries.size());
    frame[64+:32] = word0;
    foreach (entries[index]) frame[64+32*(index+1)+:32] = entries[index];
    if (peer_log) $display("peer: cycle %0d: sends %0s", u_env.cycle,
                           peer_cell_text(opcode, word0, entries));
    peer_send(frame);
  endtask

  function automatic logic [31:0] peer_word0();
    return {16'd0, peer_epoch, peer_copy};
  endfunction

  for (genvar plane = 0; plane < LINKS; plane++) begin : g_peer_out
    always @(posedge clk) begin
      int index;
      index = 0;
      while (index < peer_out_frame.size()) begin
        if (peer_out_plane[index] == plane && peer_out_due[index] <= u_env.cycle) begin
          u_env.g_plane[plane].u_fe.enqueue(peer_out_frame[index], 0, 0);
          peer_out_frame.delete(index);
          peer_out_plane.delete(index);
          peer_out_due.delete(index);
        end else if (peer_out_plane[index] == plane) begin
          break;
        end else begin
          index++;
        end
      end
    end

    // Cells to the peer end at the plane
    always @(posedge clk) u_env.g_plane[plane].u_fe.scripted_nodes[PEER_ID] = peer_on;
  end

  // ----------------------------------------------------------------------------
  // Owner side
  // ----------------------------------------------------------------------------
  task automatic peer_freeze_send();
    logic [31:0] entries[$];
    peer_control(`GSF_OP_FREEZE, {16'd0, peer_freeze_epoch, peer_copy}, entries);
    peer_freeze_due = u_env.cycle + longint'(peer_timer);
  endtask

  task automatic peer_resync_start();
    if (peer_own_state == PEER_OWN_FREEZE || peer_own_state == PEER_OWN_DRAIN) return;
    peer_freeze_epoch = epoch_after(peer_epoch);
    peer_own_state = PEER_OWN_FREEZE;
    peer_freeze_send();
  endtask

  task automatic peer_done_send(input logic whole);
    logic [31:0] entries[$];
    for (int class_index = 0; class_index < CLASSES; class_index++) begin
      if (!whole && peer_done_empty[class_index]) entries.push_back(32'd0);
      else entries.push_back({`GSF_ET_DONE, 3'(class_index), 15'd0, peer_mark[class_index]});
    end
    peer_control(`GSF_OP_DONE, {16'd0, peer_epoch, peer_copy}, entries);
    peer_dones_sent++;
    peer_done_cycle = u_env.cycle;
  endtask

  // Step 4 after the drain: the marks become A and the counts restart
  task automatic peer_done_start();
    peer_epoch = peer_freeze_epoch;
    for (int class_index = 0; class_index < CLASSES; class_index++) begin
      peer_granted[class_index] = 15'd0;
      peer_accounted[class_index] = 15'd0;
      if (peer_rx_seq[class_index] != peer_mark[class_index]) begin
        peer_rx_faults++;
        u_env.fail($sformatf("peer: class %0d reached sequence %0d, node 0 reported %0d", class_index,
                             peer_rx_seq[class_index], peer_mark[class_index]));
      end
    end
    peer_own_state = PEER_OWN_RUN;
    peer_done_send(peer_done_empty == 8'd0);

    // Classes of a partial done must send nothing until the whole one
    if (peer_done_empty != 8'd0) begin
      peer_rx_barred = peer_done_empty;
      peer_done_empty = 8'd0;
      peer_repeat_cycle = -1;
      peer_partial_cycle = u_env.cycle;
    end
  endtask

  task automatic peer_grant(input int class_index, input logic [14:0] demand);
    logic [31:0] entries[$];
    if (!newer(demand, peer_granted[class_index])) return;
    peer_granted[class_index] = demand;
    entries.push_back({`GSF_ET_GRANT, 3'(class_index), demand, 11'd0});
    peer_control(`GSF_OP_NONE, peer_word0(), entries);
  endtask

  // Grant refresh of every class with cells granted and not yet arrived
  task automatic peer_grant_refresh();
    logic [31:0] entries[$];
    if (peer_own_state != PEER_OWN_RUN) return;
    for (int class_index = 0; class_index < CLASSES; class_index++) begin
      if (newer(peer_granted[class_index], peer_accounted[class_index]))
        entries.push_back({`GSF_ET_GRANT, 3'(class_index), peer_granted[class_index], 11'd0});
    end
    if (entries.size() != 0) peer_control(`GSF_OP_NONE, peer_word0(), entries);
  endtask

  // ----------------------------------------------------------------------------
  // Source side
  // ----------------------------------------------------------------------------
  task automatic peer_state_send();
    logic [31:0] entries[$];
    logic [14:0] unused;
    logic        in_packet;
    for (int class_index = 0; class_index < CLASSES; class_index++) begin
      unused = peer_demand[class_index] - peer_used[class_index];
      in_packet = peer_queue[class_index].size() > 0 && peer_cursor[class_index] != 0;
      if (peer_state_empty[class_index]) entries.push_back(32'd0);
      else
        entries.push_back({`GSF_ET_STATE, 3'(class_index), in_packet, 9'(unused), 5'd0,
                           peer_tx_seq[class_index]});
    end
    peer_control(`GSF_OP_STATE, {7'd0, peer_copy != 8'd0, peer_copy, peer_epoch, peer_freeze_seen},
                 entries);
    if (peer_echo_cycle[peer_freeze_seen] < 0) peer_echo_cycle[peer_freeze_seen] = u_env.cycle;
    peer_states_sent++;
    peer_state_due = u_env.cycle + longint'(peer_timer);
  endtask

  task automatic peer_request(input int class_index);
    logic [31:0] entries[$];
    entries.push_back({`GSF_ET_REQUEST, 3'(class_index), peer_demand[class_index],
                       peer_tx_seq[class_index]});
    peer_asked[class_index] = peer_demand[class_index];
    peer_control(`GSF_OP_NONE, peer_word0(), entries);
  endtask

  task automatic peer_ask();
    logic [31:0] entries[$];
    peer_asking = 1'b1;
    peer_control(`GSF_OP_RESYNC_REQ, peer_word0(), entries);
    peer_ask_due = u_env.cycle + longint'(peer_timer);
  endtask

  // Packet of the peer into node 0, with cells that the fabric loses
  task automatic peer_queue_packet(input int class_index, input int length);
    int id;
    id = peer_packets;
    if (peer_packets == PEER_PACKETS) begin
      u_env.fail("peer packet table full");
      return;
    end
    peer_packets++;
    peer_packet_id[id] = 32'h0080_0000 + id;
    peer_packet_length[id] = length;
    peer_packet_class[id] = class_index;
    peer_queue[class_index].push_back(id);
    peer_demand[class_index] += 15'(packet_cells(length));
    peer_sent_packets++;
  endtask

  function automatic logic [511:0] peer_data_cell(input int id, input int cell_index, input int class_index,
                                                  input logic [10:0] sequence_number);
    logic [511:0] frame;
    logic [ 31:0] crc;
    int           length;
    int           cells;
    int           offset;
    length = peer_packet_length[id];
    cells = packet_cells(length);
    crc = 32'hFFFF_FFFF;
    for (int index = 0; index < length; index++)
      crc = crc32_byte(crc, payload_byte(peer_packet_id[id], length, index, u_env.payload_seed));
    crc = ~crc;
    frame = '0;
    frame[`GSF_HDR_DELIM] = `GSF_K_DATA;
    frame[`GSF_HDR_DEST] = u_env.id_of(0);
    frame[`GSF_HDR_SRC] = PEER_ID;
    frame[`GSF_HDR_CLASS] = 3'(class_index);
    frame[`GSF_HDR_FSEQ] = sequence_number;
    frame[40] = cell_index == 0;
    frame[41] = cell_index == cells - 1;
    frame[`GSF_HDR_BCNT] = 6'(cell_index == cells - 1 ? length + 4 - 56 * (cells - 1) : 56);
    for (int index = 0; index < 56; index++) begin
      offset = 56 * cell_index + index;
      if (offset < length)
        frame[64+8*index+:8] = payload_byte(peer_packet_id[id], length, offset, u_env.payload_seed);
      else if (offset < length + 4) frame[64+8*index+:8] = crc[8*(offset-length)+:8];
    end
    return frame;
  endfunction

  // One cell every four cycles while the balance allows, below the rate of
  // the links into node 0, so that no queue builds up in the fabric
  task automatic peer_dequeue();
    int id;
    logic [14:0] balance;
    if (u_env.cycle < peer_data_due) return;
    for (int class_index = 0; class_index < CLASSES; class_index++) begin
      balance = peer_gv[class_index] - peer_used[class_index];
      if (peer_frozen[class_index] || peer_copy == 8'd0 || peer_queue[class_index].size() == 0 ||
          peer_dequeued[class_index] >= peer_stop[class_index] ||
          balance == 15'd0 || balance >= 15'h4000)
        continue;
      id = peer_queue[class_index][0];
      if (peer_dequeued[class_index] < peer_drop_low[class_index] ||
          peer_dequeued[class_index] >= peer_drop_high[class_index])
        peer_send(peer_data_cell(id, peer_cursor[class_index], class_index,
                                 peer_tx_seq[class_index]));
      else if (peer_log)
        $display("peer: cycle %0d: class %0d sequence %0d lost in the fabric", u_env.cycle,
                 class_index, peer_tx_seq[class_index]);
      peer_data_due = u_env.cycle + 4;
      peer_dequeued[class_index]++;
      peer_tx_seq[class_index]++;
      peer_used[class_index]++;
      peer_cursor[class_index]++;
      if (peer_cursor[class_index] == packet_cells(peer_packet_length[id])) begin
        peer_cursor[class_index] = 0;
        void'(peer_queue[class_index].pop_front());
      end
      break;
    end
  endtask

  // ----------------------------------------------------------------------------
  // Cells from node 0
  // ----------------------------------------------------------------------------
  task automatic peer_take_data(input logic [511:0] frame);
    int          class_index;
    logic [10:0] ahead;
    class_index = int'(frame[`GSF_HDR_CLASS]);
    ahead = frame[`GSF_HDR_FSEQ] - peer_rx_seq[class_index];
    if (peer_rx_sprayed && ahead < 11'd64 && !peer_rx_window[class_index][frame[`GSF_HDR_FSEQ]%64])
    begin
      peer_rx_window[class_index][frame[`GSF_HDR_FSEQ]%64] = 1'b1;
    end else if (frame[`GSF_HDR_FSEQ] != peer_rx_seq[class_index]) begin
      peer_rx_faults++;
      u_env.fail($sformatf("peer: class %0d cell with sequence %0d, expected %0d", class_index,
                           frame[`GSF_HDR_FSEQ], peer_rx_seq[class_index]));
    end
    if (peer_rx_barred[class_index]) begin
      peer_rx_faults++;
      u_env.fail($sformatf("peer: class %0d data cell sequence %0d while the class has no done entry",
                           class_index, frame[`GSF_HDR_FSEQ]));
    end
    if (peer_rx_sprayed) begin
      while (peer_rx_window[class_index][peer_rx_seq[class_index]%64]) begin
        peer_rx_window[class_index][peer_rx_seq[class_index]%64] = 1'b0;
        peer_rx_seq[class_index]++;
      end
    end else begin
      peer_rx_seq[class_index] = frame[`GSF_HDR_FSEQ] + 11'd1;
    end
    peer_rx_cells[class_index]++;
    peer_accounted[class_index]++;
    if (frame[41]) peer_rx_packets[class_index]++;
  endtask

  // Grants and done cells of node 0 for the relation peer to node 0
  task automatic peer_owner_rules(input logic [511:0] frame);
    logic [31:0] word;
    logic [ 7:0] reverse;
    logic        done_in_cell;
    int          dones_left;
    if (!peer_rules_on) return;
    reverse = frame[64+8+:8];
    done_in_cell = 1'b0;
    case (frame[`GSF_HDR_CLASS])
      `GSF_OP_FREEZE: begin
        if (!peer_node_open || reverse != peer_node_freeze) begin
          peer_node_freeze = reverse;
          peer_node_open = 1'b1;
        end
      end
      `GSF_OP_DONE: begin
        if (peer_node_open && reverse != peer_node_freeze && peer_node_freeze != 8'd0)
          peer_fault($sformatf("done cell of epoch %0d while the resync of epoch %0d runs: %0s",
                               reverse, peer_node_freeze, cell_text(frame)));
        else if (peer_node_open && peer_echo_cycle[reverse] < 0 && peer_node_freeze != 8'd0)
          peer_fault($sformatf("done cell of epoch %0d before any state cell echoed it: %0s",
                               reverse, cell_text(frame)));
        else if (peer_node_open && peer_node_freeze != 8'd0 &&
                 u_env.cycle - peer_echo_cycle[reverse] < longint'(peer_loss_timeout))
          peer_fault($sformatf("done cell of epoch %0d %0d cycles after the state cell echoing it, drain %0d: %0s",
                               reverse, u_env.cycle - peer_echo_cycle[reverse], peer_loss_timeout,
                               cell_text(frame)));
        else if (!peer_node_open && !peer_node_ended[reverse])
          peer_fault($sformatf("done cell of epoch %0d with no freeze of that epoch: %0s", reverse,
                               cell_text(frame)));
        if (peer_node_open && (reverse == peer_node_freeze || peer_node_freeze == 8'd0)) begin
          peer_node_open = 1'b0;
          peer_node_ended[reverse] = 1'b1;
        end
        done_in_cell = 1'b1;
      end
      default: ;
    endcase
    dones_left = 0;
    for (int entry = 1; entry <= 13 && entry <= int'(frame[`GSF_HDR_BCNT]); entry++) begin
      word = frame[64+32*entry+:32];
      if (word[`GSF_ENT_TYPE] == `GSF_ET_DONE) dones_left++;
    end
    for (int entry = 1; entry <= 13 && entry <= int'(frame[`GSF_HDR_BCNT]); entry++) begin
      word = frame[64+32*entry+:32];
      if (word[`GSF_ENT_TYPE] == `GSF_ET_DONE) dones_left--;
      if (word[`GSF_ENT_TYPE] == `GSF_ET_GRANT &&
          (peer_node_open || !peer_node_ended[reverse] || (done_in_cell && dones_left != 0)))
        peer_fault($sformatf("grant left while the resync of epoch %0d runs: %0s", peer_node_freeze,
                             cell_text(frame)));
    end
  endtask

  task automatic peer_take_control(input logic [511:0] frame);
    logic [31:0] word;
    logic [ 7:0] forward;
    logic [ 7:0] reverse;
    logic [ 7:0] expected;
    logic [ 2:0] opcode;
    logic [31:0] entries[$];
    int          class_index;
    forward = frame[64+:8];
    reverse = frame[64+8+:8];
    opcode = frame[`GSF_HDR_CLASS];
    if (peer_log) $display("peer: cycle %0d: takes %0s", u_env.cycle, cell_text(frame));
    peer_owner_rules(frame);

    case (opcode)
      `GSF_OP_RESYNC_REQ: peer_resync_start();
      `GSF_OP_FREEZE: begin
        peer_asking = 1'b0;
        if (reverse != peer_copy || reverse == 8'd0) begin
          peer_freeze_seen = reverse;
          peer_freezes_taken++;
          if (peer_frozen == 8'd0) peer_reported = peer_copy;
          peer_frozen = 8'((1 << CLASSES) - 1);
          for (int index = 0; index < CLASSES; index++) peer_gv[index] = peer_used[index];
          peer_state_send();
        end
      end
      `GSF_OP_STATE: begin
        if (peer_own_state == PEER_OWN_FREEZE && forward == peer_freeze_epoch) begin
          for (int entry = 1; entry <= 13 && entry <= int'(frame[`GSF_HDR_BCNT]); entry++) begin
            word = frame[64+32*entry+:32];
            if (word[`GSF_ENT_TYPE] == `GSF_ET_STATE)
              peer_mark[word[`GSF_ENT_CLASS]] = word[`GSF_ENT_SEQ];
          end
          peer_state_taken = u_env.cycle;
          peer_own_state = PEER_OWN_DRAIN;
        end else if (peer_own_state == PEER_OWN_RUN && (forward == peer_epoch || forward == 8'd0) &&
                     peer_dones_sent != 0) begin
          if (peer_repeat_cycle < 0) peer_repeat_cycle = u_env.cycle;
          peer_rx_barred = 8'd0;
          peer_done_send(1'b1);
        end
      end
      `GSF_OP_DONE: begin
        expected = peer_freeze_seen != 8'd0 ? peer_freeze_seen : epoch_after(peer_reported);
        if (peer_frozen != 8'd0 && reverse == expected) begin
          peer_copy = reverse;
          peer_dones_taken++;
          peer_done_taken_cycle = u_env.cycle;
          for (int entry = 1; entry <= 13 && entry <= int'(frame[`GSF_HDR_BCNT]); entry++) begin
            word = frame[64+32*entry+:32];
            class_index = int'(word[`GSF_ENT_CLASS]);
            if (word[`GSF_ENT_TYPE] == `GSF_ET_DONE && peer_frozen[class_index]) begin
              peer_tx_seq[class_index] = word[`GSF_ENT_SEQ];
              peer_demand[class_index] = peer_demand[class_index] - peer_used[class_index];
              peer_gv[class_index] = 15'd0;
              peer_used[class_index] = 15'd0;
              peer_frozen[class_index] = 1'b0;
              if (peer_demand[class_index] != 15'd0) peer_request(class_index);
            end
          end
        end
      end
      `GSF_OP_MASK: begin
        entries.push_back({`GSF_ET_MASK_ACK, 3'd0, 20'd0, frame[29+:6]});
        peer_control(`GSF_OP_NONE, peer_word0(), entries);
      end
      default: ;
    endcase

    for (int entry = 1; entry <= 13 && entry <= int'(frame[`GSF_HDR_BCNT]); entry++) begin
      word = frame[64+32*entry+:32];
      class_index = int'(word[`GSF_ENT_CLASS]);
      case (word[`GSF_ENT_TYPE])
        `GSF_ET_REQUEST:
        if (peer_own_state == PEER_OWN_RUN && forward == peer_epoch)
          peer_grant(class_index, word[`GSF_ENT_COUNT]);
        `GSF_ET_GRANT:
        if (reverse == peer_copy && peer_copy != 8'd0 && !peer_frozen[class_index] &&
            newer(word[`GSF_ENT_COUNT], peer_gv[class_index]))
          peer_gv[class_index] = word[`GSF_ENT_COUNT];
        default: ;
      endcase
    end
  endtask

  task automatic peer_take(input logic [511:0] frame);
    if (!peer_on || frame[`GSF_HDR_DEST] != PEER_ID || frame[`GSF_HDR_SRC] != u_env.id_of(0))
      return;
    if (frame[`GSF_HDR_DELIM] == `GSF_K_CTRL) peer_take_control(frame);
    else peer_take_data(frame);
  endtask

  // ----------------------------------------------------------------------------
  // Peer timers
  // ----------------------------------------------------------------------------
  always @(posedge clk) begin
    if (peer_on) begin
      if (peer_own_state == PEER_OWN_FREEZE && u_env.cycle >= peer_freeze_due) peer_freeze_send();
      if (peer_own_state == PEER_OWN_DRAIN && u_env.cycle >= peer_state_taken + peer_drain)
        peer_done_start();
      if (peer_frozen != 8'd0 && u_env.cycle >= peer_state_due) peer_state_send();
      if (peer_asking && u_env.cycle >= peer_ask_due) peer_ask();
      for (int class_index = 0; class_index < CLASSES; class_index++) begin
        if (!peer_frozen[class_index] && peer_copy != 8'd0 &&
            peer_demand[class_index] != peer_asked[class_index])
          peer_request(class_index);
      end
      if (u_env.cycle >= peer_refresh_due) begin
        peer_refresh_due = u_env.cycle + 2048;
        peer_grant_refresh();
        for (int class_index = 0; class_index < CLASSES; class_index++) begin
          if (!peer_frozen[class_index] && peer_copy != 8'd0 &&
              newer(peer_demand[class_index], peer_gv[class_index]))
            peer_request(class_index);
        end
      end
      peer_dequeue();
    end
  end

  // ----------------------------------------------------------------------------
  // Bring-up of node 0 with the scripted peer present
  // ----------------------------------------------------------------------------
  localparam logic [11:0] RS_REG_SHAPER_BURST = 12'h0B8;
  localparam logic [31:0] RS_SHAPER_RATE_DEFAULT = 32'h0000_2492;
  localparam logic [31:0] RS_SHAPER_BURST_DEFAULT = 32'h0000_0040;

  task automatic peer_bring_up(input int resync_timer, input int ctrl_gap, input int loss_timeout);
    logic [63:0] mask;
    int          waited;
    mask = u_env.present_mask() | (64'd1 << PEER_ID);
    peer_on = 1'b1;
    peer_timer = resync_timer;
    peer_loss_timeout = loss_timeout;
    u_env.scripted_sources[PEER_ID] = 1'b1;
    u_env.reset_assert(0);
    u_env.wait_cycles(8);
    u_env.reset_release(0);
    u_env.wait_init_done(0);
    u_env.apb_write(0, u_env.REG_NODE_ID, {26'd0, u_env.id_of(0)});
    u_env.apb_write(0, u_env.REG_PEER_PRESENT_LO, mask[31:0]);
    u_env.apb_write(0, u_env.REG_PEER_PRESENT_HI, mask[63:32]);
    u_env.apb_write(0, RS_REG_RESYNC_TIMER, 32'(resync_timer));
    u_env.apb_write(0, RS_REG_CTRL_GAP, 32'(ctrl_gap));
    u_env.apb_write(0, u_env.REG_LOSS_TIMEOUT, 32'(loss_timeout));
    u_env.apb_write(0, u_env.REG_LINK_ENABLE, 32'((1 << LINKS) - 1));
    u_env.wait_links_up(0, '1, 20000);
    u_env.apb_write(0, u_env.REG_CTRL, 32'd1);
    u_env.node_enabled[0] = 1'b1;
    u_env.wait_resync_done(0, 60000);
    waited = 0;
    while ((peer_copy == 8'd0 || peer_frozen != 8'd0 || peer_own_state != PEER_OWN_RUN) &&
           waited < 60000) begin
      @(posedge clk);
      waited++;
    end
    if (peer_copy == 8'd0 || peer_frozen != 8'd0 || peer_own_state != PEER_OWN_RUN)
      u_env.fail($sformatf("peer: resync with node 0 not done (epoch %0d, frozen 0x%02h, owner state %0d)",
                           peer_copy, peer_frozen, peer_own_state));
    $display("peer: cycle %0d: up, epoch %0d toward node 0, epoch %0d from node 0", u_env.cycle,
             peer_copy, peer_epoch);
  endtask

  task automatic node_counter(input int event_index, output int value);
    u_env.read_counter(0, u_env.REG_NODE_CNT + 12'(4 * event_index), value);
  endtask

  // ----------------------------------------------------------------------------
  // Done cell with empty entries from the owner
  // ----------------------------------------------------------------------------

  // The peer ends a resync of node 0 to peer with a done cell in which every
  // odd class has an empty entry, as an entry read with an uncorrectable error
  // is sent. Those classes must stay frozen and node 0 must repeat its state
  // cell, which the peer answers with the whole done cell. The drain is long
  // enough for every packet to be queued at node 0 before the done.
  task automatic test_peer_partial_done();
    int          queued[8];
    int          waited;
    int          lengths[3] = '{1500, 700, 1100};
    logic        complete;
    peer_bring_up(256, 64, 1024);
    if (u_env.errors != 0) return;

    // Packets of every class wait at node 0 while the relation is frozen
    peer_drain = 6000;
    peer_done_empty = 8'hAA & 8'((1 << CLASSES) - 1);
    peer_resync_start();
    waited = 0;
    while (peer_own_state != PEER_OWN_DRAIN && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    for (int class_index = 0; class_index < CLASSES; class_index++) begin
      queued[class_index] = 0;
      for (int index = 0; index < 3; index++) begin
        u_env.send_to_id(0, PEER_ID, 3'(class_index), lengths[index]);
        queued[class_index]++;
      end
    end
    waited = 0;
    while (peer_rx_barred == 8'd0 && waited < 100000) begin
      @(posedge clk);
      waited++;
    end
    if (u_env.src_queued[0] != 0)
      u_env.fail($sformatf("%0d packets still at the input of node 0 at the done cell",
                           u_env.src_queued[0]));
    $display("peer: cycle %0d: done cell sent with classes 0x%02h empty", u_env.cycle, peer_rx_barred);

    waited = 0;
    while (peer_repeat_cycle < 0 && waited < 8 * peer_timer) begin
      @(posedge clk);
      waited++;
    end
    if (peer_repeat_cycle < 0)
      u_env.fail($sformatf("no state cell from node 0 within %0d cycles of a done cell with empty entries",
                           8 * peer_timer));
    else begin
      $display("peer: state cell repeated %0d cycles after the done cell", peer_repeat_cycle -
               peer_partial_cycle);
      if (peer_repeat_cycle - peer_partial_cycle > longint'(peer_timer + 64))
        u_env.fail($sformatf("state cell repeated %0d cycles after the done cell, RESYNC_TIMER %0d",
                             peer_repeat_cycle - peer_partial_cycle, peer_timer));
    end

    waited = 0;
    do begin
      u_env.wait_cycles(256);
      waited += 256;
      complete = 1'b1;
      for (int class_index = 0; class_index < CLASSES; class_index++)
        if (peer_rx_packets[class_index] < queued[class_index]) complete = 1'b0;
    end while (!complete && waited < 60000);
    for (int class_index = 0; class_index < CLASSES; class_index++) begin
      $display("peer: class %0d: %0d of %0d packets, %0d cells received", class_index,
               peer_rx_packets[class_index], queued[class_index], peer_rx_cells[class_index]);
      if (peer_rx_packets[class_index] != queued[class_index])
        u_env.fail($sformatf("class %0d: %0d of %0d packets reached the peer", class_index,
                             peer_rx_packets[class_index], queued[class_index]));
    end
    u_env.wait_resync_done(0, 20000);
  endtask

  // ----------------------------------------------------------------------------
  // State cell without an entry for one class
  // ----------------------------------------------------------------------------

  // P1 (5 cells) and the first 3 cells of P2 (8 cells) leave the peer in
  // class 1, and P1's last cell and those 3 are lost. The shaper of node 0 is
  // held at one grant of 8 cells, so Gf - Af is 4 when the peer answers the
  // freeze with an empty entry for class 1. After the done the peer sends the
  // rest of P2 from the done's A, then P3. The lost marker of P1's last cell
  // leaves the flow discarding, so the tail of P2 goes with no count up to
  // its last cell.
  task automatic test_peer_no_state_entry();
    int value;
    int waited;
    int incomplete;
    int crc_bad;
    int lost;
    int headless;
    int class_index;
    class_index = 1;
    peer_bring_up(256, 64, 1024);
    if (u_env.errors != 0) return;
    u_env.apb_write(0, RS_REG_SHAPER_BURST, 32'd8);
    u_env.apb_write(0, u_env.REG_SHAPER_RATE, 32'd16);
    u_env.wait_cycles(2000);

    u_env.permit_loss("cells of the peer lost in the fabric");
    peer_drop_low[class_index] = 4;
    peer_drop_high[class_index] = 8;
    peer_queue_packet(class_index, 250);
    peer_queue_packet(class_index, 420);
    waited = 0;
    while (peer_used[class_index] != 15'd8 && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    if (peer_used[class_index] != 15'd8) begin
      u_env.fail($sformatf("peer sent %0d cells of class %0d, expected 8 on one grant",
                           peer_used[class_index], class_index));
      return;
    end
    u_env.wait_cycles(300);

    peer_state_empty[class_index] = 1'b1;
    peer_ask();
    waited = 0;
    while (peer_dones_taken < 2 && waited < 40000) begin
      @(posedge clk);
      waited++;
    end
    if (peer_dones_taken < 2) u_env.fail("peer: no done cell after its resync request");
    peer_state_empty = 8'd0;
    $display("peer: cycle %0d: done taken, class %0d goes on from sequence %0d", u_env.cycle,
             class_index, peer_tx_seq[class_index]);

    u_env.apb_write(0, u_env.REG_SHAPER_RATE, RS_SHAPER_RATE_DEFAULT);
    u_env.apb_write(0, RS_REG_SHAPER_BURST, RS_SHAPER_BURST_DEFAULT);
    peer_queue_packet(class_index, 200);
    waited = 0;
    while ((peer_queue[class_index].size() != 0 || u_env.scripted_out[0] == 0) && waited < 40000) begin
      @(posedge clk);
      waited++;
    end
    u_env.wait_cycles(3000);

    node_counter(`GSF_EV_INCOMPLETE, incomplete);
    node_counter(`GSF_EV_CRC_BAD, crc_bad);
    node_counter(`GSF_EV_LOST, lost);
    node_counter(`GSF_EV_HEADLESS, headless);
    $display("peer_no_state_entry: INCOMPLETE %0d CRC_BAD %0d LOST %0d HEADLESS %0d, %0d packets out (%0d bad)",
             incomplete, crc_bad, lost, headless, u_env.scripted_out[0], u_env.scripted_bad[0]);
    if (incomplete != 1) u_env.fail($sformatf("INCOMPLETE %0d, expected 1", incomplete));
    if (crc_bad != 0) u_env.fail($sformatf("CRC_BAD %0d, expected 0", crc_bad));
    if (lost != 4) u_env.fail($sformatf("LOST %0d, expected 4", lost));
    if (headless != 0) u_env.fail($sformatf("HEADLESS %0d, expected 0", headless));
    if (u_env.scripted_out[0] != 1 || u_env.scripted_bad[0] != 0)
      u_env.fail($sformatf("%0d packets of the peer out with %0d bad, expected P3 alone",
                           u_env.scripted_out[0], u_env.scripted_bad[0]));
    u_env.check_idle_space(0);
  endtask

  // ----------------------------------------------------------------------------
  // Resync requests a few hundred cycles after each done
  // ----------------------------------------------------------------------------
  task automatic test_peer_resync_repeat();
    int waited;
    int taken;
    peer_delay_min = 4;
    peer_delay_max = 8;
    peer_rules_on = 1'b1;
    peer_bring_up(128, 8, 512);
    if (u_env.errors != 0) return;
    for (int round = 0; round < 12; round++) begin
      taken = peer_dones_taken;
      for (int class_index = 0; class_index < CLASSES; class_index++) begin
        while (peer_queue[class_index].size() < 3)
          peer_queue_packet(class_index, random_range(64, 1200));
      end
      u_env.wait_cycles(random_range(200, 500));
      peer_ask();
      waited = 0;
      while (peer_dones_taken == taken && waited < 40000) begin
        if (waited % 64 == 0) begin
          for (int class_index = 0; class_index < CLASSES; class_index++) begin
            while (peer_queue[class_index].size() < 3)
              peer_queue_packet(class_index, random_range(64, 1200));
          end
        end
        @(posedge clk);
        waited++;
      end
      if (peer_dones_taken == taken) begin
        u_env.fail($sformatf("round %0d: no done cell within 40000 cycles of the resync request",
                             round));
        break;
      end
    end

    waited = 0;
    while (u_env.scripted_out[0] < peer_sent_packets && waited < 200000) begin
      u_env.wait_cycles(256);
      waited += 256;
    end
    $display("peer_resync_repeat: %0d resyncs done, %0d of %0d packets out (%0d bad), %0d rule faults",
             peer_dones_taken, u_env.scripted_out[0], peer_sent_packets, u_env.scripted_bad[0],
             peer_rule_faults);
    if (u_env.scripted_out[0] != peer_sent_packets || u_env.scripted_bad[0] != 0)
      u_env.fail($sformatf("%0d of %0d packets of the peer out, %0d bad", u_env.scripted_out[0],
                           peer_sent_packets, u_env.scripted_bad[0]));
  endtask

  // ----------------------------------------------------------------------------
  // Open packets of a source that was reset
  // ----------------------------------------------------------------------------

  // The peer loses every epoch, count and queued cell, as a node that leaves
  // reset, and asks node 0 for a resync
  task automatic peer_reset_source();
    peer_copy = 8'd0;
    peer_frozen = 8'd0;
    peer_freeze_seen = 8'd0;
    for (int class_index = 0; class_index < CLASSES; class_index++) begin
      peer_queue[class_index].delete();
      peer_cursor[class_index] = 0;
      peer_tx_seq[class_index] = 11'd0;
      peer_demand[class_index] = 15'd0;
      peer_gv[class_index] = 15'd0;
      peer_used[class_index] = 15'd0;
      peer_asked[class_index] = 15'd0;
      peer_stop[class_index] = 1 << 30;
    end
    peer_ask();
  endtask

  // Each round opens a packet in one class, lets the peer send its first
  // cells and holds the rest, granted and never sent, then resets the peer.
  // RESYNC_TIMER goes to its minimum of 64 after the bring-up, so that the
  // drain checks fall often into the run of lost markers that the loss
  // timeout releases.
  // Node 0 declares the held cells lost up to its mark A + (Gf - Af) and
  // discards the open packet once, whichever of the lost markers and the
  // done comes first.
  task automatic test_peer_reset_open_packet();
    int class_index;
    int sent;
    int cells;
    int waited;
    int taken;
    int incomplete[2];
    int lost[2];
    int length;
    peer_bring_up(256, 64, 256);
    if (u_env.errors != 0) return;
    u_env.apb_write(0, RS_REG_RESYNC_TIMER, 32'd64);
    peer_timer = 64;
    u_env.permit_loss("granted cells of the peer never sent");
    for (int round = 0; round < 40; round++) begin
      class_index = round % CLASSES;
      length = random_range(1500, 3400);
      cells = packet_cells(length);
      sent = random_range(1, 6);
      peer_stop[class_index] = peer_dequeued[class_index] + sent;
      peer_queue_packet(class_index, length);
      waited = 0;
      while ((peer_gv[class_index] != peer_demand[class_index] ||
              peer_dequeued[class_index] != peer_stop[class_index]) && waited < 40000) begin
        @(posedge clk);
        waited++;
      end
      if (peer_gv[class_index] != peer_demand[class_index]) begin
        u_env.fail($sformatf("round %0d: class %0d granted %0d of %0d cells", round, class_index,
                             peer_gv[class_index], peer_demand[class_index]));
        break;
      end
      u_env.wait_cycles(random_range(100, 600));
      node_counter(`GSF_EV_INCOMPLETE, incomplete[0]);
      node_counter(`GSF_EV_LOST, lost[0]);

      taken = peer_dones_taken;
      peer_reset_source();
      waited = 0;
      while (peer_dones_taken == taken && waited < 40000) begin
        @(posedge clk);
        waited++;
      end
      u_env.wait_cycles(1000);
      node_counter(`GSF_EV_INCOMPLETE, incomplete[1]);
      node_counter(`GSF_EV_LOST, lost[1]);
      $display("peer_reset_open_packet: round %0d class %0d: %0d of %0d cells sent, INCOMPLETE +%0d, LOST +%0d",
               round, class_index, sent, cells, incomplete[1] - incomplete[0], lost[1] - lost[0]);
      if (peer_dones_taken == taken) u_env.fail($sformatf("round %0d: no done cell", round));
      if (incomplete[1] - incomplete[0] != 1)
        u_env.fail($sformatf("round %0d: INCOMPLETE rose by %0d for one open packet", round,
                             incomplete[1] - incomplete[0]));
      if (lost[1] - lost[0] != cells - sent)
        u_env.fail($sformatf("round %0d: LOST rose by %0d, expected %0d", round, lost[1] - lost[0],
                             cells - sent));
    end
    u_env.check_idle_space(0);
  endtask
