// ============================================================================
// gsf_tb_tests_sched.svh
// System tests of the schedulers, shaper and credit flow
// ============================================================================

  // ----------------------------------------------------------------------------
  // Registers and constants
  // ----------------------------------------------------------------------------
  localparam logic [11:0] SCHED_REG_STRICT_LEVEL = 12'h0A0;
  localparam logic [11:0] SCHED_REG_QUANTUM0     = 12'h0A4;
  localparam logic [11:0] SCHED_REG_WEIGHT0      = 12'h0AC;
  localparam logic [11:0] SCHED_REG_SHAPER_RATE  = 12'h0B4;
  localparam logic [11:0] SCHED_REG_SHAPER_BURST = 12'h0B8;
  localparam logic [11:0] SCHED_REG_AGE_TIME     = 12'h0C0;
  localparam logic [11:0] SCHED_REG_REFRESH_TIME = 12'h0C4;
  localparam logic [11:0] SCHED_REG_LOSS_TIMEOUT = 12'h0C8;
  localparam logic [11:0] SCHED_REG_CTRL_GAP     = 12'h0D0;

  localparam int          SCHED_ENTRY_GRANT      = 2;
  localparam int          SCHED_ENTRY_STATE      = 5;
  localparam int          SCHED_CREDIT_CELLS     = 8;
  localparam int          SCHED_PORT_CYCLES      = 7;
  localparam int          SCHED_SHAPER_DEFAULT   = 32'h0000_2492;
  localparam int          SCHED_BURST_DEFAULT    = 64;
  localparam int          SCHED_FLOWS            = NODES * NODES * 8;
  localparam int          SCHED_RING             = 64;
`ifdef GSF_TB_LARGE
  localparam int          SCHED_BUILD_NODES      = 64;
  localparam int          SCHED_DATA_SLOTS       = 2048 - `GSF_CTRL_SLOTS;
`else
  localparam int          SCHED_BUILD_NODES      = 16;
  localparam int          SCHED_DATA_SLOTS       = 1024 - `GSF_CTRL_SLOTS;
