// ============================================================================
// gsf_tb_tests_init.svh
// Initialization after resets of one edge
// ============================================================================

  logic        init_watch = 1'b0;
  int          init_words_bad;
  int          init_fe_base [LINKS][FC_COUNT];

  // Until STATUS.INIT_DONE reads 1, node 0 sends only zero words and idle
  // words in training state reset
  always @(posedge clk) begin
    if (init_watch) begin
      for (int link = 0; link < LINKS; link++) begin
        logic [31:0] word;
        logic        word_ctl;
        word     = u_env.pcs_tx_data[0][32*link+:32];
        word_ctl = u_env.pcs_tx_ctl[0][link];
        if (!(word_ctl ? (word[7:0] == `GSF_K_IDLE &&
                          word[`GSF_IDLE_STATE_LSB+:`GSF_IDLE_STATE_W] == `GSF_TRAIN_RESET) :
              word == 32'd0))
          init_words_bad++;
      end
    end
  end

  function automatic logic init_cell_start(input int link);
    return u_env.pcs_tx_ctl[0][link] && (u_env.pcs_tx_data[0][32*link+:8] == `GSF_K_DATA ||
                                         u_env.pcs_tx_data[0][32*link+:8] == `GSF_K_CTRL);
  endfunction

  function automatic int init_fe_delta(input int link, input int index);
    return u_env.fe_count(u_env.fabric_port(0, link), index) - init_fe_base[link][index];
  endfunction

  // Every node and link counter of node 0 must read zero
  task automatic init_counters_zero(input int round);
    int value;
    for (int event_index = 0; event_index < `GSF_EV_COUNT; event_index++) begin
      u_env.read_counter(0, u_env.REG_NODE_CNT + 12'(4 * event_index), value);
      if (value != 0)
        u_env.fail($sformatf("round %0d: node event %0d counts %0d at INIT_DONE", round,
                             event_index, value));
    end
    for (int link = 0; link < LINKS; link++) begin
      for (int event_index = 0; event_index < `GSF_LEV_COUNT; event_index++) begin
        u_env.read_counter(0, u_env.REG_LINK_CNT + 12'(64 * link + 4 * event_index), value);
        if (value != 0)
          u_env.fail($sformatf("round %0d: link %0d event %0d counts %0d at INIT_DONE", round,
                               link, event_index, value));
      end
    end
  endtask

  // One-edge reset of node 0 and its restart by software
  task automatic init_reset_round(input int round, input int phase);
    logic   [31:0] status;
    longint        reset_cycle;
    int            polls;
    int            data_slots;

    data_slots = u_env.IBUF_CELLS - `GSF_CTRL_SLOTS;

    // Reset lands a given number of cycles after a cell starts on link 0
    do @(posedge clk); while (!init_cell_start(0));
    if (phase > 0) u_env.wait_cycles(phase);
    u_env.u_sb.mark_in_flight_lossy(0);
    u_env.reset_assert(0);
    @(posedge clk);
    u_env.reset_release(0);
    reset_cycle    = u_env.cycle;
    init_words_bad = 0;
    init_watch <= 1'b1;

    // First access by software, six cycles after the reset
    u_env.wait_cycles(5);
    u_env.apb_read(0, u_env.REG_STATUS, status);
    if (status[0])
      u_env.fail($sformatf("round %0d: STATUS.INIT_DONE reads 1 %0d cycles after the reset",
                           round, u_env.cycle - reset_cycle));

    // Initialization ends within its bound
    polls = 0;
    while (!status[0] && u_env.cycle - reset_cycle < u_env.INIT_CYCLES + 64 && !u_env.apb_dead)
    begin
      u_env.apb_read(0, u_env.REG_STATUS, status);
      polls++;
    end
    init_watch = 1'b0;
    if (!status[0]) u_env.fail($sformatf("round %0d: STATUS.INIT_DONE not set", round));
    if (init_words_bad != 0)
      u_env.fail($sformatf("round %0d: %0d link words other than idle in training state reset before INIT_DONE",
                           round, init_words_bad));
    u_env.apb_expect(0, u_env.REG_INT_STATUS, 32'h0000_8000, 32'h0000_8000);
    u_env.apb_expect(0, u_env.REG_IBUF_FREE, 32'(data_slots), 32'h0000_0FFF);
    u_env.apb_expect(0, u_env.REG_EBUF_FREE, 32'(data_slots), 32'h0000_0FFF);
    u_env.apb_expect(0, u_env.REG_EBUF_UNRESERVED, 32'(data_slots), 32'h0000_0FFF);
    init_counters_zero(round);
    $display("init: round %0d phase %0d: INIT_DONE read after %0d cycles and %0d polls", round,
             phase, u_env.cycle - reset_cycle, polls);

    // Fabric counts from here on must match the node's counters
    for (int link = 0; link < LINKS; link++) begin
      for (int index = 0; index < FC_COUNT; index++)
        init_fe_base[link][index] = u_env.fe_count(u_env.fabric_port(0, link), index);
    end

    u_env.node_program(0, '1);
    u_env.wait_links_up(0, '1, 20000);
    u_env.wait_resync_done(0, 60000);
    u_env.u_sb.mark_in_flight_lossy(0);
  endtask

  // A reset at each of the 16 phases of a cell, so the first edge after one
  // of them meets a pulse of every per-cell event of link 0
  task automatic test_reset_edge_phases();
    int value;
    u_env.bring_up_all();
    if (u_env.errors != 0) return;
    for (int round = 0; round < 16; round++) begin
      for (int index = 0; index < 12; index++)
        u_env.send(0, 0, random_range(0, CLASSES - 1), random_range(600, 3000));
      u_env.wait_cycles(random_range(300, 400));
      init_reset_round(round, round);
      if (u_env.apb_dead) break;
    end
    for (int index = 0; index < 20; index++)
      u_env.send(0, 0, random_range(0, CLASSES - 1), random_range(64, 3000));
    u_env.drain(400000);

    // Counters since the last reset against the fabric
    for (int link = 0; link < LINKS; link++) begin
      u_env.read_counter(0, u_env.REG_LINK_CNT + 12'(64 * link + 4 * `GSF_LEV_CELL_TX), value);
      if (value != init_fe_delta(link, FC_RX_CELL))
        u_env.fail($sformatf("link %0d CELL_TX %0d, fabric accepted %0d since the reset", link,
                             value, init_fe_delta(link, FC_RX_CELL)));
      u_env.read_counter(0, u_env.REG_LINK_CNT + 12'(64 * link + 4 * `GSF_LEV_CELL_RX), value);
      if (value != init_fe_delta(link, FC_TX_NEW))
        u_env.fail($sformatf("link %0d CELL_RX %0d, fabric sent %0d new cells since the reset",
                             link, value, init_fe_delta(link, FC_TX_NEW)));
      u_env.read_counter(0, u_env.REG_LINK_CNT + 12'(64 * link + 4 * `GSF_LEV_NO_SLOT), value);
      if (value != 0) u_env.fail($sformatf("link %0d NO_SLOT %0d", link, value));
    end
    u_env.read_counter(0, u_env.REG_NODE_CNT + 12'(4 * `GSF_EV_CTRL_DROP), value);
    if (value != 0) u_env.fail($sformatf("CTRL_DROP %0d", value));
    end_checks_lossy();
  endtask
