// ============================================================================
// gsf_tb_tests_reset_counts.svh
// One-edge resets, control cell counts and lane losses
// ============================================================================

  localparam int TALLY_TYPES = 8;
  localparam int TALLY_QUIET = 256;
  localparam int TALLY_TRIES = 40;
  localparam int TALLY_ENTRIES = 13;
  localparam int RESTART_WORDS_SHOWN = 5;

  // ----------------------------------------------------------------------------
  // Control cells on the node links
  // ----------------------------------------------------------------------------

  // A cell counts as new when it carries the next link sequence, or sequence
  // 0 after an idle word outside the ready state, so replays are skipped.
  // Entries are counted once the PCS has taken the whole cell.
  int     wire_ctrl      [NODES];
  int     wire_cut       [NODES];
  int     wire_entries   [NODES*TALLY_TYPES];
  longint wire_last      [NODES];

  // Control cells accepted by the planes from each node, and new control
  // cells that the planes start toward each node
  int     plane_ctrl_from[NODES];
  int     plane_entries  [NODES*TALLY_TYPES];
  int     plane_ctrl_to  [NODES];
  longint plane_last     [NODES];

  initial begin
    for (int node = 0; node < NODES; node++) begin
      wire_ctrl[node] = 0;
      wire_cut[node] = 0;
      wire_last[node] = 0;
      plane_ctrl_from[node] = 0;
      plane_ctrl_to[node] = 0;
      plane_last[node] = 0;
    end
    for (int index = 0; index < NODES * TALLY_TYPES; index++) begin
      wire_entries[index] = 0;
      plane_entries[index] = 0;
    end
  end

  for (genvar node = 0; node < NODES; node++) begin : g_wire_node
    for (genvar link = 0; link < LINKS; link++) begin : g_wire_link
      logic [511:0] frame;
      int           words = 0;
      logic [  5:0] next_sequence = 6'd0;
      logic         fresh = 1'b1;
      logic         counting = 1'b0;

      always @(posedge clk) begin
        logic [31:0] word;
        logic [31:0] entry;
        word = u_env.pcs_tx_data[node][32*link+:32];
        if (!u_env.node_rst_n[node] || !u_env.link_alive[u_env.fabric_port(node, link)]) begin
          if (words != 0 && counting) wire_cut[node]++;
          words = 0;
          counting = 1'b0;
          fresh = 1'b1;
        end else if (u_env.pcs_tx_ready[node][link] === 1'b1) begin
          if (u_env.pcs_tx_ctl[node][link] === 1'b1) begin
            if (words != 0 && counting) wire_cut[node]++;
            words = 0;
            counting = 1'b0;
            if (word[7:0] == `GSF_K_IDLE && word[`GSF_IDLE_STATE_LSB+:2] != `GSF_TRAIN_READY)
              fresh = 1'b1;
            if (word[7:0] == `GSF_K_DATA || word[7:0] == `GSF_K_CTRL) begin
              if (word[`GSF_HDR_LSEQ] == next_sequence || (fresh && word[`GSF_HDR_LSEQ] == 6'd0))
              begin
                next_sequence = word[`GSF_HDR_LSEQ] + 6'd1;
                fresh = 1'b0;
                counting = word[7:0] == `GSF_K_CTRL;
                if (counting) begin
                  wire_ctrl[node]++;
                  wire_last[node] = u_env.cycle;
                end
              end
              frame[31:0] = word;
              words = 1;
            end
          end else if (words != 0) begin
            frame[32*words+:32] = word;
            words++;
            if (words == `GSF_CELL_WORDS) begin
              if (counting) begin
                for (int index = 1; index <= TALLY_ENTRIES && index <= int'(frame[`GSF_HDR_BCNT]);
                     index++) begin
                  entry = frame[64+32*index+:32];
                  wire_entries[TALLY_TYPES*node+int'(entry[`GSF_ENT_TYPE])]++;
                end
              end
              words = 0;
              counting = 1'b0;
            end
          end
        end
      end
    end
  end

  for (genvar plane = 0; plane < LINKS; plane++) begin : g_plane_tally
    always @(posedge clk) begin
      logic [511:0] frame;
      logic [ 31:0] entry;
      for (int port = 0; port < NODES; port++) begin
        if (u_env.g_plane[plane].u_fe.cell_out_valid[port]) begin
          frame = u_env.g_plane[plane].u_fe.cell_out[512*port+:512];
          if (frame[`GSF_HDR_DELIM] == `GSF_K_CTRL) begin
            plane_ctrl_from[port]++;
            for (int index = 1; index <= TALLY_ENTRIES && index <= int'(frame[`GSF_HDR_BCNT]);
                 index++) begin
              entry = frame[64+32*index+:32];
              plane_entries[TALLY_TYPES*port+int'(entry[`GSF_ENT_TYPE])]++;
            end
          end
        end

        // The popped cell is still in the plane's output register here
        if (u_env.g_plane[plane].u_fe.cell_in_pop[port]) begin
          frame = u_env.g_plane[plane].u_fe.cell_in[512*port+:512];
          if (frame[`GSF_HDR_DELIM] == `GSF_K_CTRL) begin
            plane_ctrl_to[port]++;
            plane_last[port] = u_env.cycle;
          end
        end
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Counters against the cells seen
  // ----------------------------------------------------------------------------
  int base_wire_ctrl      [NODES];
  int base_wire_cut       [NODES];
  int base_wire_entries   [NODES*TALLY_TYPES];
  int base_plane_ctrl_from[NODES];
  int base_plane_ctrl_to  [NODES];
  int base_cells_from     [NODES*LINKS];
  int base_cells_to       [NODES*LINKS];

  initial begin
    for (int node = 0; node < NODES; node++) begin
      base_wire_ctrl[node] = 0;
      base_wire_cut[node] = 0;
      base_plane_ctrl_from[node] = 0;
      base_plane_ctrl_to[node] = 0;
    end
    for (int index = 0; index < NODES * TALLY_TYPES; index++) base_wire_entries[index] = 0;
    for (int index = 0; index < NODES * LINKS; index++) begin
      base_cells_from[index] = 0;
      base_cells_to[index] = 0;
    end
  end

  task automatic tally_base(input int node);
    base_wire_ctrl[node] = wire_ctrl[node];
    base_wire_cut[node] = wire_cut[node];
    base_plane_ctrl_from[node] = plane_ctrl_from[node];
    base_plane_ctrl_to[node] = plane_ctrl_to[node];
    for (int kind = 0; kind < TALLY_TYPES; kind++)
      base_wire_entries[TALLY_TYPES*node+kind] = wire_entries[TALLY_TYPES*node+kind];
    for (int link = 0; link < LINKS; link++) begin
      base_cells_from[LINKS*node+link] = u_env.fe_count(u_env.fabric_port(node, link), FC_RX_CELL);
      base_cells_to[LINKS*node+link] = u_env.fe_count(u_env.fabric_port(node, link), FC_TX_NEW);
    end
  endtask

  // Cells from before a reset can still reach the plane, and cells the plane
  // starts toward the node before it sees the reset are ignored there, so
  // the base is taken once every plane has dropped the node's link.
  task automatic tally_rebase(input int node);
    logic   down;
    longint start;
    start = u_env.cycle;
    do begin
      @(posedge clk);
      down = 1'b1;
      for (int link = 0; link < LINKS; link++)
        if (u_env.fe_link_up[u_env.fabric_port(node, link)]) down = 1'b0;
    end while (!down && u_env.cycle - start < 2000);
    if (!down) u_env.fail($sformatf("node %0d: plane links still up 2000 cycles after its reset", node));
    tally_base(node);
  endtask

  function automatic longint tally_last(input int node);
    return wire_last[node] > plane_last[node] ? wire_last[node] : plane_last[node];
  endfunction

  function automatic longint tally_fabric_sum(input int node);
    longint total;
    total = 0;
    for (int link = 0; link < LINKS; link++) begin
      total += u_env.fe_count(u_env.fabric_port(node, link), FC_RX_CELL);
      total += u_env.fe_count(u_env.fabric_port(node, link), FC_TX_NEW);
    end
    return total;
  endfunction

  function automatic int tally_event(input int kind);
    case (kind)
      int'(`GSF_ET_REQUEST): return `GSF_EV_REQUEST;
      int'(`GSF_ET_RETURN):  return `GSF_EV_RETURN;
      default:               return `GSF_EV_GRANT;
    endcase
  endfunction

  function automatic string tally_name(input int kind);
    case (kind)
      int'(`GSF_ET_REQUEST): return "REQUEST";
      int'(`GSF_ET_RETURN):  return "RETURN";
      default:               return "GRANT";
    endcase
  endfunction

  // Counters are read only in a window with no cell moving on the node's
  // links, so nothing counted is still on its way. A link failure can cut a
  // control cell before its first word leaves, or hand its waiting one to
  // another link, so each failure allows two control cells, and their
  // entries, more than the links carried.
  task automatic tally_check(input int node, input int failures, input logic receive,
                             input string step);
    int          tries;
    longint      start;
    longint      cells_before;
    logic        quiet;
    int          ctrl_tx;
    int          ctrl_rx;
    int          counted      [3];
    int          cell_tx      [LINKS];
    int          cell_rx      [LINKS];
    int          no_slot      [LINKS];
    int          sent;
    int          cut;
    int          accepted;
    int          started;
    int          excess;
    int          kinds        [3];
    logic [11:0] link_base;
    kinds = '{int'(`GSF_ET_REQUEST), int'(`GSF_ET_RETURN), int'(`GSF_ET_GRANT)};

    tries = 0;
    do begin
      while (u_env.cycle - tally_last(node) < TALLY_QUIET) @(posedge clk);
      start = u_env.cycle;
      cells_before = tally_fabric_sum(node);
      u_env.read_counter(node, u_env.REG_NODE_CNT + 12'(4 * `GSF_EV_CTRL_TX), ctrl_tx);
      u_env.read_counter(node, u_env.REG_NODE_CNT + 12'(4 * `GSF_EV_CTRL_RX), ctrl_rx);
      for (int index = 0; index < 3; index++)
        u_env.read_counter(node, u_env.REG_NODE_CNT + 12'(4 * tally_event(kinds[index])),
                           counted[index]);
      for (int link = 0; link < LINKS; link++) begin
        link_base = u_env.REG_LINK_CNT + 12'(64 * link);
        u_env.read_counter(node, link_base + 12'(4 * `GSF_LEV_CELL_TX), cell_tx[link]);
        u_env.read_counter(node, link_base + 12'(4 * `GSF_LEV_CELL_RX), cell_rx[link]);
        u_env.read_counter(node, link_base + 12'(4 * `GSF_LEV_NO_SLOT), no_slot[link]);
      end
      u_env.wait_cycles(TALLY_QUIET);
      quiet = tally_last(node) < start && tally_fabric_sum(node) == cells_before;
      tries++;
    end while (!quiet && tries < TALLY_TRIES && !u_env.apb_dead);
    if (!quiet) begin
      u_env.fail($sformatf("%0s: node %0d links never quiet for %0d cycles in %0d tries", step,
                           node, 2 * TALLY_QUIET, tries));
      return;
    end

    // Control cells handed to a link
    sent = wire_ctrl[node] - base_wire_ctrl[node];
    cut = wire_cut[node] - base_wire_cut[node];
    accepted = plane_ctrl_from[node] - base_plane_ctrl_from[node];
    $display("tally: %0s: node %0d CTRL_TX %0d, %0d new control cells started on its links (%0d cut), %0d accepted by the planes",
             step, node, ctrl_tx, sent, cut, accepted);
    if (ctrl_tx < sent || ctrl_tx > sent + 2 * failures)
      u_env.fail($sformatf("%0s: node %0d CTRL_TX %0d, but %0d new control cells left on its links (%0d link failures)",
                           step, node, ctrl_tx, sent, failures));

    // Entries placed in those cells
    excess = 0;
    for (int index = 0; index < 3; index++) begin
      started = wire_entries[TALLY_TYPES*node+kinds[index]] -
          base_wire_entries[TALLY_TYPES*node+kinds[index]];
      $display("tally: %0s: node %0d %0s %0d, %0d entries in new control cells on its links",
               step, node, tally_name(kinds[index]), counted[index], started);
      if (counted[index] < started)
        u_env.fail($sformatf("%0s: node %0d %0s %0d, but %0d entries left on its links", step,
                             node, tally_name(kinds[index]), counted[index], started));
      else excess += counted[index] - started;
    end
    if (excess > TALLY_ENTRIES * (cut + 2 * failures))
      u_env.fail($sformatf("%0s: node %0d counted %0d request, return and grant entries more than left on its links (%0d cut cells, %0d link failures)",
                           step, node, excess, cut, failures));

    // Cells of each link in both directions
    for (int link = 0; link < LINKS; link++) begin
      started = u_env.fe_count(u_env.fabric_port(node, link), FC_RX_CELL) -
          base_cells_from[LINKS*node+link];
      if (failures == 0 && cell_tx[link] != started)
        u_env.fail($sformatf("%0s: node %0d link %0d CELL_TX %0d, plane accepted %0d", step, node,
                             link, cell_tx[link], started));
      if (!receive) continue;
      started = u_env.fe_count(u_env.fabric_port(node, link), FC_TX_NEW) -
          base_cells_to[LINKS*node+link];
      if (cell_rx[link] != started)
        u_env.fail($sformatf("%0s: node %0d link %0d CELL_RX %0d, plane sent %0d new cells", step,
                             node, link, cell_rx[link], started));
      if (no_slot[link] != 0)
        u_env.fail($sformatf("%0s: node %0d link %0d NO_SLOT %0d", step, node, link,
                             no_slot[link]));
    end
    if (receive) begin
      started = plane_ctrl_to[node] - base_plane_ctrl_to[node];
      $display("tally: %0s: node %0d CTRL_RX %0d, planes started %0d new control cells toward it",
               step, node, ctrl_rx, started);
      if (ctrl_rx != started)
        u_env.fail($sformatf("%0s: node %0d CTRL_RX %0d, planes sent it %0d new control cells",
                             step, node, ctrl_rx, started));
    end
  endtask

  // ----------------------------------------------------------------------------
  // Reset of one edge
  // ----------------------------------------------------------------------------

  // Link words from the edge after a reset until INIT_DONE reads 1. The
  // watch is set with a nonblocking write, because the edge that samples
  // rst_n low still sees the words from before the reset.
  logic [NODES-1:0] restart_watch = '0;
  int               restart_words_bad[NODES];

  initial for (int node = 0; node < NODES; node++) restart_words_bad[node] = 0;

  always @(posedge clk) begin : restart_monitor
    logic [31:0] word;
    for (int node = 0; node < NODES; node++) begin
      if (!restart_watch[node]) continue;
      for (int link = 0; link < LINKS; link++) begin
        word = u_env.pcs_tx_data[node][32*link+:32];
        if (!ports_idle_word(u_env.pcs_tx_ctl[node][link], word)) begin
          restart_words_bad[node]++;
          if (restart_words_bad[node] <= RESTART_WORDS_SHOWN)
            $display("restart: cycle %0d: node %0d link %0d sends ctl %0b word 0x%08h before INIT_DONE",
                     u_env.cycle, node, link, u_env.pcs_tx_ctl[node][link], word);
        end
      end
    end
  end

  // The reset is asserted at one edge and released at the next, so exactly
  // one edge samples rst_n low. The first access starts in the first cycle
  // after it and reads STATUS, and software then starts the node.
  task automatic restart_one_edge(input int victim);
    logic [31:0] status;
    logic [31:0] causes;
    longint      released;
    int          polls;
    int          data_slots;

    $display("restart: cycle %0d: node %0d reset for one edge", u_env.cycle, victim);
    u_env.reset_assert(victim);
    @(posedge clk);
    restart_watch[victim] <= 1'b1;
    u_env.reset_release(victim);
    released = u_env.cycle;
    fork
      tally_rebase(victim);
    join_none

    // Initialization writes every word of buffers over a thousand cells
    // deep, so it can't have ended by the first access
    u_env.apb_read(victim, u_env.REG_STATUS, status);
    u_env.apb_read(victim, u_env.REG_INT_STATUS, causes);
    $display("restart: cycle %0d: node %0d first reads after reset: STATUS 0x%08h INT_STATUS 0x%08h",
             u_env.cycle, victim, status, causes);
    if (status[0])
      u_env.fail($sformatf("node %0d: STATUS.INIT_DONE reads 1 in the first access after a reset of one edge",
                           victim));
    if (causes[15])
      u_env.fail($sformatf("node %0d: INT_STATUS.INIT_DONE reads 1 in the second access after a reset of one edge",
                           victim));

    // Initialization ends within INIT_CYCLES
    polls = 0;
    while (!status[0] && u_env.cycle - released <= u_env.INIT_CYCLES + 16 && !u_env.apb_dead) begin
      u_env.apb_read(victim, u_env.REG_STATUS, status);
      polls++;
    end
    restart_watch[victim] <= 1'b0;
    $display("restart: cycle %0d: node %0d INIT_DONE %0b after %0d cycles and %0d polls",
             u_env.cycle, victim, status[0], u_env.cycle - released, polls);
    if (!status[0]) begin
      u_env.fail($sformatf("node %0d: STATUS.INIT_DONE still 0 %0d cycles after reset", victim,
                           u_env.cycle - released));
      return;
    end
    u_env.apb_read(victim, u_env.REG_INT_STATUS, causes);
    if (!causes[15])
      u_env.fail($sformatf("node %0d: STATUS.INIT_DONE set but INT_STATUS.INIT_DONE clear", victim));
    data_slots = u_env.IBUF_CELLS - `GSF_CTRL_SLOTS;
    u_env.apb_expect(victim, u_env.REG_IBUF_FREE, 32'(data_slots), 32'h0000_0FFF);
    u_env.apb_expect(victim, u_env.REG_EBUF_FREE, 32'(data_slots), 32'h0000_0FFF);
    u_env.apb_expect(victim, u_env.REG_EBUF_UNRESERVED, 32'(data_slots), 32'h0000_0FFF);

    // Start as software does
    u_env.node_program(victim, '1);
    for (int node = 0; node < NODES; node++) begin
      u_env.wait_links_up(node, '1, 20000);
      u_env.wait_resync_done(node, 80000);
    end
  endtask

  // A looped node, or one node of the bench in mid-traffic, reset twice for
  // one edge. After each restart its counters must match what the planes
  // saw since the reset.
  task automatic test_reset_one_edge();
    int victim;
    victim = NODES > 2 ? 2 : 0;
    u_env.bring_up_all();
    if (u_env.errors != 0) return;
    for (int round = 0; round < 2; round++) begin
      traffic_run = 1'b1;
      fork
        begin
          if (NODES > 1) background_traffic(3000);
        end
        begin
          if (NODES == 1)
            for (int index = 0; index < 16; index++)
              u_env.send(0, 0, random_range(0, CLASSES - 1), random_range(600, 3000));
          u_env.wait_cycles(random_range(1500, 4000));
          u_env.u_sb.open_loss_window(victim);
          restart_one_edge(victim);
          u_env.u_sb.close_loss_window(victim);
          u_env.wait_cycles(2000);
          traffic_run = 1'b0;
        end
      join
      u_env.drain(u_env.errors != 0 ? 40000 : 400000);
      tally_check(victim, 0, 1'b1, $sformatf("round %0d", round));
    end
    if (restart_words_bad[victim] != 0)
      u_env.fail($sformatf("node %0d: %0d link words other than idle in training state reset before INIT_DONE",
                           victim, restart_words_bad[victim]));
    if (NODES > 1) every_flow_traffic();
    else random_traffic(packet_count(12), 64, 3000, 1'b1);
    u_env.drain(u_env.errors != 0 ? 40000 : 400000);
    end_checks_lossy();
  endtask

  // ----------------------------------------------------------------------------
  // Peer on one plane
  // ----------------------------------------------------------------------------

  // Node 1 has the lane of one plane only, and the other nodes stay in reset
  task automatic one_plane_bring_up(input int plane);
    logic [NODES-1:0] active;
    logic [LINKS-1:0] links [NODES];
    active = '0;
    active[0] = 1'b1;
    active[1] = 1'b1;
    for (int node = 0; node < NODES; node++) links[node] = '1;
    links[1] = LINKS'(1) << plane;
    for (int link = 0; link < LINKS; link++)
      if (link != plane) u_env.link_alive[u_env.fabric_port(1, link)] = 1'b0;
    ports_bring_up(active, links);
  endtask

  function automatic logic [NODES-1:0] one_plane_active();
    logic [NODES-1:0] active;
    active = '0;
    active[0] = 1'b1;
    active[1] = 1'b1;
    return active;
  endfunction

  // Node 0 loses the lane of node 1's plane for 3,000 cycles with nothing
  // granted toward node 1, so only control cells meet the unreachable peer.
  // Packets both ways are queued while the lane is down. The lane is dropped
  // after a quiet spell on node 0's links, so no cell is cut or waiting on
  // the failing link and every count must match exactly.
  task automatic test_counts_one_plane_peer();
    int     plane;
    int     port;
    longint lost_at;
    if (NODES < 2) begin
      u_env.fail("needs two nodes");
      return;
    end
    plane = 1;
    one_plane_bring_up(plane);
    if (u_env.errors != 0) return;
    port = u_env.fabric_port(0, plane);
    u_env.wait_cycles(2000);
    while (u_env.cycle - tally_last(0) < TALLY_QUIET) @(posedge clk);

    u_env.u_sb.open_loss_window(0);
    $display("counts: cycle %0d: lane of node 0 link %0d lost", u_env.cycle, plane);
    u_env.link_alive[port] = 1'b0;
    lost_at = u_env.cycle;
    u_env.wait_cycles(200);
    u_env.u_sb.close_loss_window(0);
    for (int index = 0; index < 6; index++) begin
      u_env.send(0, 1, random_range(0, CLASSES - 1), random_range(200, 3000));
      u_env.send(1, 0, random_range(0, CLASSES - 1), random_range(200, 3000));
      u_env.send(0, 0, random_range(0, CLASSES - 1), random_range(200, 3000));
    end
    while (u_env.cycle - lost_at < 3000) @(posedge clk);
    $display("counts: cycle %0d: lane of node 0 link %0d back", u_env.cycle, plane);
    u_env.link_alive[port] = 1'b1;
    u_env.wait_links_up(0, '1, 20000);
    u_env.wait_resync_done(0, 80000);
    u_env.wait_resync_done(1, 80000);

    for (int class_index = 0; class_index < CLASSES; class_index++) begin
      for (int source = 0; source < 2; source++) begin
        for (int dest = 0; dest < 2; dest++)
          u_env.send(source, dest, class_index, random_range(64, 2000));
      end
    end
    u_env.drain(u_env.errors != 0 ? 40000 : 400000);
    tally_check(0, 0, 1'b0, "node 0 after its lane loss");
    tally_check(1, 0, 1'b1, "node 1 on one plane");
    ports_end_checks(one_plane_active(), 1'b0);
  endtask

  // ----------------------------------------------------------------------------
  // Lane losses under traffic
  // ----------------------------------------------------------------------------

  // Node 0 keeps sending to node 1 while it loses the lane of node 1's only
  // plane, so cells for an unreachable destination are picked. The plane is
  // that of link 0, whose failure frees its replay list while the picked
  // cells are discarded.
  task automatic test_release_last_plane();
    int plane;
    int port;
    if (NODES < 2) begin
      u_env.fail("needs two nodes");
      return;
    end
    plane = 0;
    one_plane_bring_up(plane);
    if (u_env.errors != 0) return;
    port = u_env.fabric_port(0, plane);

    // A quarter of the port rate each, so node 1's one link carries the load
    // both ways with room to spare and no packet is dropped for want of a
    // free slot outside the loss windows
    for (int node = 0; node < 2; node++) u_env.src_gap[16*node+:16] = 16'd750;
    ports_load_run = 1'b1;
    fork
      ports_load(one_plane_active(), 64, 3000, 4);
      begin
        for (int round = 0; round < 6; round++) begin
          u_env.wait_cycles(random_range(1000, 3000));
          u_env.u_sb.open_loss_window(0);
          u_env.u_sb.open_loss_window(1);
          $display("release: cycle %0d: lane of node 0 link %0d lost", u_env.cycle, plane);
          u_env.link_alive[port] = 1'b0;
          u_env.wait_cycles(random_range(300, 1500));
          u_env.link_alive[port] = 1'b1;
          u_env.wait_links_up(0, '1, 20000);
          u_env.wait_resync_done(0, 80000);
          u_env.wait_resync_done(1, 80000);
          u_env.u_sb.close_loss_window(0);
          u_env.u_sb.close_loss_window(1);
        end
        u_env.wait_cycles(3000);
        ports_load_run = 1'b0;
      end
    join
    for (int class_index = 0; class_index < CLASSES; class_index++) begin
      for (int source = 0; source < 2; source++) begin
        for (int dest = 0; dest < 2; dest++)
          u_env.send(source, dest, class_index, random_range(64, 2000));
      end
    end
    u_env.drain(u_env.errors != 0 ? 20000 : 100000);
    ports_end_checks(one_plane_active(), 1'b0);
  endtask

  // Lane losses of one link of a node, or of every link but one, under
  // traffic between every pair. A loss starts before the links of the last
  // one have trained again, so the plane masks of several nodes are short
  // at once and some destinations become unreachable for a while.
  task automatic test_release_lane_losses(input logic all_but_one);
    int node;
    int keep;
    u_env.bring_up_all();
    if (u_env.errors != 0) return;
    for (int index = 0; index < NODES; index++) u_env.u_sb.open_loss_window(index);
    traffic_run = 1'b1;
    fork
      background_traffic(3000);
      begin
        for (int round = 0; round < 12; round++) begin
          u_env.wait_cycles(random_range(300, 1500));
          node = random_range(0, NODES - 1);
          keep = random_range(0, LINKS - 1);
          $display("release: cycle %0d: node %0d loses %0s link %0d", u_env.cycle, node,
                   all_but_one ? "every lane but that of" : "the lane of", keep);
          for (int link = 0; link < LINKS; link++)
            if (all_but_one ? link != keep : link == keep)
              u_env.link_alive[u_env.fabric_port(node, link)] = 1'b0;
          u_env.wait_cycles(random_range(200, 1500));
          for (int link = 0; link < LINKS; link++)
            u_env.link_alive[u_env.fabric_port(node, link)] = 1'b1;
        end
        traffic_run = 1'b0;
      end
    join
    for (int index = 0; index < NODES; index++) u_env.wait_links_up(index, '1, 20000);
    for (int index = 0; index < NODES; index++) u_env.wait_resync_done(index, 80000);
    for (int index = 0; index < NODES; index++) u_env.u_sb.close_loss_window(index);
    every_flow_traffic();
    u_env.drain(u_env.errors != 0 ? 20000 : 100000);
    end_checks_lossy();
  endtask

  // ----------------------------------------------------------------------------
  // Every lane of a looped node at once
  // ----------------------------------------------------------------------------
  localparam int LANES_WHOLE_LOSSES = 3;
  localparam int LANES_SINGLE_LOSSES = 3;

  // Node 0 loses every lane together, or the lane of one link when single is
  // set, for 600 to 1,200 cycles, and its links must train again
  task automatic lanes_drop(input logic single);
    int link;
    int length;
    link = random_range(0, LINKS - 1);
    length = random_range(600, 1200);
    if (single)
      $display("lanes: cycle %0d: node 0 loses the lane of link %0d for %0d cycles", u_env.cycle,
               link, length);
    else
      $display("lanes: cycle %0d: node 0 loses every lane for %0d cycles", u_env.cycle, length);
    for (int index = 0; index < LINKS; index++)
      if (!single || index == link) u_env.link_alive[u_env.fabric_port(0, index)] = 1'b0;
    u_env.wait_cycles(length);
    for (int index = 0; index < LINKS; index++)
      u_env.link_alive[u_env.fabric_port(0, index)] = 1'b1;
    u_env.wait_links_up(0, '1, 20000);
    $display("lanes: cycle %0d: node 0 links up again", u_env.cycle);
  endtask

  // A looped node at the full port rate in every class loses every lane at
  // once, three times. The mixed form puts three losses of one lane among
  // them in random order. A loss of every lane starts a resync while no link
  // is up, and the next loss comes 0 to 3,000 cycles after the links are up
  // again, often before that resync has ended. Once the last resync is over
  // the load stops, the backlog drains and the loss window closes, and then
  // every packet of every class must be delivered.
  task automatic test_all_lanes_loss(input logic mixed);
    logic [NODES-1:0] active;
    logic             single   [LANES_WHOLE_LOSSES+LANES_SINGLE_LOSSES];
    logic             kept;
    int               rounds;
    int               other;
    logic [     31:0] status;
    if (NODES != 1) begin
      u_env.fail("needs the looped node");
      return;
    end
    active = '1;

    // Order of the losses
    rounds = mixed ? LANES_WHOLE_LOSSES + LANES_SINGLE_LOSSES : LANES_WHOLE_LOSSES;
    for (int round = 0; round < rounds; round++) single[round] = round >= LANES_WHOLE_LOSSES;
    for (int round = rounds - 1; round > 0; round--) begin
      other = random_range(0, round);
      kept = single[round];
      single[round] = single[other];
      single[other] = kept;
    end

    u_env.bring_up_all();
    if (u_env.errors != 0) return;

    // The port rate exceeds what the egress shaper grants, so the ingress
    // buffer fills and packets of the load may be refused or dropped
    u_env.u_sb.refusal_allowed = 1'b1;
    ports_load_run = 1'b1;
    fork
      ports_load(active, 64, 1518, 8);
      begin
        u_env.wait_cycles(random_range(2000, 5000));
        u_env.u_sb.open_loss_window(0);
        for (int round = 0; round < rounds && u_env.errors == 0; round++) begin
          if (round != 0) u_env.wait_cycles(random_range(0, 3000));
          lanes_drop(single[round]);
        end
        u_env.wait_resync_done(0, 80000);
        $display("lanes: cycle %0d: node 0 resyncs done", u_env.cycle);
        u_env.wait_cycles(2000);
        ports_load_run = 1'b0;
      end
    join
    u_env.u_sb.refusal_allowed = 1'b0;
    if (u_env.errors != 0) return;

    // Backlog out, then every packet must arrive
    ports_wait_input_idle(0, 20000);
    u_env.drain(200000);
    u_env.u_sb.close_loss_window(0);
    $display("lanes: cycle %0d: loss window closed", u_env.cycle);
    for (int round = 0; round < 6; round++)
      for (int class_index = 0; class_index < CLASSES; class_index++)
        u_env.send(0, 0, class_index, random_range(64, 1518));
    u_env.drain(u_env.errors != 0 ? 20000 : 200000);
    end_checks_lossy();

    // Every link went down on lane loss and is up again
    for (int link = 0; link < LINKS; link++) begin
      link_state(0, link, status);
      if (status[2:0] != `GSF_LINK_UP || status[14:12] != 3'd1)
        u_env.fail($sformatf("node 0 link %0d status 0x%08h at the end", link, status));
    end
  endtask
