// ============================================================================
// gsf_tb_tests_cov.svh
// System tests for errors in every RAM source
// ============================================================================

// Errors go into node 0, whose RAM models are reached by name
`define GSF_COV_TOP u_env.g_node[0].u_dut.u_top

// Flips the given bits of every word of one RAM model
`define GSF_COV_FLIP_ALL(model, first_bit, second_bit) \
  for (int address = 0; address < $size(model.mem); address++) begin \
    model.flip_bit(address, first_bit); \
    if (second_bit >= 0) model.flip_bit(address, second_bit); \
  end

  localparam logic [11:0] COV_ECC_CORR_CNT = 12'h700;

  // ----------------------------------------------------------------------------
  // One RAM of every ECC source
  // ----------------------------------------------------------------------------
  // At idle, one bit of every word of one RAM per ECC source of node 0 is
  // flipped, and two bits of every word in copy 0 of the credit cursor RAM.
  // Reads correct or repair every word, so traffic runs as it would without
  // the errors, and no packet is lost.
  task automatic test_sec_every_ram();
    u_env.bring_up_all();
    if (u_env.errors != 0) return;

    @(negedge clk);
    `GSF_COV_FLIP_ALL(`GSF_COV_TOP.u_voq_mgr.u_free.u_ram.u_core.u_copy0.u_model, 2, -1)
    `GSF_COV_FLIP_ALL(`GSF_COV_TOP.u_credit_tbl.u_cnt_ram.u_core.u_copy0.u_model, 3, -1)
    `GSF_COV_FLIP_ALL(`GSF_COV_TOP.u_credit_tbl.u_cur_ram.u_core.u_copy0.u_model, 1, 4)
    `GSF_COV_FLIP_ALL(`GSF_COV_TOP.u_ibuf_arb.gen_bank[0].u_ram.u_core.u_copy0.u_model, 9, -1)
    `GSF_COV_FLIP_ALL(`GSF_COV_TOP.u_links.u_replay_ram.u_ram.u_core.u_copy0.u_model, 5, -1)
    `GSF_COV_FLIP_ALL(`GSF_COV_TOP.u_ebuf_arb.g_bank[0].u_half_ram.u_core.u_copy0.u_model, 7, -1)
    `GSF_COV_FLIP_ALL(`GSF_COV_TOP.u_reseq.u_flow_ram.u_core.u_copy0.u_model, 0, -1)
    `GSF_COV_FLIP_ALL(`GSF_COV_TOP.u_reasm.u_upd.u_state_ram.u_core.u_copy0.u_model, 6, -1)
    `GSF_COV_FLIP_ALL(`GSF_COV_TOP.u_egr_sched.u_grant_ram.u_core.u_copy0.u_model, 8, -1)
    $display("sec: one RAM per ECC source of node 0 hit in every word");

    // The cell buffers and the replay RAM are written before they are read,
    // so only a scrub read finds their flipped words. Scrubbing is turned on
    // with the enable bit kept set, which starts no resync.
    u_env.apb_write(0, u_env.REG_CTRL, 32'h3);

    random_traffic(packet_count(12), 64, 3000, 1'b1);
    u_env.drain(400000);
    ded_traffic_again();
    ded_end_checks(1'b1);

    // Every source corrected, only the cursor RAM repaired
    for (int source = 0; source < `GSF_ECC_COUNT; source++)
    ded_expect_counter(0, COV_ECC_CORR_CNT + 12'(4 * source), $sformatf(
                       "ECC_CORR source %0d", source), 1, 32'h7FFF_FFFF);
    ded_expect_ecc(0, '0, ded_source(`GSF_ECC_CREDIT));
    ded_expect_interrupts(0, 32'(1) << DED_INT_ECC_REPAIR);
  endtask

  // ----------------------------------------------------------------------------
  // Plain state words used as read
  // ----------------------------------------------------------------------------
  // Two check bits of every word are flipped at idle, so the word is
  // uncorrectable while its data bits still hold what was written. Used as
  // read, it changes nothing, and every packet must be delivered.
  task automatic test_ded_voq_state();
    u_env.bring_up_all();
    if (u_env.errors != 0) return;

    @(negedge clk);
    `GSF_COV_FLIP_ALL(`GSF_COV_TOP.u_voq_mgr.u_thr.u_core.u_copy0.u_model,
                      $bits(`GSF_COV_TOP.u_voq_mgr.u_thr.u_core.u_copy0.u_model.mem[0]) - 2,
                      $bits(`GSF_COV_TOP.u_voq_mgr.u_thr.u_core.u_copy0.u_model.mem[0]) - 3)
    $display("ded: check bits of every VOQ threshold word of node 0 hit");

    random_traffic(packet_count(12), 64, 3000, 1'b1);
    u_env.drain(400000);
    ded_traffic_again();
    ded_end_checks(1'b1);
    ded_expect_ecc(0, ded_source(`GSF_ECC_VOQ), '0);
    ded_expect_interrupts(0, 32'(1) << DED_INT_ECC_UNCORR);
  endtask

  task automatic test_ded_credit_counts();
    u_env.bring_up_all();
    if (u_env.errors != 0) return;

    @(negedge clk);
    `GSF_COV_FLIP_ALL(`GSF_COV_TOP.u_credit_tbl.u_cnt_ram.u_core.u_copy0.u_model,
                      $bits(`GSF_COV_TOP.u_credit_tbl.u_cnt_ram.u_core.u_copy0.u_model.mem[0]) - 2,
                      $bits(`GSF_COV_TOP.u_credit_tbl.u_cnt_ram.u_core.u_copy0.u_model.mem[0]) - 3)
    $display("ded: check bits of every credit count word of node 0 hit");

    random_traffic(packet_count(12), 64, 3000, 1'b1);
    u_env.drain(400000);
    ded_traffic_again();
    ded_end_checks(1'b1);
    ded_expect_ecc(0, ded_source(`GSF_ECC_CREDIT), '0);
    ded_expect_interrupts(0, 32'(1) << DED_INT_ECC_UNCORR);
  endtask

  // ----------------------------------------------------------------------------
  // Replay RAM entry
  // ----------------------------------------------------------------------------
  // The third replay entry written after start-up gets two flipped data bits.
  // With no link error the entry is read only to release it, so its ingress
  // slot leaks, CELL_LOST stays at zero and the packet is still delivered.
  task automatic test_ded_replay_entry();
    int    dest;
    int    writes;
    int    address;
    int    data_slots;
    string report;
    string expected;
    dest = NODES > 1 ? 1 : 0;
    data_slots = u_env.IBUF_CELLS - `GSF_CTRL_SLOTS;
    u_env.bring_up_all();
    if (u_env.errors != 0) return;
    u_env.send(0, dest, 1, 2000);

    writes = 0;
    address = -1;
    while (address < 0) begin
      @(negedge clk);
      if (`GSF_COV_TOP.u_links.u_replay_ram.u_ram.u_core.u_copy0.u_model.en &&
          `GSF_COV_TOP.u_links.u_replay_ram.u_ram.u_core.u_copy0.u_model.we) begin
        writes++;
        if (writes == 3)
          address = int'(`GSF_COV_TOP.u_links.u_replay_ram.u_ram.u_core.u_copy0.u_model.addr);
      end
    end
    @(negedge clk);
    `GSF_COV_TOP.u_links.u_replay_ram.u_ram.u_core.u_copy0.u_model.flip_bit(address, 2);
    `GSF_COV_TOP.u_links.u_replay_ram.u_ram.u_core.u_copy0.u_model.flip_bit(address, 7);
    $display("ded: replay entry %0d of node 0 hit", address);

    u_env.drain(200000);
    ded_traffic_again();

    // Node 0 is short of exactly the one slot the entry held
    u_env.u_sb.final_check();
    u_env.check_fabric();
    for (int node = 0; node < NODES; node++) begin
      u_env.check_node_counters(node, 1'b1);
      u_env.check_losses(node);
      if (node != 0) begin
        u_env.check_idle_space(node);
        u_env.check_clean_interrupts(node);
      end
    end
    u_env.apb_expect(0, u_env.REG_IBUF_FREE, 32'(data_slots - 1), 32'h0000_0FFF);
    u_env.apb_expect(0, u_env.REG_EBUF_FREE, 32'(data_slots), 32'h0000_0FFF);
    u_env.apb_expect(0, u_env.REG_EBUF_UNRESERVED, 32'(data_slots), 32'h0000_0FFF);
    report = `GSF_COV_TOP.u_gsf_top_slots_chk.idle_report(0);
    expected = $sformatf(" ingress link holds 1; ingress free %0d and control %0d of %0d and %0d;",
                         data_slots - 1, `GSF_CTRL_SLOTS, data_slots, `GSF_CTRL_SLOTS);
    if (report != expected)
      u_env.fail($sformatf("node 0 slot accounting at idle:%0s, expected%0s", report, expected));

    ded_expect_discards(0, 0, 0);
    ded_expect_ecc(0, ded_source(`GSF_ECC_REPLAY), '0);
    ded_expect_interrupts(0, 32'(1) << DED_INT_ECC_UNCORR);
  endtask

`undef GSF_COV_FLIP_ALL
`undef GSF_COV_TOP
