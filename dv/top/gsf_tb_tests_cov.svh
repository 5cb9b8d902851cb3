// ============================================================================
// gsf_tb_tests_cov.svh
// System tests for single-bit RAM errors and repairs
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
    `GSF_COV_FLIP_ALL(`GSF_COV_TOP.u_replay_ram.u_ram.u_core.u_copy0.u_model, 5, -1)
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

`undef GSF_COV_FLIP_ALL
`undef GSF_COV_TOP
