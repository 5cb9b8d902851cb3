// ============================================================================
// gsf_tb_tests_demand.svh
// Request demand against the cap, seen at the fabric
// ============================================================================

  localparam int DEMAND_SOURCE = 1;
  localparam int DEMAND_DEST = 0;
  localparam int DEMAND_CAP = 192;
  localparam int DEMAND_STEPS = 40;
  localparam int DEMAND_QUIET = 1000;
  localparam int DEMAND_BACKLOG = 300;
  localparam int DEMAND_MAX_CELLS = 165;
  localparam logic [11:0] DEMAND_REG_SHAPER_BURST = 12'h0B8;
  localparam logic [31:0] DEMAND_SHUT_RATE = 32'd1;
  localparam logic [31:0] DEMAND_SHUT_BURST = 32'd8;
  localparam logic [31:0] DEMAND_OPEN_RATE = 32'h0000_2492;
  localparam logic [31:0] DEMAND_OPEN_BURST = 32'h0000_0040;

  // Class 0 entries between the two nodes, as the fabric elements accept them
  logic         demand_watch;
  int           demand_request;
  int           demand_grant;
  longint       demand_grant_cycle;
  int           demand_requests;
  int           demand_epoch;
  int           demand_ends       [$];

  initial begin
    demand_watch = 1'b0;
    demand_request = 0;
    demand_grant = 0;
    demand_grant_cycle = 0;
    demand_requests = 0;
    demand_epoch = -1;
  end

  // Largest packet end within the cap above the cells granted so far
  function automatic int demand_expected();
    int expected;
    expected = 0;
    foreach (demand_ends[index]) begin
      if (demand_ends[index] <= demand_grant + DEMAND_CAP) expected = demand_ends[index];
    end
    return expected;
  endfunction

  // A grant seen at the fabric can't yet have reached the source, so the
  // cap is checked against the newest grant seen, which is never below it.
  task automatic demand_check_request(input int count);
    logic boundary;
    boundary = 1'b0;
    foreach (demand_ends[index]) if (demand_ends[index] == count) boundary = 1'b1;
    if (!boundary)
      u_env.fail($sformatf("request for %0d cells does not end on a queued packet", count));
    if (count - demand_grant > DEMAND_CAP)
      u_env.fail($sformatf("request for %0d cells with %0d granted passes the %0d-cell cap", count,
                           demand_grant, DEMAND_CAP));
    if (count > demand_request) demand_request = count;
    demand_requests++;
  endtask

  task automatic demand_observe(input logic [511:0] frame);
    logic [31:0] entry;
    logic        upstream;
    logic        downstream;
    int          count;
    if (frame[`GSF_HDR_DELIM] != `GSF_K_CTRL) return;
    upstream = frame[`GSF_HDR_SRC] == u_env.id_of(DEMAND_SOURCE) &&
        frame[`GSF_HDR_DEST] == u_env.id_of(DEMAND_DEST);
    downstream = frame[`GSF_HDR_SRC] == u_env.id_of(DEMAND_DEST) &&
        frame[`GSF_HDR_DEST] == u_env.id_of(DEMAND_SOURCE);
    if (!upstream && !downstream) return;

    // Counts restart in a new epoch, which this test does not expect
    if (upstream) begin
      if (demand_epoch < 0) demand_epoch = int'(frame[64+:8]);
      else if (int'(frame[64+:8]) != demand_epoch)
        u_env.fail($sformatf("forward epoch moved from %0d to %0d", demand_epoch, frame[64+:8]));
    end

    for (int index = 1; index <= 13 && index <= int'(frame[`GSF_HDR_BCNT]); index++) begin
      entry = frame[64+32*index+:32];
      count = int'(entry[`GSF_ENT_COUNT]);
      if (entry[`GSF_ENT_CLASS] != 3'd0) continue;
      if (upstream && entry[`GSF_ENT_TYPE] == `GSF_ET_REQUEST) demand_check_request(count);
      if (downstream && entry[`GSF_ENT_TYPE] == `GSF_ET_GRANT && count > demand_grant) begin
        demand_grant = count;
        demand_grant_cycle = u_env.cycle;
      end
    end
  endtask

  for (genvar plane = 0; plane < LINKS; plane++) begin : g_demand_watch
    always @(posedge clk) begin
      if (demand_watch) begin
        for (int port = 0; port < NODES; port++) begin
          if (u_env.g_plane[plane].u_fe.cell_out_valid[port])
            demand_observe(u_env.g_plane[plane].u_fe.cell_out[512*port+:512]);
        end
      end
    end
  end

  // Packet length in bytes that takes the given number of cells
  function automatic int demand_length(input int cells);
    int low;
    int high;
    low  = cells * 56 - 4 - 55 > 64 ? cells * 56 - 4 - 55 : 64;
    high = cells * 56 - 4 < 9216 ? cells * 56 - 4 : 9216;
    return random_range(low, high);
  endfunction

  task automatic demand_queue(input int cells);
    int id;
    int waited;
    cells = cells < 2 ? 2 : cells > DEMAND_MAX_CELLS ? DEMAND_MAX_CELLS : cells;
    id = u_env.u_sb.packets;
    u_env.send(DEMAND_SOURCE, DEMAND_DEST, 0, demand_length(cells));
    waited = 0;
    while (u_env.u_sb.packet_state[id] == u_env.u_sb.STATE_QUEUED && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    if (u_env.u_sb.packet_state[id] == u_env.u_sb.STATE_QUEUED)
      u_env.fail($sformatf("packet %0d not accepted", id));
    demand_ends.push_back((demand_ends.size() == 0 ? 0 : demand_ends[$]) + cells);
  endtask

  // Waits until no grant and no new packet has been seen for a while
  task automatic demand_settle();
    longint since;
    since = u_env.cycle;
    while (u_env.cycle - since < DEMAND_QUIET || u_env.cycle - demand_grant_cycle < DEMAND_QUIET)
      @(posedge clk);
  endtask

  task automatic demand_shaper(input logic [31:0] rate, input logic [31:0] burst);
    u_env.apb_write(DEMAND_DEST, DEMAND_REG_SHAPER_BURST, burst);
    u_env.apb_write(DEMAND_DEST, u_env.REG_SHAPER_RATE, rate);
  endtask

  // Node 0 lets grants out for a while, with a packet spliced meanwhile if asked
  task automatic demand_grants(input int cycles, input logic with_packet);
    demand_shaper(DEMAND_OPEN_RATE, DEMAND_SHUT_BURST);
    if (with_packet) demand_queue(random_range(2, 30));
    u_env.wait_cycles(cycles);
    demand_shaper(DEMAND_SHUT_RATE, DEMAND_SHUT_BURST);
  endtask

  // Node 1 queues packets for node 0 while node 0 lets grants out now and
  // then, at times for long enough to cover every queued packet. Packet sizes
  // are picked around the headroom left under the cap, so packets that fit
  // exactly, packets one cell too large and packets queued behind one that
  // waits for grants all occur. Whenever the flow is quiet, the newest request
  // must end at the last packet within 192 cells of the newest grant.
  task automatic test_demand_cap();
    int headroom;
    int backlog;
    int expected;
    int blocked;
    int covered;
    int exact;
    int checks;
    u_env.bring_up_all();
    if (u_env.errors != 0) return;
    demand_shaper(DEMAND_SHUT_RATE, DEMAND_SHUT_BURST);
    demand_watch = 1'b1;
    blocked = 0;
    covered = 0;
    exact = 0;
    checks = 0;

    for (int step = 0; step < DEMAND_STEPS && u_env.errors == 0; step++) begin
      headroom = demand_grant + DEMAND_CAP - demand_expected();
      backlog = (demand_ends.size() == 0 ? 0 : demand_ends[$]) - demand_grant;
      if (backlog < DEMAND_BACKLOG) begin
        case (random_range(0, 4))
          0: begin
            demand_queue(headroom);
            exact++;
          end
          1: demand_queue(headroom + 1);
          2: demand_queue(random_range(2, 10));
          3: demand_queue(random_range(100, DEMAND_MAX_CELLS));
          default: begin
            demand_queue(random_range(2, 4));
            demand_queue(random_range(2, 40));
          end
        endcase
      end

      // Grants leave for a while, at times long enough to cover every packet
      case (random_range(0, 3))
        0: ;
        1: demand_grants(random_range(20, 250), random_range(0, 1) != 0);
        2: demand_grants(random_range(400, 1200), 1'b0);
        default: demand_grants(2000, 1'b0);
      endcase

      demand_settle();
      expected = demand_expected();
      checks++;
      if (expected != demand_ends[$]) blocked++;
      else covered++;
      if (demand_request != expected)
        u_env.fail($sformatf("step %0d: newest request %0d cells, expected %0d with %0d granted",
                             step, demand_request, expected, demand_grant));
    end

    demand_shaper(DEMAND_OPEN_RATE, DEMAND_OPEN_BURST);
    u_env.drain(400000);
    demand_settle();
    if (demand_request != demand_ends[$] || demand_grant != demand_ends[$])
      u_env.fail($sformatf("after the drain: request %0d and grant %0d, %0d cells queued",
                           demand_request, demand_grant, demand_ends[$]));
    $display("demand: %0d packets, %0d cells, %0d requests checked, %0d quiet checks, %0d with a packet beyond the cap and %0d with every packet covered, %0d packets sized to the headroom",
             demand_ends.size(), demand_ends[$], demand_requests, checks, blocked, covered, exact);
    demand_watch = 1'b0;
    end_checks(1'b1);
  endtask