`endif

  // ----------------------------------------------------------------------------
  // Helpers
  // ----------------------------------------------------------------------------
  function automatic int sched_flow(input int source, input int dest, input int class_index);
    return u_env.u_sb.flow_of(source, dest, class_index);
  endfunction

  function automatic int sched_delivered(input int source, input int dest, input int class_index);
    return u_env.u_sb.flow_delivered[sched_flow(source, dest, class_index)];
  endfunction

  task automatic sched_read(input int node, input logic [11:0] address, output int value);
    logic [31:0] data;
    u_env.apb_read(node, address, data);
    value = int'(data);
  endtask

  task automatic sched_counter(input int node, input int event_index, output int value);
    u_env.read_counter(node, u_env.REG_NODE_CNT + 12'(4 * event_index), value);
  endtask

  // Packets created per flow by the feeders below
  int sched_sent[SCHED_FLOWS];

  initial for (int flow = 0; flow < SCHED_FLOWS; flow++) sched_sent[flow] = 0;

  task automatic sched_send(input int source, input int dest, input int class_index,
                            input int length);
    sched_sent[sched_flow(source, dest, class_index)]++;
    u_env.send(source, dest, class_index, length);
  endtask

  function automatic int sched_open(input int source, input int dest, input int class_index);
    return sched_sent[sched_flow(source, dest, class_index)] -
        sched_delivered(source, dest, class_index);
  endfunction

  // Keeps every listed flow backlogged with up to depth packets not yet
  // delivered. A paced class gets one packet every pace cycles instead. One
  // thread sends, because two sends to a source in one cycle would collide.
  task automatic sched_feed(input logic [NODES-1:0] sources, input int dest,
                            input logic [7:0] classes, input int depth, input int length,
                            input int paced_class, input int pace, input longint end_cycle);
    logic   sent;
    longint paced_next;
    paced_next = u_env.cycle;
    while (u_env.cycle < end_cycle) begin
      sent = 1'b0;
      for (int source = 0; source < NODES; source++) begin
        if (sources[source] && !sent && paced_class >= 0 && u_env.cycle >= paced_next) begin
          sched_send(source, dest, paced_class, length);
          paced_next += pace;
          sent = 1'b1;
        end
        if (sources[source] && u_env.src_queued[source] < 4) begin
          for (int class_index = 0; class_index < CLASSES; class_index++) begin
            if (classes[class_index] && !sent &&
                sched_open(source, dest, class_index) < depth) begin
              sched_send(source, dest, class_index, length);
              sent = 1'b1;
            end
          end
        end
      end
      if (!sent) @(posedge clk);
    end
  endtask

  task automatic sched_wait_delivered(input int cycles);
    int waited;
    waited = 0;
    while (u_env.u_sb.outstanding() > 0 && waited < cycles) begin
      u_env.wait_cycles(64);
      waited += 64;
    end
    if (u_env.u_sb.outstanding() > 0)
      u_env.fail($sformatf("%0d packets still outstanding after %0d cycles",
                           u_env.u_sb.outstanding(), waited));
  endtask

  // Checks counts against shares. Bound is the tolerance of each count in cells
  // before the share is taken, so a count may err by its own bound plus its
  // share of every other bound through the total.
  task automatic sched_check_shares(input string label, input int count[CLASSES],
                                    input real share[CLASSES], input real bound[CLASSES],
                                    input logic [7:0] classes);
    int  total;
    real bound_sum;
    real limit;
    real error;
    total = 0;
    bound_sum = 0.0;
    for (int class_index = 0; class_index < CLASSES; class_index++) begin
      if (classes[class_index]) begin
        total += count[class_index];
        bound_sum += bound[class_index];
      end
    end
    if (total == 0) begin
      u_env.fail($sformatf("%0s: no cell measured", label));
      return;
    end
    for (int class_index = 0; class_index < CLASSES; class_index++) begin
      if (classes[class_index]) begin
        limit = bound[class_index] + share[class_index] * bound_sum;
        error = real'(count[class_index]) - share[class_index] * real'(total);
        $display("%0s: class %0d %0d cells, %0.2f%% against %0.2f%%, tolerance %0.2f points",
                 label, class_index, count[class_index],
                 100.0 * real'(count[class_index]) / real'(total), 100.0 * share[class_index],
                 100.0 * limit / real'(total));
        if (error > limit || -error > limit)
          u_env.fail($sformatf("%0s: class %0d got %0d cells of %0d, expected %0.1f within %0.1f",
                               label, class_index, count[class_index], total,
                               share[class_index] * real'(total), limit));
      end
    end
  endtask

  // ----------------------------------------------------------------------------
  // Transmit scheduler
  // ----------------------------------------------------------------------------

  // Node 1 sends 9-cell packets of classes 0 to 3 to node 0. Its uplinks are
  // stalled in 60% of cycles, so its dequeue is the bottleneck and every VOQ
  // stays backlogged. The shaper of node 0 is off, so grants never limit.
  localparam int SCHED_TX_SOURCE = 1;
  localparam int SCHED_TX_DEST   = 0;
  localparam int SCHED_TX_LENGTH = 500;
  localparam int SCHED_TX_CELLS  = 9;
  localparam int SCHED_TX_DEPTH  = 12;
  localparam int SCHED_TX_WARMUP = 20000;
  localparam int SCHED_TX_WINDOW = 80000;
  localparam int SCHED_TX_PACE   = 600;

  // The shares hold only while every class has cells queued, so the VOQs of
  // node 1 are sampled eight times over the window
  task automatic sched_tx_backlog(input logic [7:0] classes, input longint end_cycle);
    int          least[CLASSES];
    logic [31:0] data;
    for (int class_index = 0; class_index < CLASSES; class_index++) least[class_index] = 1 << 30;
    for (int sample = 0; sample < 8; sample++) begin
      u_env.wait_cycles(SCHED_TX_WINDOW / 8 - 200);
      for (int class_index = 0; class_index < CLASSES; class_index++) begin
        if (classes[class_index]) begin
          u_env.apb_write(SCHED_TX_SOURCE, u_env.REG_VOQ_SEL,
                          32'(int'(u_env.id_of(SCHED_TX_DEST)) * CLASSES + class_index));
          u_env.apb_write(SCHED_TX_SOURCE, u_env.REG_VOQ_CMD, 32'd1);
          u_env.wait_voq_idle(SCHED_TX_SOURCE);
          u_env.apb_read(SCHED_TX_SOURCE, u_env.REG_VOQ_OCC, data);
          if (int'(data[15:0]) < least[class_index]) least[class_index] = int'(data[15:0]);
        end
      end
    end
    while (u_env.cycle < end_cycle) @(posedge clk);
    for (int class_index = 0; class_index < CLASSES; class_index++) begin
      if (classes[class_index]) begin
        $display("tx_sched: class %0d VOQ of node %0d held at least %0d cells at every sample",
                 class_index, SCHED_TX_SOURCE, least[class_index]);
        if (least[class_index] == 0)
          u_env.fail($sformatf("class %0d ran out of cells, so the window is not backlogged",
                               class_index));
      end
    end
  endtask

  // Cells per class delivered at node 0 over one window
  task automatic sched_tx_window(input logic [7:0] classes, input int paced_class,
                                 output int count[CLASSES], output int paced_offered);
    int               start        [CLASSES];
    int               offered_start;
    longint           end_cycle;
    logic [NODES-1:0] sources;
    end_cycle = u_env.cycle + SCHED_TX_WARMUP + SCHED_TX_WINDOW;
    offered_start = 0;
    paced_offered = 0;
    sources = '0;
    sources[SCHED_TX_SOURCE] = 1'b1;
    fork
      sched_feed(sources, SCHED_TX_DEST, classes, SCHED_TX_DEPTH, SCHED_TX_LENGTH, paced_class,
                 SCHED_TX_PACE, end_cycle);
      begin
        u_env.wait_cycles(SCHED_TX_WARMUP);
        for (int class_index = 0; class_index < CLASSES; class_index++)
          start[class_index] = sched_delivered(SCHED_TX_SOURCE, SCHED_TX_DEST, class_index);
        if (paced_class >= 0)
          offered_start = sched_sent[sched_flow(SCHED_TX_SOURCE, SCHED_TX_DEST, paced_class)];
        sched_tx_backlog(classes, u_env.cycle + SCHED_TX_WINDOW);
        for (int class_index = 0; class_index < CLASSES; class_index++)
          count[class_index] = SCHED_TX_CELLS *
              (sched_delivered(SCHED_TX_SOURCE, SCHED_TX_DEST, class_index) - start[class_index]);
        if (paced_class >= 0)
          paced_offered = SCHED_TX_CELLS *
              (sched_sent[sched_flow(SCHED_TX_SOURCE, SCHED_TX_DEST, paced_class)] - offered_start);
      end
    join
  endtask

  task automatic test_tx_sched();
    int          quantum     [CLASSES];
    int          count       [CLASSES];
    real         share       [CLASSES];
    real         bound       [CLASSES];
    int          loss_timeout;
    int          paced_offered;
    int          quantum_sum;
    int          total;
    real         rate;
    logic [31:0] quanta;
    u_env.bring_up_all();
    if (u_env.errors != 0) return;
    sched_read(SCHED_TX_SOURCE, SCHED_REG_LOSS_TIMEOUT, loss_timeout);
    u_env.apb_write(SCHED_TX_DEST, SCHED_REG_SHAPER_RATE, 32'd0);
    for (int link = 0; link < LINKS; link++)
      u_env.tx_stall[16*u_env.fabric_port(SCHED_TX_SOURCE, link)+:16] = 16'd600;
    for (int class_index = 0; class_index < CLASSES; class_index++)
      quantum[class_index] = class_index < 4 ? 8 * (class_index + 1) : 1;
    quanta = 32'd0;
    for (int class_index = 0; class_index < 4; class_index++)
      quanta[8*class_index+:8] = 8'(quantum[class_index]);
    u_env.apb_write(SCHED_TX_SOURCE, SCHED_REG_QUANTUM0, quanta);
    u_env.apb_expect(SCHED_TX_SOURCE, SCHED_REG_QUANTUM0, quanta, 32'hFFFF_FFFF);

    // Every class in DWRR
    u_env.apb_write(SCHED_TX_SOURCE, SCHED_REG_STRICT_LEVEL, 32'(CLASSES));
    sched_tx_window(8'h0F, -1, count, paced_offered);
    total = 0;
    quantum_sum = 0;
    for (int class_index = 0; class_index < 4; class_index++) begin
      total += count[class_index];
      quantum_sum += quantum[class_index];
    end
    rate = real'(total) / real'(SCHED_TX_WINDOW);
    $display("tx_sched: %0.4f cells per cycle from node %0d with its links stalled", rate,
             SCHED_TX_SOURCE);
    for (int class_index = 0; class_index < CLASSES; class_index++) begin
      share[class_index] = real'(quantum[class_index]) / real'(quantum_sum);
      bound[class_index] = real'(2 * quantum[class_index] + 2 * SCHED_TX_CELLS) +
          share[class_index] * rate * real'(loss_timeout) + real'(SCHED_TX_CELLS);
    end
    sched_check_shares("tx_sched dwrr", count, share, bound, 8'h0F);

    // Class 3 strict and paced, the rest share what it leaves
    u_env.apb_write(SCHED_TX_SOURCE, SCHED_REG_STRICT_LEVEL, 32'd3);
    sched_tx_window(8'h07, 3, count, paced_offered);
    $display("tx_sched strict: class 3 offered %0d cells and got %0d", paced_offered, count[3]);
    if (count[3] - paced_offered > 64 + 2 * SCHED_TX_CELLS ||
        paced_offered - count[3] > 64 + 2 * SCHED_TX_CELLS)
      u_env.fail($sformatf("strict class 3 delivered %0d cells of %0d offered", count[3],
                           paced_offered));
    total = count[0] + count[1] + count[2];
    rate = real'(total) / real'(SCHED_TX_WINDOW);
    quantum_sum = quantum[0] + quantum[1] + quantum[2];
    for (int class_index = 0; class_index < CLASSES; class_index++) begin
      share[class_index] = real'(quantum[class_index]) / real'(quantum_sum);
      bound[class_index] = real'(2 * quantum[class_index] + 2 * SCHED_TX_CELLS) +
          share[class_index] * rate * real'(loss_timeout) + real'(SCHED_TX_CELLS);
    end
    sched_check_shares("tx_sched strict", count, share, bound, 8'h07);

    for (int link = 0; link < LINKS; link++)
      u_env.tx_stall[16*u_env.fabric_port(SCHED_TX_SOURCE, link)+:16] = 16'd0;
    u_env.drain(400000);
    end_checks(1'b1);
  endtask

  // ----------------------------------------------------------------------------
  // Egress credit scheduler
  // ----------------------------------------------------------------------------

  // Nodes 1 to 3 send 8-cell packets to node 0, so every grant is whole
  // credits. Latency is the longest time from a cell's demand to its output
  // that the bounds allow for: a request and a grant each wait CTRL_GAP, and a
  // request, a grant and the cell each cross the fabric within LOSS_TIMEOUT.
  localparam int SCHED_EG_DEST    = 0;
  localparam int SCHED_EG_LENGTH  = 444;
  localparam int SCHED_EG_CELLS   = 8;
  localparam int SCHED_EG_RATE    = 32'h0000_0800;
  localparam int SCHED_EG_BURST   = 512;
  localparam int SCHED_EG_BURST_T = 16000;
  localparam int SCHED_EG_RATE_T  = 64000;
  localparam int SCHED_EG_W_RATE  = 32'h0000_2000;
  localparam int SCHED_EG_WARMUP  = 10000;
  localparam int SCHED_EG_WINDOW  = 120000;

  function automatic int sched_eg_cells(input logic [7:0] classes);
    int total;
    total = 0;
    for (int source = 1; source < NODES; source++) begin
      for (int class_index = 0; class_index < CLASSES; class_index++)
        if (classes[class_index]) total += sched_delivered(source, SCHED_EG_DEST, class_index);
    end
    return SCHED_EG_CELLS * total;
  endfunction

  task automatic test_egress_sched();
    int               weight      [CLASSES];
    int               count       [CLASSES];
    int               start       [CLASSES];
    real              share       [CLASSES];
    real              bound       [CLASSES];
    int               loss_timeout;
    int               ctrl_gap;
    int               latency;
    int               weight_sum;
    int               burst_cells;
    int               rate_cells;
    int               begin_cells;
    real              rate;
    real              excess;
    real              slack;
    logic [31:0]      weights;
    logic [NODES-1:0] sources;
    if (NODES < 4) begin
      u_env.fail("egress_sched needs four nodes");
      return;
    end
    u_env.bring_up_all();
    if (u_env.errors != 0) return;
    sched_read(SCHED_EG_DEST, SCHED_REG_LOSS_TIMEOUT, loss_timeout);
    sched_read(SCHED_EG_DEST, SCHED_REG_CTRL_GAP, ctrl_gap);
    latency = 2 * ctrl_gap + 3 * loss_timeout;
    sources = '1;
    sources[SCHED_EG_DEST] = 1'b0;

    // Shaper rate and burst with one class. The bucket fills while node 0 is idle.
    rate = real'(SCHED_EG_RATE) / 65536.0;
    u_env.apb_write(SCHED_EG_DEST, SCHED_REG_SHAPER_RATE, 32'(SCHED_EG_RATE));
    u_env.apb_write(SCHED_EG_DEST, SCHED_REG_SHAPER_BURST, 32'(SCHED_EG_BURST));
    u_env.wait_cycles(int'(real'(SCHED_EG_BURST) / rate) + 1000);
    fork
      sched_feed(sources, SCHED_EG_DEST, 8'h01, 24, SCHED_EG_LENGTH, -1, 0,
                 u_env.cycle + SCHED_EG_BURST_T + SCHED_EG_RATE_T);
      begin
        begin_cells = sched_eg_cells(8'h01);
        u_env.wait_cycles(SCHED_EG_BURST_T);
        burst_cells = sched_eg_cells(8'h01) - begin_cells;
        u_env.wait_cycles(SCHED_EG_RATE_T);
        rate_cells = sched_eg_cells(8'h01) - begin_cells - burst_cells;
      end
    join

    // The burst window opens on a full bucket and closes with the grants of
    // the last latency still in flight, plus less than one credit of tokens.
    excess = real'(burst_cells) - rate * real'(SCHED_EG_BURST_T);
    slack = real'(SCHED_CREDIT_CELLS) + rate * real'(latency);
    $display("egress_sched: %0d cells in the first %0d cycles, %0.1f above the rate, burst %0d",
             burst_cells, SCHED_EG_BURST_T, excess, SCHED_EG_BURST);
    if (excess > real'(SCHED_EG_BURST) + 1.0 || excess < real'(SCHED_EG_BURST) - slack)
      u_env.fail($sformatf("shaper burst %0.1f above the rate, expected %0d less %0.1f at most",
                           excess, SCHED_EG_BURST, slack));
    slack = real'(2 * SCHED_CREDIT_CELLS) + rate * real'(latency);
    $display("egress_sched: %0d cells in %0d cycles, %0.5f per cycle for %0.5f, tolerance %0.1f",
             rate_cells, SCHED_EG_RATE_T, real'(rate_cells) / real'(SCHED_EG_RATE_T), rate, slack);
    if (real'(rate_cells) > rate * real'(SCHED_EG_RATE_T) + slack ||
        real'(rate_cells) < rate * real'(SCHED_EG_RATE_T) - slack)
      u_env.fail($sformatf("shaper rate: %0d cells in %0d cycles, expected %0.1f within %0.1f",
                           rate_cells, SCHED_EG_RATE_T, rate * real'(SCHED_EG_RATE_T), slack));
    sched_wait_delivered(200000);

    // Class weights under a shaper below the port rate
    rate = real'(SCHED_EG_W_RATE) / 65536.0;
    for (int class_index = 0; class_index < CLASSES; class_index++)
      weight[class_index] = class_index < 4 ? class_index + 1 : 1;
    weights = 32'd0;
    for (int class_index = 0; class_index < 4; class_index++)
      weights[8*class_index+:8] = 8'(weight[class_index]);
    u_env.apb_write(SCHED_EG_DEST, SCHED_REG_WEIGHT0, weights);
    u_env.apb_write(SCHED_EG_DEST, SCHED_REG_SHAPER_BURST, 32'(SCHED_BURST_DEFAULT));
    u_env.apb_write(SCHED_EG_DEST, SCHED_REG_SHAPER_RATE, 32'(SCHED_EG_W_RATE));
    fork
      sched_feed(sources, SCHED_EG_DEST, 8'h0F, 8, SCHED_EG_LENGTH, -1, 0,
                 u_env.cycle + SCHED_EG_WARMUP + SCHED_EG_WINDOW);
      begin
        u_env.wait_cycles(SCHED_EG_WARMUP);
        for (int class_index = 0; class_index < CLASSES; class_index++)
          start[class_index] = sched_eg_cells(8'(1 << class_index));
        u_env.wait_cycles(SCHED_EG_WINDOW);
        for (int class_index = 0; class_index < CLASSES; class_index++)
          count[class_index] = sched_eg_cells(8'(1 << class_index)) - start[class_index];
      end
    join
    weight_sum = 0;
    for (int class_index = 0; class_index < 4; class_index++) weight_sum += weight[class_index];
    $display("egress_sched: %0d cells in %0d cycles under a rate of %0.4f",
             count[0] + count[1] + count[2] + count[3], SCHED_EG_WINDOW, rate);

    // A visit cut at each end of the window, one visit of granularity, one
    // credit per flow, and the class's own grants still in flight
    for (int class_index = 0; class_index < CLASSES; class_index++) begin
      share[class_index] = real'(weight[class_index]) / real'(weight_sum);
      bound[class_index] = real'(3 * SCHED_CREDIT_CELLS * weight[class_index] +
                                 SCHED_CREDIT_CELLS * (NODES - 1)) +
          share[class_index] * rate * real'(latency);
    end
    sched_check_shares("egress_sched weights", count, share, bound, 8'h0F);

    u_env.apb_write(SCHED_EG_DEST, SCHED_REG_SHAPER_RATE, 32'(SCHED_SHAPER_DEFAULT));
    u_env.drain(400000);
    end_checks(1'b1);
  endtask

  // ----------------------------------------------------------------------------
  // Grant aging
  // ----------------------------------------------------------------------------

  // A grant whose cells never come. Node 0 holds its shaper shut while node 1
  // queues an 18-cell packet, so the demand is reserved and not granted. Node
  // 0 then resyncs with node 1 by taking it out of its present peers and back.
  // Once node 1 has reported the demand in its state cell, it flushes the VOQ
  // while frozen. Node 0 opens the new epoch with that reservation and grants
  // it, node 1 holds the balance with no cell, and aging must return it.
  localparam int SCHED_AGE_SOURCE  = 1;
  localparam int SCHED_AGE_DEST    = 0;
  localparam int SCHED_AGE_LENGTH  = 1000;
  localparam int SCHED_AGE_CELLS   = 18;
  localparam int SCHED_AGE_DRAIN   = 8192;

  task automatic sched_hook_count(input int source, input int dest, input int entry_type);
    u_env.fe_hook_entry = hook_entry_build(HOOK_COUNT, u_env.id_of(source), u_env.id_of(dest),
                                           3'd0, 3'(entry_type), 0);
  endtask

  task automatic test_grant_aging();
    int          id;
    int          age_time;
    int          loss_timeout;
    int          ctrl_gap;
    int          returns_before;
    int          returns_after;
    int          hits;
    int          waited;
    int          unreserved;
    int          free_slots;
    int          pass_cycles;
    int          voq;
    longint      grant_cycle;
    longint      back_cycle;
    longint      elapsed;
    longint      late_bound;
    logic [63:0] mask;
    u_env.bring_up_all();
    if (u_env.errors != 0) return;
    sched_read(SCHED_AGE_SOURCE, SCHED_REG_AGE_TIME, age_time);
    sched_read(SCHED_AGE_SOURCE, SCHED_REG_LOSS_TIMEOUT, loss_timeout);
    sched_read(SCHED_AGE_SOURCE, SCHED_REG_CTRL_GAP, ctrl_gap);
    pass_cycles = 4 * SCHED_BUILD_NODES * CLASSES;
    if (age_time == 0) begin
      u_env.fail("AGE_TIME reads zero, aging is off");
      return;
    end

    // Shaper shut. Eight 8-cell packets in class 1 use up whatever the bucket holds.
    u_env.apb_write(SCHED_AGE_DEST, SCHED_REG_SHAPER_RATE, 32'd1);
    u_env.apb_write(SCHED_AGE_DEST, SCHED_REG_SHAPER_BURST, 32'd8);
    u_env.apb_write(SCHED_AGE_DEST, SCHED_REG_LOSS_TIMEOUT, 32'(SCHED_AGE_DRAIN));
    for (int index = 0; index < 8; index++) u_env.send(SCHED_AGE_SOURCE, SCHED_AGE_DEST, 1, 444);
    u_env.wait_cycles(4000);

    // Demand reserved and not granted
    id = u_env.u_sb.packets;
    u_env.send(SCHED_AGE_SOURCE, SCHED_AGE_DEST, 0, SCHED_AGE_LENGTH);
    u_env.wait_cycles(3000);
    if (u_env.u_sb.flow_cells_sent[sched_flow(SCHED_AGE_SOURCE, SCHED_AGE_DEST, 0)] != 0) begin
      u_env.fail("class 0 cells left node 1 although the shaper of node 0 is shut");
      return;
    end
    credit_space(SCHED_AGE_DEST, unreserved, free_slots);
    $display("grant_aging: node 0 unreserved %0d, free %0d with the request reserved", unreserved,
             free_slots);

    // Resync, and the flush once the state entry has passed the fabric
    sched_hook_count(SCHED_AGE_SOURCE, SCHED_AGE_DEST, SCHED_ENTRY_STATE);
    hits = u_env.hook_entry_hits();
    mask = u_env.present_mask();
    mask[u_env.id_of(SCHED_AGE_SOURCE)] = 1'b0;
    u_env.apb_write(SCHED_AGE_DEST, u_env.REG_PEER_PRESENT_LO, mask[31:0]);
    u_env.apb_write(SCHED_AGE_DEST, u_env.REG_PEER_PRESENT_HI, mask[63:32]);
    u_env.wait_cycles(200);
    mask = u_env.present_mask();
    u_env.apb_write(SCHED_AGE_DEST, u_env.REG_PEER_PRESENT_LO, mask[31:0]);
    u_env.apb_write(SCHED_AGE_DEST, u_env.REG_PEER_PRESENT_HI, mask[63:32]);
    waited = 0;
    while (u_env.hook_entry_hits() == hits && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    if (u_env.hook_entry_hits() == hits) begin
      u_env.fail("no state entry of class 0 from node 1 within 20000 cycles of the resync");
      return;
    end
    $display("grant_aging: state entry seen at cycle %0d, flushing", u_env.cycle);
    voq = int'(u_env.id_of(SCHED_AGE_DEST)) * CLASSES;
    u_env.apb_write(SCHED_AGE_SOURCE, u_env.REG_VOQ_SEL, 32'(voq));
    u_env.apb_write(SCHED_AGE_SOURCE, u_env.REG_VOQ_CMD, 32'd4);
    u_env.wait_voq_idle(SCHED_AGE_SOURCE);
    u_env.u_sb.mark_flushed(id);
    u_env.apb_write(SCHED_AGE_DEST, SCHED_REG_SHAPER_BURST, 32'(SCHED_BURST_DEFAULT));
    u_env.apb_write(SCHED_AGE_DEST, SCHED_REG_SHAPER_RATE, 32'(SCHED_SHAPER_DEFAULT));

    // The grant of the opening reservation
    sched_hook_count(SCHED_AGE_DEST, SCHED_AGE_SOURCE, SCHED_ENTRY_GRANT);
    hits = u_env.hook_entry_hits();
    waited = 0;
    while (u_env.hook_entry_hits() == hits && waited < 4 * SCHED_AGE_DRAIN) begin
      @(posedge clk);
      waited++;
    end
    if (u_env.hook_entry_hits() == hits) begin
      u_env.fail("node 0 sent no class 0 grant to node 1 after the resync");
      u_env.fe_hook_entry = 64'd0;
      return;
    end
    grant_cycle = u_env.cycle;
    sched_counter(SCHED_AGE_SOURCE, `GSF_EV_RETURN, returns_before);
    $display("grant_aging: grant seen at cycle %0d, node 1 RETURN %0d", grant_cycle,
             returns_before);

    // Space held until the age time, then back
    u_env.wait_cycles(age_time / 2);
    credit_space(SCHED_AGE_DEST, unreserved, free_slots);
    $display("grant_aging: half the age time on, node 0 unreserved %0d, free %0d", unreserved,
             free_slots);
    if (unreserved > SCHED_DATA_SLOTS - SCHED_AGE_CELLS)
      u_env.fail($sformatf("node 0 unreserved %0d before aging, the granted %0d cells not held",
                           unreserved, SCHED_AGE_CELLS));
    late_bound = longint'(age_time + 3 * pass_cycles + ctrl_gap + 2 * loss_timeout);
    back_cycle = 0;
    while (back_cycle == 0 && u_env.cycle - grant_cycle < late_bound + 4000) begin
      credit_space(SCHED_AGE_DEST, unreserved, free_slots);
      if (unreserved == SCHED_DATA_SLOTS) back_cycle = u_env.cycle;
      else u_env.wait_cycles(32);
    end
    u_env.fe_hook_entry = 64'd0;
    if (back_cycle == 0) begin
      u_env.fail($sformatf("node 0 unreserved space %0d, not back to %0d after %0d cycles",
                           unreserved, SCHED_DATA_SLOTS, u_env.cycle - grant_cycle));
    end else begin
      elapsed = back_cycle - grant_cycle;
      $display("grant_aging: space back %0d cycles after the grant, expected %0d to %0d",
               elapsed, age_time, late_bound);
      if (elapsed < age_time || elapsed > late_bound)
        u_env.fail($sformatf("space came back %0d cycles after the grant, expected %0d to %0d",
                             elapsed, age_time, late_bound));
    end
    sched_counter(SCHED_AGE_SOURCE, `GSF_EV_RETURN, returns_after);
    $display("grant_aging: node 1 RETURN %0d after aging", returns_after);
    if (returns_after <= returns_before)
      u_env.fail("node 1 counted no RETURN for the aged balance");

    // Class 0 carries on normally
    for (int index = 0; index < 4; index++)
      u_env.send(SCHED_AGE_SOURCE, SCHED_AGE_DEST, 0, SCHED_AGE_LENGTH);
    u_env.drain(200000);
    end_checks(1'b1);
  endtask

  // ----------------------------------------------------------------------------
  // Output held back in long bursts
  // ----------------------------------------------------------------------------

  // Every node sends to node 0, whose output stops for 200 to 800 cycles at a
  // time. Each source keeps at most 16 packets open toward node 0, so its
  // ingress buffer never runs out.
  localparam int SCHED_HOLD_CYCLES = 120000;

  function automatic int sched_pair_open(input int source, input int dest);
    int open;
    open = 0;
    for (int class_index = 0; class_index < CLASSES; class_index++)
      open += sched_open(source, dest, class_index);
    return open;
  endfunction

  task automatic test_output_bursts();
    longint end_cycle;
    longint held;
    int     value;
    u_env.bring_up_all();
    if (u_env.errors != 0) return;
    end_cycle = u_env.cycle + SCHED_HOLD_CYCLES;
    held = 0;
    fork
      while (u_env.cycle < end_cycle) begin
        for (int node = 0; node < NODES; node++) begin
          if (u_env.src_queued[node] < 4 && sched_pair_open(node, 0) < 16)
            sched_send(node, 0, random_range(0, CLASSES - 1), random_range(64, 1518));
        end
        @(posedge clk);
      end
      while (u_env.cycle < end_cycle) begin
        u_env.sink_stall[15:0] = 16'd1000;
        value = random_range(200, 800);
        held += value;
        u_env.wait_cycles(value);
        u_env.sink_stall[15:0] = 16'd0;
        u_env.wait_cycles(random_range(100, 400));
      end
    join
    u_env.sink_stall[15:0] = 16'd0;
    $display("output_bursts: output of node 0 held for %0d of %0d cycles", held,
             SCHED_HOLD_CYCLES);
    u_env.drain(400000);
    for (int node = 0; node < NODES; node++) begin
      sched_counter(node, `GSF_EV_WRITE_LATE, value);
      $display("output_bursts: node %0d WRITE_LATE %0d", node, value);
      for (int link = 0; link < LINKS; link++) begin
        u_env.read_counter(node, u_env.REG_LINK_CNT + 12'(64 * link + 4 * `GSF_LEV_NO_SLOT),
                           value);
        if (value != 0) $display("output_bursts: node %0d link %0d NO_SLOT %0d", node, link, value);
      end
    end
    end_checks(1'b1);
  endtask

  // ----------------------------------------------------------------------------
  // Control cell shedding and credit flow
  // ----------------------------------------------------------------------------

  // Cells of each flow as its source hands them to the fabric, against the
  // cell counts of the packets accepted on that flow. A gap is the time
  // between two cells of one packet, so waits for a reservation between
  // packets are not counted.
  logic   sched_watch = 1'b0;
  int     sched_seen      [SCHED_FLOWS];
  int     sched_into      [SCHED_FLOWS];
  int     sched_ring_head [SCHED_FLOWS];
  int     sched_ring_fill [SCHED_FLOWS];
  int     sched_ring_cells[SCHED_FLOWS*SCHED_RING];
  longint sched_last_cell [SCHED_FLOWS];
  longint sched_gap_max = 0;
  int     sched_gap_flow = -1;

  initial begin
    for (int flow = 0; flow < SCHED_FLOWS; flow++) begin
      sched_seen[flow] = 0;
      sched_into[flow] = 0;
      sched_ring_head[flow] = 0;
      sched_ring_fill[flow] = 0;
      sched_last_cell[flow] = 0;
    end
  end

  always @(posedge clk) begin : sched_gap_monitor
    int id;
    int flow;
    if (sched_watch) begin
      for (int node = 0; node < NODES; node++) begin
        if (u_env.src_done[node]) begin
          id = int'(u_env.src_done_id[node]);
          if (u_env.u_sb.packet_dest[id] >= 0 &&
              u_env.u_sb.packet_fate[id] <= u_env.u_sb.FATE_MAY_REFUSE) begin
            flow = sched_flow(u_env.u_sb.packet_source[id], u_env.u_sb.packet_dest[id],
                              int'(u_env.u_sb.packet_class[id]));
            if (sched_ring_fill[flow] < SCHED_RING) begin
              sched_ring_cells[flow*SCHED_RING+(sched_ring_head[flow]+sched_ring_fill[flow])%
                               SCHED_RING] = packet_cells(u_env.u_sb.packet_length[id]);
              sched_ring_fill[flow]++;
            end else begin
              u_env.fail($sformatf("gap monitor: more than %0d packets open on flow %0d",
                                   SCHED_RING, flow));
            end
          end
        end
      end
      for (flow = 0; flow < SCHED_FLOWS; flow++) begin
        while (sched_seen[flow] < u_env.u_sb.flow_cells_sent[flow]) begin
          sched_seen[flow]++;
          if (sched_into[flow] > 0 && u_env.cycle - sched_last_cell[flow] > sched_gap_max) begin
            sched_gap_max  = u_env.cycle - sched_last_cell[flow];
            sched_gap_flow = flow;
          end
          sched_last_cell[flow] = u_env.cycle;
          sched_into[flow]++;
          if (sched_ring_fill[flow] > 0 &&
              sched_into[flow] >= sched_ring_cells[flow*SCHED_RING+sched_ring_head[flow]]) begin
            sched_ring_head[flow] = (sched_ring_head[flow] + 1) % SCHED_RING;
            sched_ring_fill[flow]--;
            sched_into[flow] = 0;
          end
        end
      end
    end
  end

  task automatic sched_watch_start();
    for (int flow = 0; flow < SCHED_FLOWS; flow++) begin
      sched_seen[flow] = u_env.u_sb.flow_cells_sent[flow];
      sched_into[flow] = 0;
      sched_ring_fill[flow] = 0;
    end
    sched_gap_max = 0;
    sched_gap_flow = -1;
    sched_watch = 1'b1;
  endtask

  // A packet left open counts as a gap up to now
  task automatic sched_watch_stop();
    sched_watch = 1'b0;
    for (int flow = 0; flow < SCHED_FLOWS; flow++) begin
      if (sched_into[flow] > 0 && u_env.cycle - sched_last_cell[flow] > sched_gap_max) begin
        sched_gap_max  = u_env.cycle - sched_last_cell[flow];
        sched_gap_flow = flow;
      end
    end
  endtask

  task automatic sched_ctrl_totals(output int received, output int dropped);
    int value;
    received = 0;
    dropped = 0;
    for (int node = 0; node < NODES; node++) begin
      sched_counter(node, `GSF_EV_CTRL_RX, value);
      received += value;
      sched_counter(node, `GSF_EV_CTRL_DROP, value);
      dropped += value;
    end
  endtask

  // Shed rate and longest gap of one traffic phase. A started packet has its
  // whole reservation, so its next credit waits only for one round of the
  // grant scheduler at the port rate (one credit per source in every class
  // with traffic), for the grant to cross the fabric, and for a lost grant to
  // be refreshed within two periods.
  task automatic sched_shed_phase(input string name, input int round_flows,
                                  input int refresh_time, input int loss_timeout,
                                  input int ctrl_gap, input int received_start,
                                  input int dropped_start);
    int  received;
    int  dropped;
    int  bound;
    real shed;
    sched_watch_stop();
    sched_ctrl_totals(received, dropped);
    received -= received_start;
    dropped -= dropped_start;
    shed = received > 0 ? 100.0 * real'(dropped) / real'(received) : 0.0;
    bound = 2 * refresh_time + ctrl_gap + loss_timeout +
        (round_flows - 1) * SCHED_CREDIT_CELLS * SCHED_PORT_CYCLES;
    $display("ctrl_shed %0s: %0d control cells received, %0d shed", name, received, dropped);
    $display("MEASURE ctrl_shed_pct_%0s %0.3f", name, shed);
    if (sched_gap_flow >= 0)
      $display("ctrl_shed %0s: longest gap %0d cycles on flow %0d (node %0d to %0d, class %0d)",
               name, sched_gap_max, sched_gap_flow, sched_gap_flow / (NODES * 8),
               (sched_gap_flow / 8) % NODES, sched_gap_flow % 8);
    if (received == 0) u_env.fail($sformatf("%0s: no control cell received", name));
    report_target($sformatf("ctrl_stall_cycles_%0s", name), real'(sched_gap_max), real'(bound),
                  sched_gap_max <= bound);
  endtask

  task automatic test_ctrl_shed();
    int refresh_time;
    int loss_timeout;
    int ctrl_gap;
    int received;
    int dropped;
    int flows;
    u_env.bring_up_all();
    if (u_env.errors != 0) return;
    sched_read(0, SCHED_REG_REFRESH_TIME, refresh_time);
    sched_read(0, SCHED_REG_LOSS_TIMEOUT, loss_timeout);
    sched_read(0, SCHED_REG_CTRL_GAP, ctrl_gap);
    if (refresh_time == 0) begin
      u_env.fail("REFRESH_TIME reads zero, refresh is off");
      return;
    end

    // Thirteen flows of 9,216-byte packets into node 0
    sched_ctrl_totals(received, dropped);
    sched_watch_start();
    for (int round = 0; round < packet_count(2); round++) begin
      flows = 0;
      for (int class_index = 0; class_index < CLASSES && flows < 13; class_index++) begin
        for (int node = 0; node < NODES && flows < 13; node++) begin
          u_env.send(node, 0, class_index, 9216);
          flows++;
        end
      end
    end
    u_env.drain(1000000);
    sched_shed_phase("jumbo_fanin", (flows + NODES - 1) / NODES * NODES, refresh_time,
                     loss_timeout, ctrl_gap, received, dropped);

    // Uniform traffic between every pair
    sched_ctrl_totals(received, dropped);
    sched_watch_start();
    random_traffic(packet_count(80), 64, 1518, 1'b1);
    u_env.drain(600000);
    sched_shed_phase("uniform", NODES * CLASSES, refresh_time, loss_timeout, ctrl_gap, received,
                     dropped);
    end_checks(1'b1);
  endtask

  // ----------------------------------------------------------------------------
  // Shaper bucket below one credit
  // ----------------------------------------------------------------------------

  // With SHAPER_BURST below 8 the shaper allows a grant on a full bucket and
  // the grant still takes its g cells, so a backlogged egress must be granted
  // at SHAPER_RATE over a long window. The tolerance is that of the rate
  // window of test_egress_sched.
  localparam int SCHED_SMALL_BURST  = 4;
  localparam int SCHED_SMALL_RATE   = 32'h0000_0800;
  localparam int SCHED_SMALL_WARMUP = 16000;
  localparam int SCHED_SMALL_WINDOW = 64000;

  task automatic test_shaper_small_burst();
    int               loss_timeout;
    int               ctrl_gap;
    int               latency;
    int               begin_cells;
    int               cells;
    int               grants_before;
    int               grants;
    real              rate;
    real              slack;
    logic [NODES-1:0] sources;
    if (NODES < 4) begin
      u_env.fail("shaper_small_burst needs four nodes");
      return;
    end
    u_env.bring_up_all();
    if (u_env.errors != 0) return;
    sched_read(SCHED_EG_DEST, SCHED_REG_LOSS_TIMEOUT, loss_timeout);
    sched_read(SCHED_EG_DEST, SCHED_REG_CTRL_GAP, ctrl_gap);
    latency = 2 * ctrl_gap + 3 * loss_timeout;
    sources = '1;
    sources[SCHED_EG_DEST] = 1'b0;

    rate = real'(SCHED_SMALL_RATE) / 65536.0;
    u_env.apb_write(SCHED_EG_DEST, SCHED_REG_SHAPER_BURST, 32'(SCHED_SMALL_BURST));
    u_env.apb_write(SCHED_EG_DEST, SCHED_REG_SHAPER_RATE, 32'(SCHED_SMALL_RATE));
    fork
      sched_feed(sources, SCHED_EG_DEST, 8'h01, 24, SCHED_EG_LENGTH, -1, 0,
                 u_env.cycle + SCHED_SMALL_WARMUP + SCHED_SMALL_WINDOW);
      begin
        u_env.wait_cycles(SCHED_SMALL_WARMUP);
        begin_cells = sched_eg_cells(8'h01);
        sched_counter(SCHED_EG_DEST, `GSF_EV_GRANT, grants_before);
        u_env.wait_cycles(SCHED_SMALL_WINDOW);
        cells = sched_eg_cells(8'h01) - begin_cells;
        sched_counter(SCHED_EG_DEST, `GSF_EV_GRANT, grants);
        grants -= grants_before;
      end
    join

    slack = real'(2 * SCHED_CREDIT_CELLS) + rate * real'(latency);
    $display("shaper_small_burst: burst %0d, %0d cells and %0d grant entries in %0d cycles, %0.5f per cycle for %0.5f, tolerance %0.1f",
             SCHED_SMALL_BURST, cells, grants, SCHED_SMALL_WINDOW,
             real'(cells) / real'(SCHED_SMALL_WINDOW), rate, slack);
    if (grants == 0) u_env.fail("no grant entry sent with SHAPER_BURST below 8");
    if (real'(cells) > rate * real'(SCHED_SMALL_WINDOW) + slack ||
        real'(cells) < rate * real'(SCHED_SMALL_WINDOW) - slack)
      u_env.fail($sformatf("shaper rate with burst %0d: %0d cells in %0d cycles, expected %0.1f within %0.1f",
                           SCHED_SMALL_BURST, cells, SCHED_SMALL_WINDOW,
                           rate * real'(SCHED_SMALL_WINDOW), slack));

    // The default bucket lets the backlog drain either way
    u_env.apb_write(SCHED_EG_DEST, SCHED_REG_SHAPER_BURST, 32'(SCHED_BURST_DEFAULT));
    u_env.apb_write(SCHED_EG_DEST, SCHED_REG_SHAPER_RATE, 32'(SCHED_SHAPER_DEFAULT));
    u_env.drain(400000);
    end_checks(1'b1);
  endtask
