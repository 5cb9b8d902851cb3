// ============================================================================
// gsf_tb_fe_test.sv
// Fabric-element model against node link-layer models
// ============================================================================
`include "gsf_defs.vh"

module gsf_tb_fe_test;

  import gsf_tb_pkg::*;

  localparam int NODES = 3;
  localparam int MAX_CYCLES = 400000;
  localparam logic [35:0] PORT_NODES = {6'd0, 6'd0, 6'd0, 6'd2, 6'd1, 6'd0};

  logic                    clk;
  logic   [      8*40-1:0] test_name;
  longint                  cycle;
  int                      errors;
  int                      error_permille;

  // ----------------------------------------------------------------------------
  // Fabric element and lanes
  // ----------------------------------------------------------------------------
  logic   [     NODES-1:0] fe_enable;
  logic   [     NODES-1:0] fe_rx_valid;
  logic   [     NODES-1:0] fe_rx_ctl;
  logic   [  32*NODES-1:0] fe_rx_data;
  logic   [     NODES-1:0] fe_tx_ready;
  logic   [     NODES-1:0] fe_tx_valid;
  logic   [     NODES-1:0] fe_tx_ctl;
  logic   [  32*NODES-1:0] fe_tx_data;
  logic   [     NODES-1:0] fe_link_up;
  logic   [     NODES-1:0] fe_corrupt_rx;
  logic   [     NODES-1:0] fe_corrupt_tx;
  logic   [     NODES-1:0] fe_corrupt_lcw;
  logic   [  16*NODES-1:0] fe_corrupt_rx_permille;
  logic   [  16*NODES-1:0] fe_corrupt_tx_permille;
  logic   [     NODES-1:0] fe_lose_nak_tx;
  logic   [     NODES-1:0] fe_lose_nak_rx;
  logic   [     NODES-1:0] fe_limit_hold;
  logic   [FC_W*NODES-1:0] fe_counters;
  logic                    fe_overflow;
  logic   [          63:0] fe_hook_data;
  logic   [          63:0] fe_hook_hits;
  logic   [          31:0] fe_hook_held;

  logic   [     NODES-1:0] node_tx_valid;
  logic   [     NODES-1:0] node_tx_ctl;
  logic   [  32*NODES-1:0] node_tx_data;
  logic   [     NODES-1:0] node_tx_ready;
  logic   [     NODES-1:0] node_rx_valid;
  logic   [     NODES-1:0] node_rx_ctl;
  logic   [  32*NODES-1:0] node_rx_data;
  logic   [     NODES-1:0] node_link_up;
  logic   [     NODES-1:0] node_out_valid;
  logic   [ 512*NODES-1:0] node_out;
  logic   [     NODES-1:0] node_in_avail;
  logic   [ 512*NODES-1:0] node_in;
  logic   [     NODES-1:0] node_in_pop;
  logic   [FC_W*NODES-1:0] node_counters;
  logic   [     NODES-1:0] node_corrupt_tx;
  logic   [  16*NODES-1:0] node_delay;
  logic   [  16*NODES-1:0] node_stall;
  logic   [  16*NODES-1:0] node_gap;
  logic   [     NODES-1:0] node_limit_hold;

  gsf_tb_fe #(
      .PORTS     (NODES),
      .PLANE     (3'd2),
      .PORT_NODES(PORT_NODES),
      .SEED      (32'h00C0_FFEE)
  ) u_fe (
      .clk                (clk),
      .enable             (fe_enable),
      .rx_valid           (fe_rx_valid),
      .rx_ctl             (fe_rx_ctl),
      .rx_data            (fe_rx_data),
      .tx_ready           (fe_tx_ready),
      .tx_valid           (fe_tx_valid),
      .tx_ctl             (fe_tx_ctl),
      .tx_data            (fe_tx_data),
      .link_up            (fe_link_up),
      .corrupt_rx_pulse   (fe_corrupt_rx),
      .corrupt_tx_pulse   (fe_corrupt_tx),
      .corrupt_lcw_pulse  (fe_corrupt_lcw),
      .corrupt_rx_permille(fe_corrupt_rx_permille),
      .corrupt_tx_permille(fe_corrupt_tx_permille),
      .lose_nak_tx_pulse  (fe_lose_nak_tx),
      .lose_nak_rx_pulse  (fe_lose_nak_rx),
      .limit_hold         (fe_limit_hold),
      .hook_data          (fe_hook_data),
      .hook_entry         (64'd0),
      .hook_hits          (fe_hook_hits),
      .hook_held          (fe_hook_held),
      .ctrl_match         (32'd0),
      .ctrl_discard       ('0),
      .ctrl_seen          (),
      .ctrl_discarded     (),
      .ctrl_mangle        (32'd0),
      .ctrl_mangled       (),
      .counters           (fe_counters),
      .overflow           (fe_overflow)
  );

  for (genvar node = 0; node < NODES; node++) begin : g_node
    gsf_tb_pcs #(
        .LATENCY(3 + node),
        .SEED   (32'h5150_0000 + node)
    ) u_pcs_up (
        .clk           (clk),
        .lane_up       (fe_enable[node]),
        .in_valid      (node_tx_valid[node]),
        .in_ctl        (node_tx_ctl[node]),
        .in_data       (node_tx_data[32*node+:32]),
        .extra_delay   (node_delay[16*node+:16]),
        .stall_permille(node_stall[16*node+:16]),
        .ready         (node_tx_ready[node]),
        .out_valid     (fe_rx_valid[node]),
        .out_ctl       (fe_rx_ctl[node]),
        .out_data      (fe_rx_data[32*node+:32])
    );

    gsf_tb_pcs #(
        .LATENCY(5),
        .SEED   (32'h5150_1000 + node)
    ) u_pcs_down (
        .clk           (clk),
        .lane_up       (fe_enable[node]),
        .in_valid      (fe_tx_valid[node]),
        .in_ctl        (fe_tx_ctl[node]),
        .in_data       (fe_tx_data[32*node+:32]),
        .extra_delay   (node_delay[16*node+:16]),
        .stall_permille(node_gap[16*node+:16]),
        .ready         (fe_tx_ready[node]),
        .out_valid     (node_rx_valid[node]),
        .out_ctl       (node_rx_ctl[node]),
        .out_data      (node_rx_data[32*node+:32])
    );

    gsf_tb_fe_port #(
        .PLANE   (3'd2),
        .OWN_NODE(6'(node)),
        .SEED    (32'h0DE0_0000 + node)
    ) u_link (
        .clk                (clk),
        .enable             (fe_enable[node]),
        .rx_valid           (node_rx_valid[node]),
        .rx_ctl             (node_rx_ctl[node]),
        .rx_data            (node_rx_data[32*node+:32]),
        .tx_ready           (node_tx_ready[node]),
        .tx_valid           (node_tx_valid[node]),
        .tx_ctl             (node_tx_ctl[node]),
        .tx_data            (node_tx_data[32*node+:32]),
        .link_up            (node_link_up[node]),
        .cell_out_valid     (node_out_valid[node]),
        .cell_out           (node_out[512*node+:512]),
        .cell_in_avail      (node_in_avail[node]),
        .cell_in            (node_in[512*node+:512]),
        .cell_in_pop        (node_in_pop[node]),
        .corrupt_rx_pulse   (1'b0),
        .corrupt_tx_pulse   (node_corrupt_tx[node]),
        .corrupt_lcw_pulse  (1'b0),
        .corrupt_rx_permille(16'd0),
        .corrupt_tx_permille(16'd0),
        .lose_nak_tx_pulse  (1'b0),
        .lose_nak_rx_pulse  (1'b0),
        .limit_hold         (node_limit_hold[node]),
        .ctrl_match         (32'd0),
        .ctrl_discard       (1'b0),
        .ctrl_seen          (),
        .ctrl_discarded     (),
        .counters           (node_counters[FC_W*node+:FC_W])
    );
  end

  // ----------------------------------------------------------------------------
  // Cell sources
  // ----------------------------------------------------------------------------
  logic [10:0] sent_seq   [NODES*NODES];
  logic [10:0] expect_seq [NODES*NODES];
  int          sent_cells [      NODES];
  int          got_cells  [      NODES];
  int          gap_cells;
  int          budget     [      NODES];
  logic [31:0] source_rng [      NODES];
  logic [ 5:0] next_dest  [      NODES];
  logic        allow_gaps;

  function automatic logic [31:0] pattern(input int source, input int dest, input int seq,
                                          input int word);
    return 32'(source * 32'h0100_0193 + dest * 32'h0001_0003 + seq * 32'h0000_0107 + word);
  endfunction

  function automatic logic [511:0] make_cell(input int source, input int dest, input int seq);
    logic [511:0] frame;
    frame = '0;
    frame[`GSF_HDR_DELIM] = `GSF_K_DATA;
    frame[`GSF_HDR_DEST] = 6'(dest);
    frame[`GSF_HDR_SRC] = 6'(source);
    frame[`GSF_HDR_CLASS] = 3'(seq);
    frame[`GSF_HDR_FSEQ] = 11'(seq);
    frame[`GSF_HDR_POS] = 2'b11;
    frame[`GSF_HDR_BCNT] = 6'd56;
    for (int word = 2; word < 16; word++) frame[32*word+:32] = pattern(source, dest, seq, word);
    return frame;
  endfunction

  always @(posedge clk) begin
    for (int node = 0; node < NODES; node++) begin
      if (node_in_pop[node]) begin
        sent_seq[node*NODES+next_dest[node]] = sent_seq[node*NODES+next_dest[node]] + 11'd1;
        sent_cells[node]++;
        budget[node]--;
        source_rng[node] = rand_next(source_rng[node]);
        next_dest[node]  = 6'(source_rng[node] % NODES);
      end
      node_in_avail[node] <= budget[node] > 1 || (budget[node] == 1 && !node_in_pop[node]);
      node_in[512*node+:512] <= make_cell(
          node, next_dest[node], sent_seq[node*NODES+next_dest[node]]
      );
    end
  end

  // ----------------------------------------------------------------------------
  // Cell checkers
  // ----------------------------------------------------------------------------
  always @(posedge clk) begin
    logic [511:0] frame;
    logic [511:0] expected;
    int           source;
    for (int node = 0; node < NODES; node++) begin
      if (node_out_valid[node]) begin
        frame  = node_out[512*node+:512];
        source = frame[`GSF_HDR_SRC];
        got_cells[node]++;
        if (frame[`GSF_HDR_DEST] != node || source >= NODES) begin
          errors++;
          $display("fe_test: node %0d got a frame for %0d from %0d", node, frame[`GSF_HDR_DEST],
                   source);
        end else begin
          if (frame[`GSF_HDR_FSEQ] != expect_seq[source*NODES+node]) begin
            if (allow_gaps && 11'(frame[`GSF_HDR_FSEQ] - expect_seq[source*NODES+node]) < 11'd1024)
              gap_cells += 11'(frame[`GSF_HDR_FSEQ] - expect_seq[source*NODES+node]);
            else begin
              errors++;
              $display("fe_test: node %0d from %0d got sequence %0d, expected %0d", node, source,
                       frame[`GSF_HDR_FSEQ], expect_seq[source*NODES+node]);
            end
          end
          expected = make_cell(source, node, frame[`GSF_HDR_FSEQ]);
          if (frame[511:64] != expected[511:64] || frame[47:14] != expected[47:14]) begin
            errors++;
            $display("fe_test: node %0d from %0d sequence %0d payload differs", node, source,
                     frame[`GSF_HDR_FSEQ]);
          end
          expect_seq[source*NODES+node] = frame[`GSF_HDR_FSEQ] + 11'd1;
        end
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Clock, watchdog, counters
  // ----------------------------------------------------------------------------
  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle++;
    if (cycle == MAX_CYCLES) begin
      $display("TEST FAIL %0s: watchdog at cycle %0d", test_name, cycle);
      $finish;
    end
  end

  function automatic int fe_count(input int port, input int index);
    return fe_counters[FC_W*port+32*index+:32];
  endfunction

  function automatic int node_count(input int node, input int index);
    return node_counters[FC_W*node+32*index+:32];
  endfunction

  task automatic wait_cycles(input int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic wait_links_up();
    int waited;
    waited = 0;
    while (!(&fe_link_up) || !(&node_link_up)) begin
      @(posedge clk);
      waited++;
      if (waited > 2000) begin
        errors++;
        $display("fe_test: links did not train");
        return;
      end
    end
  endtask

  task automatic start_traffic(input int cells);
    for (int node = 0; node < NODES; node++) budget[node] = cells;
  endtask

  task automatic drain(input int cycles);
    int waited;
    int total_sent;
    int total_got;
    int left;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      total_sent = 0;
      total_got = 0;
      left = 0;
      for (int node = 0; node < NODES; node++) begin
        total_sent += sent_cells[node];
        total_got += got_cells[node];
        left += budget[node];
      end
    end while ((left > 0 || total_got + gap_cells < total_sent) && waited < cycles);
  endtask

  task automatic report_counters();
    for (int port = 0; port < NODES; port++) begin
      $display(
          "fe_test: port %0d fe rx %0d crc %0d seq %0d new %0d resent %0d nak tx/rx %0d/%0d lost %0d drop %0d | node rx %0d crc %0d seq %0d new %0d resent %0d replays %0d",
          port, fe_count(port, FC_RX_CELL), fe_count(port, FC_RX_CRC), fe_count(port, FC_RX_SEQ),
          fe_count(port, FC_TX_NEW), fe_count(port, FC_TX_RESENT), fe_count(port, FC_NAK_TX),
          fe_count(port, FC_NAK_RX), fe_count(port, FC_NAK_LOST), fe_count(port, FC_DROPPED),
          node_count(port, FC_RX_CELL), node_count(port, FC_RX_CRC), node_count(port, FC_RX_SEQ),
          node_count(port, FC_TX_NEW), node_count(port, FC_TX_RESENT), node_count(
          port, FC_TX_REPLAY));
    end
  endtask

  // ----------------------------------------------------------------------------
  // Scenarios
  // ----------------------------------------------------------------------------
  `define GSF_TB_PULSE(hook, port, times) \
    repeat (times) begin \
      hook[port] <= 1'b1; \
      @(posedge clk); \
      hook[port] <= 1'b0; \
      @(posedge clk); \
    end

  task automatic check_totals();
    int total_sent;
    int total_got;
    total_sent = 0;
    total_got  = 0;
    for (int node = 0; node < NODES; node++) begin
      total_sent += sent_cells[node];
      total_got += got_cells[node];
    end
    $display("fe_test: sent %0d received %0d gaps %0d", total_sent, total_got, gap_cells);
    if (total_got + gap_cells != total_sent) begin
      errors++;
      $display("fe_test: %0d cells missing", total_sent - total_got - gap_cells);
    end
    if (fe_overflow) begin
      errors++;
      $display("fe_test: switch queue overflow");
    end
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "fe_basic";
    cycle = 0;
    errors = 0;
    gap_cells = 0;
    allow_gaps = 1'b0;
    for (int index = 0; index < NODES * NODES; index++) begin
      sent_seq[index]   = 11'd0;
      expect_seq[index] = 11'd0;
    end
    for (int node = 0; node < NODES; node++) begin
      sent_cells[node] = 0;
      got_cells[node] = 0;
      budget[node] = 0;
      source_rng[node] = 32'h1000 + node;
      next_dest[node] = 6'(node);
    end
    fe_enable = '0;
    fe_corrupt_rx = '0;
    fe_corrupt_tx = '0;
    fe_corrupt_lcw = '0;
    fe_corrupt_rx_permille = '0;
    fe_corrupt_tx_permille = '0;
    fe_lose_nak_tx = '0;
    fe_lose_nak_rx = '0;
    fe_limit_hold = '0;
    fe_hook_data = 64'd0;
    node_corrupt_tx = '0;
    node_delay = '0;
    node_stall = '0;
    node_gap = '0;
    node_limit_hold = '0;

    wait_cycles(10);
    fe_enable = '1;
    wait_links_up();

    case (test_name)
      "fe_basic": begin
        start_traffic(2000);
        drain(100000);
      end

      "fe_errors": begin
        node_stall[15:0]  = 16'd100;
        node_gap[47:32]   = 16'd150;
        node_delay[31:16] = 16'd40;
        if (!$value$plusargs("error_permille=%d", error_permille)) error_permille = 20;
        fe_corrupt_rx_permille[15:0]  = 16'(error_permille);
        fe_corrupt_tx_permille[31:16] = 16'(error_permille);
        fe_corrupt_rx_permille[47:32] = 16'(error_permille / 4);
        start_traffic(3000);
        wait_cycles(2000);
        `GSF_TB_PULSE(fe_lose_nak_tx, 2, 1)
        `GSF_TB_PULSE(fe_corrupt_rx, 2, 1)
        wait_cycles(2000);
        `GSF_TB_PULSE(fe_lose_nak_rx, 2, 1)
        `GSF_TB_PULSE(fe_corrupt_tx, 2, 1)
        wait_cycles(1000);
        fe_limit_hold[1] = 1'b1;
        `GSF_TB_PULSE(node_corrupt_tx, 1, 3)
        `GSF_TB_PULSE(fe_corrupt_lcw, 1, 3)
        wait_cycles(500);
        fe_limit_hold[1] = 1'b0;
        drain(200000);
        if (fe_count(
                0, FC_RX_CRC
            ) == 0 || node_count(
                1, FC_RX_CRC
            ) == 0 || fe_count(
                2, FC_NAK_LOST
            ) != 2 || node_count(
                2, FC_TX_REPLAY
            ) == 0 || fe_count(
                2, FC_TX_REPLAY
            ) == 0 || fe_count(
                1, FC_INJ_LCW
            ) != 3) begin
          errors++;
          $display("fe_test: an error hook had no effect");
        end
        for (int port = 0; port < NODES; port++) begin
          if (node_count(port, FC_RX_LCW_ERR) != fe_count(port, FC_INJ_LCW)) begin
            errors++;
            $display("fe_test: port %0d LCW errors do not match the injections", port);
          end
          if (node_count(
                  port, FC_RX_CRC
              ) != fe_count(
                  port, FC_INJ_TX
              ) || fe_count(
                  port, FC_RX_CRC
              ) != fe_count(
                  port, FC_INJ_RX
              ) + node_count(
                  port, FC_INJ_TX
              )) begin
            errors++;
            $display("fe_test: port %0d CRC error counts do not match the injections", port);
          end
        end
      end

      "fe_drop": begin
        allow_gaps = 1'b1;
        start_traffic(3000);
        wait_cycles(3000);
        fe_enable[2] = 1'b0;
        wait_cycles(200);
        fe_enable[2] = 1'b1;
        wait_links_up();
        drain(200000);
        if (fe_count(2, FC_LINK_UP) != 2) begin
          errors++;
          $display("fe_test: port 2 trained %0d times", fe_count(2, FC_LINK_UP));
        end
      end

      // Every dropped cell must show as exactly one sequence gap
      "fe_hook_drop": begin
        allow_gaps = 1'b1;
        start_traffic(3000);
        wait_cycles(500);
        fe_hook_data = hook_data_build(HOOK_DROP, 6'd1, 6'd0, 3'd3, 1'b0, 0);
        wait_cycles(2000);
        fe_hook_data = 64'd0;
        drain(200000);
        $display("fe_test: hook dropped %0d cells", fe_hook_hits[31:0]);
        if (fe_hook_hits[31:0] == 0 || gap_cells != int'(fe_hook_hits[31:0]) ||
            fe_hook_hits[63:32] != 0 || fe_hook_held != 0) begin
          errors++;
          $display("fe_test: %0d gaps for %0d hook drops", gap_cells, fe_hook_hits[31:0]);
        end
      end

      default: begin
        errors++;
        $display("fe_test: unknown test %0s", test_name);
      end
    endcase

    wait_cycles(100);
    report_counters();
    check_totals();
    if (errors == 0) $display("TEST PASS %0s", test_name);
    else $display("TEST FAIL %0s: %0d errors", test_name, errors);
    $finish;
  end

endmodule
