// ============================================================================
// gsf_tb_tests_rx.svh
// System tests of the link receivers
// ============================================================================

  localparam logic [11:0] RX_REG_REFRESH_TIME = 12'h0C4;
  localparam logic [11:0] RX_REG_RESYNC_TIMER = 12'h0CC;
  localparam logic [11:0] RX_REG_CTRL_GAP = 12'h0D0;

  // ----------------------------------------------------------------------------
  // Control cell burst into one node
  // ----------------------------------------------------------------------------
  // Every peer sends each entry in a cell of its own, and short packets move
  // the demand of their VOQ at every packet. Node 0 also refreshes its grants
  // every 64 cycles, which keeps its egress scheduler busy, so its peer
  // controller takes the request cells more slowly than they arrive.
  task automatic test_ctrl_burst();
    int ctrl_rx;
    int ctrl_drop;
    int shed_total;
    u_env.bring_up_all();
    if (u_env.errors != 0) return;
    for (int node = 0; node < NODES; node++) begin
      if (node != 0) u_env.apb_write(node, RX_REG_CTRL_GAP, 32'd0);
      u_env.apb_write(node, RX_REG_REFRESH_TIME, 32'd64);
      u_env.apb_write(node, RX_REG_RESYNC_TIMER, 32'd64);
    end

    // Short packets of every class into node 0, then mixed sizes
    for (int index = 0; index < packet_count(120); index++) begin
      for (int node = 1; node < NODES; node++) u_env.send(node, 0, index % CLASSES, 64);
    end
    for (int index = 0; index < packet_count(120) / 4; index++) begin
      for (int node = 0; node < NODES; node++)
        u_env.send(node, 0, index % CLASSES, random_range(64, 1518));
    end
    u_env.drain(200000);

    // Shed cells are counted, and a sequence is never lost
    shed_total = 0;
    for (int node = 0; node < NODES; node++) begin
      u_env.read_counter(node, u_env.REG_NODE_CNT + 12'(4 * `GSF_EV_CTRL_RX), ctrl_rx);
      u_env.read_counter(node, u_env.REG_NODE_CNT + 12'(4 * `GSF_EV_CTRL_DROP), ctrl_drop);
      $display("tb_top ctrl_burst: node %0d CTRL_RX %0d CTRL_DROP %0d", node, ctrl_rx, ctrl_drop);
      if (ctrl_drop > ctrl_rx)
        u_env.fail($sformatf("node %0d CTRL_DROP %0d above CTRL_RX %0d", node, ctrl_drop, ctrl_rx));
      shed_total += ctrl_drop;
    end
    if (shed_total == 0) u_env.fail("no control cell found its queue full");
    end_checks(1'b1);
  endtask
