// ============================================================================
// gsf_tb_tests_ports.svh
// Packet port, control cell, reset and accounting tests
// ============================================================================

  localparam logic [31:0] PORTS_VOQ_READ = 32'd1;
  localparam logic [31:0] PORTS_VOQ_WRITE = 32'd2;
  localparam logic [31:0] PORTS_VOQ_FLUSH = 32'd4;
  localparam logic [11:0] PORTS_REG_QUANTUM0 = 12'h0A4;
  localparam logic [11:0] PORTS_REG_WEIGHT0 = 12'h0AC;
  localparam logic [11:0] PORTS_REG_REFRESH_TIME = 12'h0C4;
  localparam logic [11:0] PORTS_REG_RESYNC_TIMER = 12'h0CC;
  localparam logic [11:0] PORTS_REG_CTRL_GAP = 12'h0D0;
  localparam int PORTS_LOSS_TIMEOUT = 1024;
  localparam int PORTS_RESYNC_TIMER = 2048;

  // Four messages of a resync, each within LOSS_TIMEOUT, the longest drain,
  // and one repeat for each of freeze, state and resync request, because a
  // failing link can take one copy of each with it.
  localparam int PORTS_RESYNC_BOUND = 6 * PORTS_LOSS_TIMEOUT + 4 * PORTS_RESYNC_TIMER;

  // ----------------------------------------------------------------------------
  // Monitors
  // ----------------------------------------------------------------------------

  // Runs of s_axis_tready low under a waiting beat
  logic   [NODES-1:0] ports_ready_watch = '0;
  logic   [NODES-1:0] ports_inside = '0;
  int                 ports_ready_run         [NODES];
  int                 ports_ready_longest     [NODES];
  longint             ports_ready_longest_at  [NODES];
  logic   [NODES-1:0] ports_ready_longest_in = '0;
  int                 ports_ready_long_runs   [NODES];

  initial begin
    for (int node = 0; node < NODES; node++) begin
      ports_ready_run[node] = 0;
      ports_ready_longest[node] = 0;
      ports_ready_longest_at[node] = 0;
      ports_ready_long_runs[node] = 0;
    end
  end

  always @(posedge clk) begin : ports_ready_monitor
    for (int node = 0; node < NODES; node++) begin
      if (ports_ready_watch[node] && u_env.s_axis_tvalid[node] === 1'b1 &&
          u_env.s_axis_tready[node] !== 1'b1) begin
        ports_ready_run[node]++;
        if (ports_ready_run[node] > ports_ready_longest[node]) begin
          ports_ready_longest[node] = ports_ready_run[node];
          ports_ready_longest_at[node] = u_env.cycle;
          ports_ready_longest_in[node] = ports_inside[node];
        end
      end else begin
        if (ports_ready_run[node] > 1) ports_ready_long_runs[node]++;
        ports_ready_run[node] = 0;
      end
      if (u_env.s_axis_tvalid[node] === 1'b1 && u_env.s_axis_tready[node] === 1'b1)
        ports_inside[node] = !u_env.s_axis_tlast[node];
      if (!u_env.node_rst_n[node]) ports_inside[node] = 1'b0;
    end
  end

  // Packet and link outputs at and after a reset
  logic   [NODES-1:0] ports_reset_watch = '0;
  logic   [NODES-1:0] ports_link_quiet = '0;
  int                 ports_low_edges         [NODES];
  int                 ports_resets_seen       [NODES];
  int                 ports_first_ready       [NODES];
  int                 ports_first_taken       [NODES];
  int                 ports_words_bad         [NODES];

  initial begin
    for (int node = 0; node < NODES; node++) begin
      ports_low_edges[node] = 0;
      ports_resets_seen[node] = 0;
      ports_first_ready[node] = 0;
      ports_first_taken[node] = 0;
      ports_words_bad[node] = 0;
    end
  end

  function automatic logic ports_idle_word(input logic ctl, input logic [31:0] data);
    return ctl ? data[7:0] == `GSF_K_IDLE && data[`GSF_IDLE_STATE_LSB+:2] == `GSF_TRAIN_RESET :
        data == 32'd0;
  endfunction

  always @(posedge clk) begin : ports_reset_monitor
    logic [31:0] word;
    logic        first_edge;
    for (int node = 0; node < NODES; node++) begin
      first_edge = u_env.node_rst_n[node] && ports_low_edges[node] > 0;
      if (ports_reset_watch[node]) begin

        // First edge that samples rst_n high again
        if (first_edge) begin
          ports_resets_seen[node]++;
          if (u_env.s_axis_tready[node] !== 1'b0) begin
            ports_first_ready[node]++;
            if (u_env.s_axis_tvalid[node] === 1'b1) ports_first_taken[node]++;
            $display("ports: cycle %0d: node %0d s_axis_tready %0b tvalid %0b at the first edge after a reset of %0d cycles",
                     u_env.cycle, node, u_env.s_axis_tready[node], u_env.s_axis_tvalid[node],
                     ports_low_edges[node]);
          end
        end

        // Idle words only, from the end of reset until the links are enabled
        if (ports_link_quiet[node] || first_edge) begin
          for (int link = 0; link < LINKS; link++) begin
            word = u_env.pcs_tx_data[node][32*link+:32];
            if (!ports_idle_word(u_env.pcs_tx_ctl[node][link], word)) begin
              ports_words_bad[node]++;
              if (ports_words_bad[node] <= 5)
                $display("ports: cycle %0d: node %0d link %0d sends ctl %0b word 0x%08h before its links are enabled (rst_n %0b)",
                         u_env.cycle, node, link, u_env.pcs_tx_ctl[node][link], word,
                         u_env.node_rst_n[node]);
            end
          end
        end
      end

      // The window opens at the second edge of reset, or at its end when shorter
      if (!u_env.node_rst_n[node]) begin
        ports_low_edges[node]++;
        if (ports_low_edges[node] >= 2) ports_link_quiet[node] = 1'b1;
      end else begin
        if (first_edge) ports_link_quiet[node] = 1'b1;
        ports_low_edges[node] = 0;
      end
      if (u_env.apb_psel[node] && u_env.apb_penable[node] && u_env.apb_pready[node] &&
          u_env.apb_pwrite[node] && u_env.apb_paddr[node] == u_env.REG_LINK_ENABLE)
        ports_link_quiet[node] = 1'b0;
    end
  end

  // Control cells forged into node 0 and the answers they draw
  localparam logic [5:0] PORTS_FORGED_MASK = 6'b000110;
  logic   [511:0]     ports_template = '0;
  logic               ports_template_valid = 1'b0;
  logic               ports_ack_watch = 1'b0;
  int                 ports_acks_seen = 0;

  if (NODES > 1) begin : g_ports_forge
    for (genvar plane = 0; plane < LINKS; plane++) begin : g_plane_watch
      always @(posedge clk) begin
        logic [511:0] frame;
        logic [ 31:0] entry;

        // Latest control cell from node 1 to node 0
        if (u_env.g_plane[plane].u_fe.cell_out_valid[1]) begin
          frame = u_env.g_plane[plane].u_fe.cell_out[512+:512];
          if (frame[`GSF_HDR_DELIM] == `GSF_K_CTRL && frame[`GSF_HDR_DEST] == u_env.id_of(0)) begin
            ports_template = frame;
            ports_template_valid = 1'b1;
          end
        end

        // Mask acknowledgements from node 0 that echo the forged mask
        if (ports_ack_watch && u_env.g_plane[plane].u_fe.cell_out_valid[0]) begin
          frame = u_env.g_plane[plane].u_fe.cell_out[0+:512];
          if (frame[`GSF_HDR_DELIM] == `GSF_K_CTRL) begin
            for (int index = 1; index <= 13 && index <= int'(frame[`GSF_HDR_BCNT]); index++) begin
              entry = frame[64+32*index+:32];
              if (entry[`GSF_ENT_TYPE] == 3'd4 && entry[`GSF_ENT_MASK] == PORTS_FORGED_MASK) begin
                ports_acks_seen++;
                $display("ports: cycle %0d: node 0 acknowledges forged mask 0x%02h on plane %0d to node id %0d",
                         u_env.cycle, PORTS_FORGED_MASK, plane, frame[`GSF_HDR_DEST]);
              end
            end
          end
        end
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Helpers
  // ----------------------------------------------------------------------------
  function automatic int ports_counter_address(input int event_index);
    return int'(u_env.REG_NODE_CNT) + 4 * event_index;
  endfunction

  task automatic ports_counter(input int node, input int event_index, output int value);
    u_env.read_counter(node, 12'(ports_counter_address(event_index)), value);
  endtask

  // Lowest node identifier of the build that no node of the testbench carries
  function automatic logic [5:0] ports_absent_id();
    for (int id = 0; id < u_env.BUILD_NODES; id++) begin
      if (u_env.u_sb.dest_index(6'(id)) < 0) return 6'(id);
    end
    return 6'd63;
  endfunction

  function automatic logic [63:0] ports_present(input logic [NODES-1:0] active);
    logic [63:0] mask;
    mask = 64'd0;
    for (int node = 0; node < NODES; node++) if (active[node]) mask[u_env.id_of(node)] = 1'b1;
    return mask;
  endfunction

  task automatic ports_program(input int node, input logic [NODES-1:0] active);
    logic [63:0] mask;
    mask = ports_present(active);
    u_env.wait_init_done(node);
    u_env.apb_write(node, u_env.REG_NODE_ID, {26'd0, u_env.id_of(node)});
    u_env.apb_write(node, u_env.REG_PEER_PRESENT_LO, mask[31:0]);
    u_env.apb_write(node, u_env.REG_PEER_PRESENT_HI, mask[63:32]);
    u_env.apb_write(node, u_env.REG_LINK_ENABLE, '1);
    u_env.apb_write(node, u_env.REG_CTRL, 32'd1);
    u_env.node_enabled[node] = 1'b1;
  endtask

  // Bring-up of the active nodes only, the others held in reset
  task automatic ports_bring_up(input logic [NODES-1:0] active, input logic [LINKS-1:0] links[NODES]);
    for (int node = 0; node < NODES; node++) begin
      u_env.reset_assert(node);
      u_env.u_sb.node_present[node] = active[node];
    end
    u_env.wait_cycles(8);
    for (int node = 0; node < NODES; node++) if (active[node]) u_env.reset_release(node);
    for (int node = 0; node < NODES; node++) if (active[node]) ports_program(node, active);
    for (int node = 0; node < NODES; node++)
      if (active[node]) u_env.wait_links_up(node, links[node], 20000);
    for (int node = 0; node < NODES; node++)
      if (active[node]) u_env.wait_resync_done(node, 40000);
  endtask

  function automatic int ports_pick(input logic [NODES-1:0] active);
    int choice;
    do choice = random_range(0, NODES - 1); while (!active[choice]);
    return choice;
  endfunction

  // Every active source kept busy while ports_load_run is set. Node 0 sends
  // nothing to the destinations in ports_blocked, and with ports_cross set
  // no node sends to itself.
  logic             ports_load_run = 1'b0;
  logic [NODES-1:0] ports_blocked = '0;
  logic             ports_cross = 1'b0;

  task automatic ports_load(input logic [NODES-1:0] active, input int min_length,
                            input int max_length, input int depth);
    while (ports_load_run) begin
      for (int node = 0; node < NODES; node++) begin
        if (active[node] && u_env.node_rst_n[node] && u_env.src_queued[node] < depth)
          u_env.send(node, ports_pick((node == 0 ? active & ~ports_blocked : active) &
                                      ~(ports_cross ? NODES'(1) << node : '0)),
                     random_range(0, CLASSES - 1), random_range(min_length, max_length));
      end
      @(posedge clk);
    end
  endtask

  task automatic ports_wait_input_idle(input int node, input int cycles);
    int waited;
    waited = 0;
    while ((u_env.src_queued[node] != 0 || u_env.s_axis_tvalid[node] === 1'b1) && waited < cycles)
    begin
      @(posedge clk);
      waited++;
    end
    if (waited >= cycles) u_env.fail($sformatf("node %0d input still busy after %0d cycles", node,
                                               cycles));
  endtask

  // End checks over the active nodes
  task automatic ports_end_checks(input logic [NODES-1:0] active, input logic lossless);
    if (!lossless) u_env.wait_cycles(4000);
    u_env.u_sb.final_check();
    u_env.check_fabric();
    for (int node = 0; node < NODES; node++) begin
      if (!active[node]) continue;
      if (lossless) u_env.check_node_counters(node, 1'b1);
      u_env.check_idle_space(node);
      if (lossless) u_env.check_clean_interrupts(node);
      else u_env.check_losses(node);
    end
  endtask

  // PEER_RESYNC bit of one node identifier at one node
  task automatic ports_resync_bit(input int node, input logic [5:0] id, output logic value);
    logic [31:0] data;
    u_env.apb_read(node, id < 32 ? u_env.REG_PEER_RESYNC_LO : u_env.REG_PEER_RESYNC_HI, data);
    value = data[id[4:0]];
  endtask

  // ----------------------------------------------------------------------------
  // Admission against the occupancy of every earlier packet
  // ----------------------------------------------------------------------------
  task automatic test_ports_admission_threshold();
    logic [ 5:0] absent;
    logic [31:0] occupancy;
    int          threshold;
    int          expect_occupancy;
    int          expect_in;
    int          expect_refused;
    int          in_before;
    int          refused_before;
    int          in_count;
    int          refused;
    u_env.bring_up_all();
    if (u_env.errors != 0) return;
    absent = ports_absent_id();
    threshold = 11;
    u_env.apb_write(0, u_env.REG_VOQ_SEL, 32'(int'(absent) * CLASSES));
    u_env.apb_write(0, u_env.REG_VOQ_DATA, 32'(threshold));
    u_env.apb_write(0, u_env.REG_VOQ_CMD, PORTS_VOQ_WRITE);
    u_env.wait_voq_idle(0);
    ports_counter(0, `GSF_EV_PKT_IN, in_before);
    ports_counter(0, `GSF_EV_DROP_REFUSED, refused_before);

    // Nothing leaves a VOQ of an absent destination
    expect_occupancy = 0;
    expect_in = 0;
    expect_refused = 0;
    for (int index = 0; index < 20; index++) begin
      if (expect_occupancy < threshold) begin
        expect_occupancy += packet_cells(64);
        expect_in++;
      end else begin
        expect_refused++;
      end
      u_env.send_to_id(0, absent, 3'd0, 64);
    end
    ports_wait_input_idle(0, 10000);
    u_env.wait_cycles(200);

    u_env.apb_write(0, u_env.REG_VOQ_CMD, PORTS_VOQ_READ);
    u_env.wait_voq_idle(0);
    u_env.apb_read(0, u_env.REG_VOQ_OCC, occupancy);
    ports_counter(0, `GSF_EV_PKT_IN, in_count);
    ports_counter(0, `GSF_EV_DROP_REFUSED, refused);
    in_count -= in_before;
    refused -= refused_before;
    $display("ports admission: VOQ_OCC %0d DROP_REFUSED %0d PKT_IN %0d, expected %0d, %0d and %0d",
             occupancy[15:0], refused, in_count, expect_occupancy, expect_refused, expect_in);
    if (int'(occupancy[15:0]) != expect_occupancy)
      u_env.fail($sformatf("VOQ_OCC %0d after twenty 64-byte packets at threshold %0d, expected %0d",
                           occupancy[15:0], threshold, expect_occupancy));
    if (refused != expect_refused)
      u_env.fail($sformatf("DROP_REFUSED %0d, expected %0d", refused, expect_refused));
    if (in_count != expect_in)
      u_env.fail($sformatf("PKT_IN %0d, expected %0d", in_count, expect_in));

    // Flush gives every slot back
    u_env.apb_write(0, u_env.REG_VOQ_CMD, PORTS_VOQ_FLUSH);
    u_env.wait_voq_idle(0);
    u_env.wait_cycles(2000);
    u_env.u_sb.final_check();
    u_env.check_fabric();
    u_env.check_idle_space(0);
  endtask

  // ----------------------------------------------------------------------------
  // Input ready after giants and runts
  // ----------------------------------------------------------------------------
  task automatic test_ports_tready_drops();
    u_env.bring_up_all();
    if (u_env.errors != 0) return;
    ports_ready_watch[0] = 1'b1;
    for (int round = 0; round < 4; round++) begin
      u_env.send(0, 0, round % CLASSES, round % 2 == 0 ? 9217 : 9300);
      u_env.send(0, 0, round % CLASSES, 56);
      u_env.send(0, 0, round % CLASSES, 63);
      u_env.send(0, 0, round % CLASSES, 328);
      u_env.send(0, 0, round % CLASSES, 200);
      u_env.send(0, 0, (round + 1) % CLASSES, random_range(1, 8));
      u_env.send(0, 0, (round + 1) % CLASSES, 300);
      ports_wait_input_idle(0, 40000);
    end
    ports_ready_watch[0] = 1'b0;
    u_env.drain(200000);
    $display("ports tready: longest low run %0d cycles ending at cycle %0d (%0s a packet), %0d runs longer than one cycle",
             ports_ready_longest[0], ports_ready_longest_at[0],
             ports_ready_longest_in[0] ? "inside" : "between", ports_ready_long_runs[0]);
    if (ports_ready_longest[0] > 1)
      u_env.fail($sformatf(
                 "s_axis_tready low for %0d cycles in a row %0s a packet, ending at cycle %0d, %0d such runs",
                 ports_ready_longest[0], ports_ready_longest_in[0] ? "inside" : "between",
                 ports_ready_longest_at[0], ports_ready_long_runs[0]));
    end_checks(1'b1);
  endtask

  // ----------------------------------------------------------------------------
  // Input ready under a random mix of drops
  // ----------------------------------------------------------------------------
  localparam int MIX_PACKETS_MAX = 2048;

  // Outcome of a packet at the ingress
  localparam int MIX_IN = 0;
  localparam int MIX_RUNT = 1;
  localparam int MIX_GIANT = 2;
  localparam int MIX_REFUSED = 3;
  localparam int MIX_DEST = 4;
  localparam int MIX_OUTCOMES = 5;

  // Where a packet is sent
  localparam int MIX_OWN = 0;
  localparam int MIX_CLOSED = 1;
  localparam int MIX_LIMITED = 2;
  localparam int MIX_OUTSIDE = 3;

  logic   mix_watch = 1'b0;
  int     mix_total = 0;
  int     mix_packet = 0;
  int     mix_beat = 0;
  logic   mix_started = 1'b0;
  int     mix_valid_gaps = 0;
  int     mix_run = 0;
  int     mix_run_packet = 0;
  int     mix_run_beat = 0;
  longint mix_run_start = 0;
  int     mix_single = 0;
  int     mix_long = 0;
  int     mix_longest = 0;
  int     mix_outcome       [MIX_PACKETS_MAX];
  int     mix_length        [MIX_PACKETS_MAX];
  int     mix_long_after    [MIX_OUTCOMES];
  int     mix_longest_after [MIX_OUTCOMES];
  int     mix_long_beats    [10];
  string  mix_longest_text = "";

  initial begin
    for (int outcome = 0; outcome < MIX_OUTCOMES; outcome++) begin
      mix_long_after[outcome] = 0;
      mix_longest_after[outcome] = 0;
    end
    for (int beats = 0; beats < 10; beats++) mix_long_beats[beats] = 0;
  end

  function automatic string mix_name(input int outcome);
    case (outcome)
      MIX_IN: return "accepted";
      MIX_RUNT: return "runt";
      MIX_GIANT: return "giant";
      MIX_REFUSED: return "refused";
      default: return "outside the build";
    endcase
  endfunction

  // A run of two or more is charged to the packet that ended ahead of it
  task automatic mix_close_run();
    int    previous;
    int    length;
    string text;
    if (mix_run == 1) mix_single++;
    if (mix_run >= 2) begin
      mix_long++;
      previous = mix_run_packet > 0 ? mix_outcome[mix_run_packet-1] : MIX_IN;
      length = mix_run_packet > 0 ? mix_length[mix_run_packet-1] : 0;
      mix_long_after[previous]++;
      if (mix_run > mix_longest_after[previous]) mix_longest_after[previous] = mix_run;
      mix_long_beats[(length + 7) / 8 > 9 ? 9 : (length + 7) / 8]++;
      text = $sformatf(
          "cycle %0d: tready low %0d cycles at beat %0d of packet %0d (%0s, %0d bytes) after packet %0d (%0s, %0d bytes)",
          mix_run_start, mix_run, mix_run_beat, mix_run_packet,
          mix_name(mix_outcome[mix_run_packet]), mix_length[mix_run_packet], mix_run_packet - 1,
          mix_name(previous), length);
      if (mix_run > mix_longest) begin
        mix_longest = mix_run;
        mix_longest_text = text;
      end
      if (mix_long <= 10) $display("ports tready mix: %0s", text);
    end
    mix_run = 0;
  endtask

  always @(posedge clk) begin : mix_ready_monitor
    if (mix_watch && u_env.node_rst_n[0]) begin
      if (mix_started && mix_packet < mix_total && u_env.s_axis_tvalid[0] !== 1'b1)
        mix_valid_gaps++;
      if (u_env.s_axis_tvalid[0] === 1'b1 && u_env.s_axis_tready[0] !== 1'b1) begin
        if (mix_run == 0) begin
          mix_run_packet = mix_packet;
          mix_run_beat = mix_beat;
          mix_run_start = u_env.cycle;
        end
        mix_run++;
      end else if (mix_run > 0) begin
        mix_close_run();
      end
      if (u_env.s_axis_tvalid[0] === 1'b1 && u_env.s_axis_tready[0] === 1'b1) begin
        mix_started = 1'b1;
        if (u_env.s_axis_tlast[0]) begin
          mix_packet++;
          mix_beat = 0;
        end else begin
          mix_beat++;
        end
      end
    end
  end

  // Absent node identifiers, lowest first
  function automatic logic [5:0] mix_absent_id(input int rank);
    int found;
    found = 0;
    for (int id = 0; id < u_env.BUILD_NODES; id++) begin
      if (u_env.u_sb.dest_index(6'(id)) < 0) begin
        if (found == rank) return 6'(id);
        found++;
      end
    end
    return 6'd63;
  endfunction

  task automatic mix_voq_write(input int voq, input int threshold);
    u_env.apb_write(0, u_env.REG_VOQ_SEL, 32'(voq));
    u_env.apb_write(0, u_env.REG_VOQ_DATA, 32'(threshold));
    u_env.apb_write(0, u_env.REG_VOQ_CMD, PORTS_VOQ_WRITE);
    u_env.wait_voq_idle(0);
  endtask

  task automatic mix_voq_occupancy(input int voq, output int occupancy);
    logic [31:0] data;
    u_env.apb_write(0, u_env.REG_VOQ_SEL, 32'(voq));
    u_env.apb_write(0, u_env.REG_VOQ_CMD, PORTS_VOQ_READ);
    u_env.wait_voq_idle(0);
    u_env.apb_read(0, u_env.REG_VOQ_OCC, data);
    occupancy = int'(data[15:0]);
  endtask

  task automatic mix_voq_flush(input int voq);
    u_env.apb_write(0, u_env.REG_VOQ_SEL, 32'(voq));
    u_env.apb_write(0, u_env.REG_VOQ_CMD, PORTS_VOQ_FLUSH);
    u_env.wait_voq_idle(0);
  endtask

  // Counter check by the increase since the start of the traffic
  task automatic mix_expect_counter(input int event_index, input string name, input int baseline,
                                    input int expected);
    int value;
    ports_counter(0, event_index, value);
    $display("ports tready mix: %-12s %0d, expected %0d", name, value - baseline, expected);
    if (value - baseline != expected)
      u_env.fail($sformatf("%0s rose by %0d, expected %0d", name, value - baseline, expected));
  endtask

  task automatic test_ports_tready_mix(input int packets);
    logic [ 5:0] closed_id;
    logic [ 5:0] limited_id;
    logic [ 5:0] tdest;
    logic [ 2:0] class_index;
    int          closed_voq;
    int          limited_voq;
    int          limited_threshold;
    int          limited_occupancy;
    int          occupancy;
    int          target;
    int          length;
    int          outcome;
    int          pick;
    int          deck      [63];
    int          deck_left;
    int          swap;
    int          chosen;
    int          counts    [MIX_OUTCOMES];
    int          own_in;
    int          baseline  [`GSF_EV_COUNT];
    longint      beats;
    u_env.bring_up_all();
    if (u_env.errors != 0) return;
    if (packets > MIX_PACKETS_MAX) packets = MIX_PACKETS_MAX;

    // Two VOQs of absent nodes, nothing ever leaves them
    closed_id = mix_absent_id(0);
    limited_id = mix_absent_id(1);
    closed_voq = int'(closed_id) * CLASSES;
    limited_voq = int'(limited_id) * CLASSES + CLASSES - 1;
    limited_threshold = random_range(2, 40);
    mix_voq_write(closed_voq, 0);
    mix_voq_write(limited_voq, limited_threshold);
    $display("ports tready mix: VOQ %0d (node id %0d) threshold 0, VOQ %0d (node id %0d) threshold %0d",
             closed_voq, closed_id, limited_voq, limited_id, limited_threshold);
    for (int index = 0; index < `GSF_EV_COUNT; index++) ports_counter(0, index, baseline[index]);

    // Stimulus and its expected outcome
    for (int index = 0; index < MIX_OUTCOMES; index++) counts[index] = 0;
    own_in = 0;
    limited_occupancy = 0;
    deck_left = 0;
    beats = 0;
    u_env.src_gap[15:0] = 16'd1000;
    for (int index = 0; index < packets; index++) begin
      pick = random_range(0, 99);
      if (pick < 50) target = MIX_OWN;
      else if (pick < 68) target = MIX_CLOSED;
      else if (pick < 88) target = MIX_LIMITED;
      else target = u_env.BUILD_NODES < 64 ? MIX_OUTSIDE : MIX_OWN;

      // Every runt length from 1 to 63 bytes once per deck
      pick = random_range(0, 99);
      if (pick < 38) begin
        if (deck_left == 0) begin
          for (int entry = 0; entry < 63; entry++) deck[entry] = entry + 1;
          deck_left = 63;
        end
        chosen = random_range(0, deck_left - 1);
        length = deck[chosen];
        swap = deck[deck_left-1];
        deck[deck_left-1] = deck[chosen];
        deck[chosen] = swap;
        deck_left--;
      end else if (pick < 46) begin
        length = random_range(0, 3) == 0 ? random_range(9217, 9224) : random_range(9217, 9600);
      end else begin
        case (random_range(0, 19))
          0: length = 64;
          1: length = 1518;
          default: length = random_range(64, 1518);
        endcase
      end

      case (target)
        MIX_CLOSED: begin
          tdest = closed_id;
          class_index = 3'd0;
        end
        MIX_LIMITED: begin
          tdest = limited_id;
          class_index = 3'(CLASSES - 1);
        end
        MIX_OUTSIDE: begin
          if (random_range(0, 1) == 0) begin
            tdest = 6'(random_range(u_env.BUILD_NODES, 63));
            class_index = 3'(random_range(0, CLASSES - 1));
          end else begin
            tdest = u_env.id_of(0);
            class_index = 3'(random_range(CLASSES, 7));
          end
        end
        default: begin
          tdest = u_env.id_of(0);
          class_index = 3'(random_range(0, CLASSES - 1));
        end
      endcase

      // A runt counts as such whatever its admission answer
      occupancy = target == MIX_CLOSED ? 0 : limited_occupancy;
      if (target == MIX_OUTSIDE) outcome = MIX_DEST;
      else if (length < `GSF_PKT_MIN_BYTES) outcome = MIX_RUNT;
      else if (target == MIX_CLOSED) outcome = MIX_REFUSED;
      else if (target == MIX_LIMITED && occupancy >= limited_threshold) outcome = MIX_REFUSED;
      else if (length > `GSF_PKT_MAX_BYTES) outcome = MIX_GIANT;
      else outcome = MIX_IN;
      if (outcome == MIX_IN && target == MIX_LIMITED)
        limited_occupancy += u_env.u_sb.packet_cells(length);
      if (outcome == MIX_IN && target == MIX_OWN) own_in++;
      counts[outcome]++;
      mix_outcome[index] = outcome;
      mix_length[index] = length;
      beats += (length + 7) / 8;
      u_env.send_to_id(0, tdest, class_index, length);
    end
    $display("ports tready mix: %0d packets, %0d accepted (%0d for the own node), %0d runts, %0d giants, %0d refused, %0d outside the build",
             packets, counts[MIX_IN], own_in, counts[MIX_RUNT], counts[MIX_GIANT],
             counts[MIX_REFUSED], counts[MIX_DEST]);

    // Back to back from here, tvalid held high
    mix_total = packets;
    mix_watch = 1'b1;
    u_env.src_gap[15:0] = 16'd0;
    ports_wait_input_idle(0, int'(2 * beats) + 10000);
    mix_watch = 1'b0;
    if (mix_run > 0) mix_close_run();
    u_env.drain(400000);

    // Ready
    $display("ports tready mix: %0d packets taken, %0d cycles without tvalid, %0d single low cycles, %0d runs of two or more, longest %0d",
             mix_packet, mix_valid_gaps, mix_single, mix_long, mix_longest);
    for (int index = 0; index < MIX_OUTCOMES; index++)
      if (mix_long_after[index] != 0)
        $display("ports tready mix: %0d long runs after a packet %0s, longest %0d cycles",
                 mix_long_after[index], mix_name(index), mix_longest_after[index]);
    for (int beats = 1; beats < 10; beats++)
      if (mix_long_beats[beats] != 0)
        $display("ports tready mix: %0d long runs after a packet of %0d%0s beats", mix_long_beats[beats],
                 beats, beats == 9 ? " or more" : "");
    if (mix_long != 0) $display("ports tready mix: longest at %0s", mix_longest_text);
    if (mix_packet != packets)
      u_env.fail($sformatf("%0d of %0d packets taken at the input", mix_packet, packets));
    if (mix_valid_gaps != 0)
      u_env.fail($sformatf("stimulus left tvalid low for %0d cycles inside the mix", mix_valid_gaps));
    if (mix_long != 0)
      u_env.fail($sformatf(
                 "s_axis_tready low for two or more cycles in a row %0d times (longest %0d), where only single cycles of internal backpressure are allowed",
                 mix_long, mix_longest));

    // Counters of every ingress and egress packet event
    mix_expect_counter(`GSF_EV_PKT_IN, "PKT_IN", baseline[`GSF_EV_PKT_IN], counts[MIX_IN]);
    mix_expect_counter(`GSF_EV_DROP_RUNT, "DROP_RUNT", baseline[`GSF_EV_DROP_RUNT], counts[MIX_RUNT]);
    mix_expect_counter(`GSF_EV_DROP_GIANT, "DROP_GIANT", baseline[`GSF_EV_DROP_GIANT],
                       counts[MIX_GIANT]);
    mix_expect_counter(`GSF_EV_DROP_REFUSED, "DROP_REFUSED", baseline[`GSF_EV_DROP_REFUSED],
                       counts[MIX_REFUSED]);
    mix_expect_counter(`GSF_EV_DROP_NOBUF, "DROP_NOBUF", baseline[`GSF_EV_DROP_NOBUF], 0);
    mix_expect_counter(`GSF_EV_DROP_DEST, "DROP_DEST", baseline[`GSF_EV_DROP_DEST], counts[MIX_DEST]);
    mix_expect_counter(`GSF_EV_PKT_OUT, "PKT_OUT", baseline[`GSF_EV_PKT_OUT], own_in);
    mix_expect_counter(`GSF_EV_CRC_BAD, "CRC_BAD", baseline[`GSF_EV_CRC_BAD], 0);
    mix_expect_counter(`GSF_EV_INCOMPLETE, "INCOMPLETE", baseline[`GSF_EV_INCOMPLETE], 0);
    mix_expect_counter(`GSF_EV_HEADLESS, "HEADLESS", baseline[`GSF_EV_HEADLESS], 0);
    mix_expect_counter(`GSF_EV_DUPLICATE, "DUPLICATE", baseline[`GSF_EV_DUPLICATE], 0);
    mix_expect_counter(`GSF_EV_STALE, "STALE", baseline[`GSF_EV_STALE], 0);
    mix_expect_counter(`GSF_EV_BEYOND, "BEYOND", baseline[`GSF_EV_BEYOND], 0);
    mix_expect_counter(`GSF_EV_LOST, "LOST", baseline[`GSF_EV_LOST], 0);
    mix_expect_counter(`GSF_EV_CTRL_DROP, "CTRL_DROP", baseline[`GSF_EV_CTRL_DROP], 0);
    mix_expect_counter(`GSF_EV_WRITE_LATE, "WRITE_LATE", baseline[`GSF_EV_WRITE_LATE], 0);

    // Occupancy of both absent VOQs, then their slots back
    mix_voq_occupancy(closed_voq, occupancy);
    $display("ports tready mix: VOQ_OCC %0d and %0d, expected 0 and %0d", occupancy,
             limited_occupancy, limited_occupancy);
    if (occupancy != 0) u_env.fail($sformatf("VOQ_OCC %0d at threshold 0", occupancy));
    mix_voq_occupancy(limited_voq, occupancy);
    if (occupancy != limited_occupancy)
      u_env.fail($sformatf("VOQ_OCC %0d at threshold %0d, expected %0d", occupancy,
                           limited_threshold, limited_occupancy));
    mix_voq_flush(closed_voq);
    mix_voq_flush(limited_voq);
    u_env.wait_cycles(2000);

    u_env.u_sb.final_check();
    u_env.check_fabric();
    u_env.check_idle_space(0);
    u_env.check_clean_interrupts(0);
  endtask

  // ----------------------------------------------------------------------------
  // Malformed control cells from a present source
  // ----------------------------------------------------------------------------
  task automatic ports_inject(input int plane, input logic [511:0] frame);
    case (plane % LINKS)
      0: u_env.g_plane[0].u_fe.enqueue(frame, 1, 0);
      1: u_env.g_plane[1].u_fe.enqueue(frame, 1, 0);
      2: u_env.g_plane[2].u_fe.enqueue(frame, 1, 0);
      default: u_env.g_plane[3].u_fe.enqueue(frame, 1, 0);
    endcase
  endtask

  task automatic test_ports_ctrl_malformed();
    logic [511:0] frame;
    int           forged;
    int           wrong_dest;
    int           count;
    int           drop_before;
    int           drop_after;
    int           rx_before;
    int           rx_after;
    int           waited;
    u_env.bring_up_all();
    if (u_env.errors != 0) return;
    for (int node = 0; node < NODES; node++) u_env.src_gap[16*node+:16] = 16'd300;
    traffic_run = 1'b1;
    fork
      background_traffic(3000);
      begin
        u_env.wait_cycles(3000);
        waited = 0;
        while (!ports_template_valid && waited < 20000) begin
          @(posedge clk);
          waited++;
        end
        if (!ports_template_valid) u_env.fail("no control cell from node 1 to node 0 seen");
        ports_counter(0, `GSF_EV_CTRL_DROP, drop_before);
        ports_counter(0, `GSF_EV_CTRL_RX, rx_before);
        ports_ack_watch = 1'b1;

        // Mask opcode, the entries empty, the epochs of the latest real cell
        forged = 0;
        wrong_dest = 0;
        for (int index = 0; index < 24 && ports_template_valid; index++) begin
          frame = ports_template;
          frame[`GSF_HDR_CLASS] = `GSF_OP_MASK;
          frame[34:29] = PORTS_FORGED_MASK;
          frame[`GSF_HDR_POS] = 2'b11;
          frame[64+32+:416] = '0;
          if (index % 2 == 0) begin
            frame[`GSF_HDR_DEST] = index % 4 == 0 ? u_env.id_of(NODES - 1) : ports_absent_id();
            count = index % 14;
            wrong_dest++;
          end else begin
            count = 14 + (index * 23) % 50;
          end
          frame[`GSF_HDR_BCNT] = 6'(count);
          $display("ports: cycle %0d: forged mask cell to node id %0d with %0d entries on plane %0d",
                   u_env.cycle, frame[`GSF_HDR_DEST], count, index % LINKS);
          ports_inject(index, frame);
          forged++;
          u_env.wait_cycles(400);
        end
        u_env.wait_cycles(3000);
        ports_ack_watch = 1'b0;
        ports_counter(0, `GSF_EV_CTRL_DROP, drop_after);
        ports_counter(0, `GSF_EV_CTRL_RX, rx_after);
        $display("ports ctrl: %0d forged cells (%0d to another node), CTRL_DROP +%0d, CTRL_RX +%0d, %0d answered",
                 forged, wrong_dest, drop_after - drop_before, rx_after - rx_before,
                 ports_acks_seen);
        if (drop_after - drop_before != forged)
          u_env.fail($sformatf("CTRL_DROP rose by %0d for %0d malformed control cells",
                               drop_after - drop_before, forged));
        if (ports_acks_seen != 0)
          u_env.fail($sformatf("%0d mask acknowledgements answer malformed control cells",
                               ports_acks_seen));
        traffic_run = 1'b0;
      end
    join
    every_flow_traffic();
    u_env.drain(400000);
    end_checks(1'b1);
  endtask

  // ----------------------------------------------------------------------------
  // Short resets of a looped node and of a remote node
  // ----------------------------------------------------------------------------

  // Reset with a beat waiting at the input, so the first edge after it offers a transfer
  task automatic ports_short_reset(input int victim, input int cycles);
    $display("ports: cycle %0d: node %0d reset for %0d cycles", u_env.cycle, victim, cycles);
    u_env.reset_assert(victim);
    u_env.send(victim, victim, 0, 200);
    if (cycles > 1) u_env.wait_cycles(cycles - 1);
    u_env.reset_release(victim);
  endtask

  task automatic ports_reset_verdict(input int node, input int resets);
    if (ports_resets_seen[node] != resets)
      u_env.fail($sformatf("node %0d: %0d resets seen at the ports, %0d made", node,
                           ports_resets_seen[node], resets));
    if (ports_first_ready[node] != 0)
      u_env.fail($sformatf(
                 "node %0d: s_axis_tready high at the first edge after %0d of %0d resets (%0d beats taken)",
                 node, ports_first_ready[node], resets, ports_first_taken[node]));
    if (ports_words_bad[node] != 0)
      u_env.fail($sformatf("node %0d: %0d link words other than idle in training state reset before LINK_ENABLE", node,
                           ports_words_bad[node]));
  endtask

  task automatic test_ports_short_reset_looped();
    int lengths[6];
    lengths = '{1, 1, 2, 3, 4, 5};
    u_env.bring_up_all();
    if (u_env.errors != 0) return;
    ports_reset_watch[0] = 1'b1;
    for (int round = 0; round < 6; round++) begin
      for (int index = 0; index < 12; index++)
        u_env.send(0, 0, random_range(0, CLASSES - 1), random_range(600, 3000));
      ports_wait_input_idle(0, 200000);
      u_env.wait_cycles(random_range(4, 40));
      u_env.u_sb.mark_in_flight_lossy(0);
      ports_short_reset(0, lengths[round]);
      u_env.node_start(0);
      u_env.wait_links_up(0, '1, 20000);
      u_env.wait_resync_done(0, 60000);
      u_env.u_sb.mark_in_flight_lossy(0);
    end
    for (int index = 0; index < 20; index++)
      u_env.send(0, 0, random_range(0, CLASSES - 1), random_range(64, 3000));
    u_env.drain(400000);
    ports_reset_watch[0] = 1'b0;
    ports_reset_verdict(0, 6);
    end_checks_lossy();
  endtask

  task automatic test_ports_short_reset_remote();
    int victim;
    int lengths[6];
    lengths = '{1, 1, 2, 3, 4, 5};
    victim = NODES > 2 ? 2 : 0;
    u_env.bring_up_all();
    if (u_env.errors != 0) return;
    ports_reset_watch[victim] = 1'b1;
    for (int node = 0; node < NODES; node++) u_env.src_gap[16*node+:16] = 16'd300;
    traffic_run = 1'b1;
    fork
      background_traffic(3000);
      begin
        for (int round = 0; round < 6; round++) begin
          u_env.wait_cycles(random_range(3000, 6000));
          u_env.u_sb.open_loss_window(victim);
          ports_short_reset(victim, lengths[round]);
          u_env.node_start(victim);
          for (int node = 0; node < NODES; node++) begin
            u_env.wait_links_up(node, '1, 20000);
            u_env.wait_resync_done(node, 80000);
          end
          u_env.u_sb.close_loss_window(victim);
        end
        u_env.wait_cycles(4000);
        traffic_run = 1'b0;
      end
    join
    every_flow_traffic();
    u_env.drain(800000);
    ports_reset_watch[victim] = 1'b0;
    ports_reset_verdict(victim, 6);
    end_checks_lossy();
  endtask

  // ----------------------------------------------------------------------------
  // Destination reachable on one plane only, that plane lost at the node
  // ----------------------------------------------------------------------------
  task automatic test_ports_unreachable_peer();
    int               plane;
    logic [NODES-1:0] active;
    logic [LINKS-1:0] links          [NODES];
    logic [      5:0] ids            [3];
    logic             busy;
    logic             any_busy;
    longint           failed_at;
    longint           resync_at;
    longint           settled_at;
    int               value;
    int               nobuf_before;
    int               nobuf_after;
    if (NODES < 3) begin
      u_env.fail("needs three nodes");
      return;
    end

    // Node 1 keeps plane 1 alone, the last node stays in reset
    plane = 1;
    active = '0;
    for (int node = 0; node < 3; node++) active[node] = 1'b1;
    for (int node = 0; node < NODES; node++) links[node] = '1;
    links[1] = LINKS'(1) << plane;
    for (int link = 0; link < LINKS; link++)
      if (link != plane) u_env.link_alive[u_env.fabric_port(1, link)] = 1'b0;
    ports_bring_up(active, links);
    if (u_env.errors != 0) return;
    for (int node = 0; node < 3; node++) ids[node] = u_env.id_of(node);

    for (int node = 0; node < NODES; node++) u_env.src_gap[16*node+:16] = 16'd300;
    ports_load_run = 1'b1;
    fork
      ports_load(active, 64, 3000, 4);
      begin
        u_env.wait_cycles(5000);
        ports_counter(0, `GSF_EV_DROP_NOBUF, nobuf_before);

        // Flows of node 1 wait from here, the others only until their resyncs end
        u_env.u_sb.open_loss_window(1);
        u_env.u_sb.open_loss_window(0);
        $display("ports: cycle %0d: lane of node 0 link %0d lost", u_env.cycle, plane);
        u_env.link_alive[u_env.fabric_port(0, plane)] = 1'b0;
        failed_at = u_env.cycle;
        ports_blocked[1] = 1'b1;

        // Node 0 with itself and with node 2, both directions
        do begin
          any_busy = 1'b0;
          ports_resync_bit(0, ids[0], busy);
          any_busy |= busy;
          ports_resync_bit(0, ids[2], busy);
          any_busy |= busy;
          ports_resync_bit(2, ids[0], busy);
          any_busy |= busy;
        end while (any_busy && u_env.cycle - failed_at < PORTS_RESYNC_BOUND + 2000 && !u_env.apb_dead);
        resync_at = u_env.cycle;
        $display("ports: cycle %0d: resyncs of node 0 with itself and node 2 %0s after %0d cycles",
                 u_env.cycle, any_busy ? "still running" : "done", resync_at - failed_at);
        if (any_busy || resync_at - failed_at > PORTS_RESYNC_BOUND)
          u_env.fail($sformatf(
                     "resyncs of node 0 with itself and node 2 %0s after %0d cycles, bound %0d",
                     any_busy ? "not done" : "done", resync_at - failed_at, PORTS_RESYNC_BOUND));
        u_env.u_sb.close_loss_window(0);

        // Traffic of node 0 with itself and node 2 goes on while node 1 stays unreachable
        u_env.wait_cycles(10000);
        ports_load_run = 1'b0;
        u_env.wait_cycles(10);
        for (int round = 0; round < 3; round++) begin
          for (int class_index = 0; class_index < CLASSES; class_index++) begin
            for (int source = 0; source < 3; source++) begin
              for (int dest = 0; dest < 3; dest++)
                if (source != 0 || dest != 1 || round == 0)
                  u_env.send(source, dest, class_index, random_range(64, 2000));
            end
          end
        end
        settled_at = u_env.cycle;
        while (u_env.u_sb.outstanding() > 0 && u_env.cycle - settled_at < 40000) u_env.wait_cycles(64);
        $display("ports: cycle %0d: %0d packets of nodes 0 and 2 still out with node 1 unreachable",
                 u_env.cycle, u_env.u_sb.outstanding());
        if (u_env.u_sb.outstanding() > 0)
          u_env.fail($sformatf(
                     "%0d packets between node 0, itself and node 2 not delivered in %0d cycles while node 1 is unreachable",
                     u_env.u_sb.outstanding(), u_env.cycle - settled_at));
        ports_counter(0, `GSF_EV_DROP_NOBUF, nobuf_after);
        if (nobuf_after != nobuf_before)
          u_env.fail($sformatf("node 0 DROP_NOBUF rose by %0d while node 1 was unreachable",
                               nobuf_after - nobuf_before));

        // Lane back, node 1 reachable again
        $display("ports: cycle %0d: lane of node 0 link %0d back", u_env.cycle, plane);
        u_env.link_alive[u_env.fabric_port(0, plane)] = 1'b1;
        u_env.wait_links_up(0, '1, 20000);
        for (int node = 0; node < 3; node++) u_env.wait_resync_done(node, 80000);
        u_env.u_sb.close_loss_window(1);
        ports_blocked[1] = 1'b0;
      end
    join
    for (int class_index = 0; class_index < CLASSES; class_index++) begin
      for (int source = 0; source < 3; source++) begin
        for (int dest = 0; dest < 3; dest++)
          u_env.send(source, dest, class_index, random_range(64, 2000));
      end
    end

    // Packets dropped in a stall never come, so a failed run does not wait for them
    u_env.drain(u_env.errors != 0 ? 20000 : 200000);
    ports_end_checks(active, 1'b0);
  endtask

  // ----------------------------------------------------------------------------
  // Egress accounting across short resets of one of two nodes
  // ----------------------------------------------------------------------------
  // Lanes of both nodes lost for 50 to 600 cycles at random while ports_lanes_run is set
  logic ports_lanes_run = 1'b0;

  task automatic ports_lane_losses();
    int node;
    int link;
    while (ports_lanes_run) begin
      u_env.wait_cycles(random_range(500, 2000));
      if (!ports_lanes_run) break;
      node = random_range(0, 1);
      link = random_range(0, LINKS - 1);
      if (!u_env.node_rst_n[node]) continue;
      $display("ports: cycle %0d: lane of node %0d link %0d lost", u_env.cycle, node, link);
      u_env.link_alive[u_env.fabric_port(node, link)] = 1'b0;
      u_env.wait_cycles(random_range(50, 600));
      u_env.link_alive[u_env.fabric_port(node, link)] = 1'b1;
    end
  endtask

  task automatic test_ports_accounting_resets(input logic lanes);
    logic [NODES-1:0] active;
    logic [LINKS-1:0] links [NODES];
    logic [     31:0] free_slots;
    logic [     31:0] unreserved;
    int               data_slots;
    active = '0;
    active[0] = 1'b1;
    active[1] = 1'b1;
    for (int node = 0; node < NODES; node++) links[node] = '1;
    ports_bring_up(active, links);
    if (u_env.errors != 0) return;

    // Full rate both ways, so ingress drops for want of a slot are allowed
    u_env.u_sb.loss_allowed = 1'b1;
    ports_cross = 1'b1;
    ports_load_run = 1'b1;
    ports_lanes_run = lanes;
    fork
      ports_load(active, 64, 9216, 8);
      ports_lane_losses();
      begin
        for (int round = 0; round < 3; round++) begin
          u_env.wait_cycles(random_range(6000, 10000));
          u_env.u_sb.open_loss_window(1);
          $display("ports: cycle %0d: node 1 reset, round %0d", u_env.cycle, round);
          u_env.reset_node(1, random_range(2, 5));
          ports_program(1, active);
          if (!lanes) u_env.wait_links_up(1, '1, 20000);
          u_env.wait_resync_done(0, 80000);
          u_env.wait_resync_done(1, 80000);
          u_env.u_sb.close_loss_window(1);
          $display("ports: cycle %0d: node 1 back, round %0d", u_env.cycle, round);
        end
        u_env.wait_cycles(12000);
        ports_lanes_run = 1'b0;
        ports_load_run = 1'b0;
      end
    join
    for (int node = 0; node < 2; node++) u_env.wait_links_up(node, '1, 20000);
    ports_cross = 1'b0;
    u_env.u_sb.loss_allowed = 1'b0;
    u_env.drain(800000);
    u_env.wait_cycles(4000);

    data_slots = u_env.IBUF_CELLS - `GSF_CTRL_SLOTS;
    for (int node = 0; node < 2; node++) begin
      u_env.apb_read(node, u_env.REG_EBUF_FREE, free_slots);
      u_env.apb_read(node, u_env.REG_EBUF_UNRESERVED, unreserved);
      $display("ports: node %0d at idle: EBUF_FREE %0d EBUF_UNRESERVED %0d", node,
               free_slots[11:0], unreserved[11:0]);
      if (int'(free_slots[11:0]) != data_slots || int'(unreserved[11:0]) != data_slots)
        u_env.fail($sformatf("node %0d at idle: EBUF_FREE %0d EBUF_UNRESERVED %0d, expected %0d",
                             node, free_slots[11:0], unreserved[11:0], data_slots));
    end
    ports_end_checks(active, 1'b0);
  endtask

  // ----------------------------------------------------------------------------
  // Grants within the window across resyncs of every kind
  // ----------------------------------------------------------------------------
  task automatic ports_disturb(input int node);
    int          link;
    int          port;
    int          dest;
    logic [31:0] value;
    link = random_range(0, LINKS - 1);
    port = u_env.fabric_port(node, link);
    case (random_range(0, 6))
      0, 1, 2: begin
        $display("ports: cycle %0d: lane of node %0d link %0d lost", u_env.cycle, node, link);
        u_env.link_alive[port] = 1'b0;
        u_env.wait_cycles(random_range(50, 600));
        u_env.link_alive[port] = 1'b1;
      end
      3: begin
        $display("ports: cycle %0d: node %0d link %0d removed", u_env.cycle, node, link);
        set_link_enable(node, link, 1'b0);
        u_env.wait_cycles(random_range(1500, 4000));
        set_link_enable(node, link, 1'b1);
      end
      4: begin
        dest = random_range(0, 1);
        $display("ports: cycle %0d: node %0d flushes the VOQ to node %0d", u_env.cycle, node, dest);
        u_env.wait_voq_idle(node);
        u_env.apb_write(node, u_env.REG_VOQ_SEL, 32'(int'(u_env.id_of(dest)) * CLASSES +
                                                    random_range(0, CLASSES - 1)));
        u_env.apb_write(node, u_env.REG_VOQ_CMD, PORTS_VOQ_FLUSH);
        u_env.wait_voq_idle(node);
      end
      5: begin
        $display("ports: cycle %0d: node %0d CTRL.ENABLE toggled", u_env.cycle, node);
        u_env.apb_write(node, u_env.REG_CTRL, 32'd0);
        u_env.wait_cycles(random_range(100, 1500));
        u_env.apb_write(node, u_env.REG_CTRL, 32'd1);
      end
      default: begin
        $display("ports: cycle %0d: node %0d scheduling registers written", u_env.cycle, node);
        u_env.apb_write(node, u_env.REG_SHAPER_RATE, 32'(random_range(16'h1800, 16'h4000)));
        value = {8'(random_range(1, 16)), 8'(random_range(1, 16)), 8'(random_range(1, 16)),
                 8'(random_range(1, 16))};
        u_env.apb_write(node, PORTS_REG_WEIGHT0, {8'(random_range(1, 4)), 8'(random_range(1, 4)),
                                                  8'(random_range(1, 4)), 8'(random_range(1, 4))});
        u_env.apb_write(node, PORTS_REG_QUANTUM0, value);
        u_env.apb_write(node, PORTS_REG_CTRL_GAP, 32'(random_range(0, 64)));
        u_env.apb_write(node, PORTS_REG_REFRESH_TIME, 32'(random_range(256, 2048)));
      end
    endcase
  endtask

  task automatic test_ports_span_after_done();
    logic [NODES-1:0] active;
    logic [LINKS-1:0] links [NODES];
    active = '0;
    active[0] = 1'b1;
    active[1] = 1'b1;
    for (int node = 0; node < NODES; node++) links[node] = '1;
    ports_bring_up(active, links);
    if (u_env.errors != 0) return;

    u_env.u_sb.loss_allowed = 1'b1;
    ports_load_run = 1'b1;
    fork
      ports_load(active, 64, 3000, 8);
      begin
        for (int round = 0; round < 30; round++) begin
          u_env.wait_cycles(random_range(500, 2500));
          ports_disturb(random_range(0, 1));
        end
        for (int node = 0; node < 2; node++) u_env.apb_write(node, u_env.REG_CTRL, 32'd1);
        for (int node = 0; node < 2; node++) begin
          u_env.apb_write(node, u_env.REG_LINK_ENABLE, '1);
          u_env.wait_links_up(node, '1, 20000);
        end
        for (int node = 0; node < 2; node++) u_env.wait_resync_done(node, 80000);
        u_env.wait_cycles(6000);
        ports_load_run = 1'b0;
      end
    join
    u_env.u_sb.loss_allowed = 1'b0;
    u_env.drain(800000);
    ports_end_checks(active, 1'b0);
  endtask
