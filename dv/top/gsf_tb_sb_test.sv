// ============================================================================
// gsf_tb_sb_test.sv
// Reference model and scoreboard on hand-worked cases
// ============================================================================

module gsf_tb_sb_test;

  logic clk;
  int   failures;
  int   id            [24];
  int   errors_before;

  gsf_tb_sb #(
      .NODES        (2),
      .BUILD_NODES  (16),
      .BUILD_CLASSES(4),
      .MAX_PACKETS  (256),
      .HISTOGRAM    (64)
  ) u_sb (
      .clk(clk)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Node 0 has identifier 3 and node 1 identifier 8
  task automatic expect_errors(input int added, input string what);
    if (u_sb.errors - errors_before != added) begin
      failures++;
      $display("sb_test: %s gave %0d model errors, expected %0d", what,
               u_sb.errors - errors_before, added);
    end
    errors_before = u_sb.errors;
  endtask

  task automatic expect_fate(input int packet, input int fate, input string what);
    if (u_sb.packet_fate[packet] != fate) begin
      failures++;
      $display("sb_test: %s predicted fate %0d, expected %0d", what, u_sb.packet_fate[packet],
               fate);
    end
  endtask

  initial begin
    failures = 0;
    errors_before = 0;
    @(posedge clk);

    // Fates at the edges of the packet rules
    u_sb.create(0, 6'd8, 3'd0, 63, id[0]);
    expect_fate(id[0], u_sb.FATE_RUNT, "63 bytes");
    u_sb.create(0, 6'd8, 3'd0, 9217, id[1]);
    expect_fate(id[1], u_sb.FATE_GIANT, "9,217 bytes");
    u_sb.create(0, 6'd16, 3'd0, 100, id[2]);
    expect_fate(id[2], u_sb.FATE_DEST, "destination 16");
    u_sb.create(0, 6'd8, 3'd4, 100, id[3]);
    expect_fate(id[3], u_sb.FATE_DEST, "class 4");
    u_sb.create(0, 6'd9, 3'd0, 100, id[4]);
    expect_fate(id[4], u_sb.FATE_NO_PEER, "node without a port");
    u_sb.create(0, 6'd8, 3'd1, 64, id[5]);
    expect_fate(id[5], u_sb.FATE_DELIVER, "64 bytes");
    u_sb.create(0, 6'd8, 3'd1, 9216, id[6]);
    expect_fate(id[6], u_sb.FATE_DELIVER, "9,216 bytes");
    u_sb.create(0, 6'd16, 3'd1, 10, id[7]);
    expect_fate(id[7], u_sb.FATE_DEST, "destination outside the build before runt");
    for (int index = 0; index < 8; index++) u_sb.accepted(id[index]);
    if (u_sb.expect_runt[0] != 1 || u_sb.expect_giant[0] != 1 || u_sb.expect_dest[0] != 3 ||
        u_sb.expect_pkt_in[0] != 2) begin
      failures++;
      $display("sb_test: drop counts %0d %0d %0d %0d", u_sb.expect_runt[0], u_sb.expect_giant[0],
               u_sb.expect_dest[0], u_sb.expect_pkt_in[0]);
    end

    // In order on one flow
    u_sb.received(1, id[5], 64, 6'd3, 3'd1, 1'b1);
    u_sb.received(1, id[6], 9216, 6'd3, 3'd1, 1'b1);
    expect_errors(0, "in-order delivery");

    // A dropped packet must not come out
    u_sb.received(1, id[0], 63, 6'd3, 3'd0, 1'b1);
    expect_errors(1, "runt delivered");

    // Overtaking inside a flow, interleaving across flows
    u_sb.create(1, 6'd3, 3'd2, 200, id[8]);
    u_sb.create(1, 6'd3, 3'd2, 300, id[9]);
    u_sb.create(1, 6'd3, 3'd3, 400, id[10]);
    for (int index = 8; index < 11; index++) u_sb.accepted(id[index]);
    u_sb.received(0, id[10], 400, 6'd8, 3'd3, 1'b1);
    expect_errors(0, "other flow first");
    u_sb.received(0, id[9], 300, 6'd8, 3'd2, 1'b1);
    expect_errors(1, "overtaking");
    u_sb.received(0, id[8], 200, 6'd8, 3'd2, 1'b1);
    expect_errors(1, "late packet after overtaking");

    // Wrong fields, duplicates, bad contents
    u_sb.create(1, 6'd3, 3'd0, 500, id[11]);
    u_sb.accepted(id[11]);
    u_sb.received(0, id[11], 500, 6'd3, 3'd0, 1'b1);
    expect_errors(1, "wrong tid");
    u_sb.received(0, id[11], 501, 6'd8, 3'd0, 1'b1);
    expect_errors(1, "wrong length");
    u_sb.received(1, id[11], 500, 6'd8, 3'd0, 1'b1);
    expect_errors(1, "wrong node");
    u_sb.received(0, id[11], 500, 6'd8, 3'd1, 1'b1);
    expect_errors(1, "wrong tuser");
    u_sb.received(0, id[11], 500, 6'd8, 3'd0, 1'b0);
    expect_errors(1, "bad contents");
    u_sb.received(0, id[11], 500, 6'd8, 3'd0, 1'b1);
    expect_errors(0, "right packet");
    u_sb.received(0, id[11], 500, 6'd8, 3'd0, 1'b1);
    expect_errors(1, "duplicate");

    // Held flush: the packet in progress is sent whole, packets queued behind
    // it and while it is held go, a packet accepted later stays
    u_sb.create(1, 6'd3, 3'd1, 9216, id[15]);
    u_sb.create(1, 6'd3, 3'd1, 9216, id[16]);
    u_sb.create(1, 6'd3, 3'd1, 100, id[17]);
    for (int index = 15; index < 18; index++) u_sb.accepted(id[index]);
    repeat (20) u_sb.cell_sent(1, 0, 1);
    u_sb.flush_written(1, 0, 1);
    repeat (10) u_sb.cell_sent(1, 0, 1);
    u_sb.flush_accepted(1, 0, 1, u_sb.now);
    u_sb.create(1, 6'd3, 3'd1, 100, id[18]);
    u_sb.accepted(id[18]);
    repeat (300) @(posedge clk);
    repeat (135) u_sb.cell_sent(1, 0, 1);
    expect_fate(id[15], u_sb.FATE_DELIVER, "packet in progress at the flush");
    expect_fate(id[16], u_sb.FATE_FLUSHED, "packet queued at the flush");
    expect_fate(id[17], u_sb.FATE_FLUSHED, "second packet queued at the flush");
    expect_fate(id[18], u_sb.FATE_FLUSHED, "packet queued while the flush is held");
    u_sb.create(1, 6'd3, 3'd1, 100, id[19]);
    u_sb.accepted(id[19]);
    expect_fate(id[19], u_sb.FATE_DELIVER, "packet after the flush");
    expect_errors(0, "held flush");

    // Flush at a packet boundary takes effect at once
    repeat (2) u_sb.cell_sent(1, 0, 1);
    u_sb.create(1, 6'd3, 3'd1, 300, id[20]);
    u_sb.accepted(id[20]);
    repeat (20) @(posedge clk);
    u_sb.flush_written(1, 0, 1);
    repeat (5) @(posedge clk);
    u_sb.flush_accepted(1, 0, 1, u_sb.now);
    u_sb.create(1, 6'd3, 3'd1, 300, id[21]);
    u_sb.accepted(id[21]);
    expect_fate(id[20], u_sb.FATE_FLUSHED, "packet queued at a boundary flush");
    expect_fate(id[21], u_sb.FATE_DELIVER, "packet after a boundary flush");
    u_sb.received(0, id[15], 9216, 6'd8, 3'd1, 1'b1);
    u_sb.received(0, id[19], 100, 6'd8, 3'd1, 1'b1);
    u_sb.received(0, id[21], 300, 6'd8, 3'd1, 1'b1);
    expect_errors(0, "delivery around two flushes");
    u_sb.received(0, id[20], 300, 6'd8, 3'd1, 1'b1);
    expect_errors(1, "flushed packet delivered");

    // Packet accepted within the margin of the flush boundary
    u_sb.create(1, 6'd3, 3'd1, 9216, id[22]);
    u_sb.accepted(id[22]);
    repeat (170) u_sb.cell_sent(1, 0, 1);
    u_sb.flush_written(1, 0, 1);
    u_sb.flush_accepted(1, 0, 1, u_sb.now);
    u_sb.create(1, 6'd3, 3'd1, 100, id[23]);
    u_sb.accepted(id[23]);
    u_sb.cell_sent(1, 0, 1);
    expect_errors(1, "packet too close to the flush boundary");
    u_sb.received(0, id[22], 9216, 6'd8, 3'd1, 1'b1);
    expect_errors(0, "packet in progress at the second held flush");
    u_sb.mark_flow_lossy(1, 0, 1);

    // Lossy window: a skipped packet is allowed, a later one is not
    u_sb.create(0, 6'd3, 3'd0, 100, id[12]);
    u_sb.create(0, 6'd3, 3'd0, 100, id[13]);
    u_sb.accepted(id[12]);
    u_sb.accepted(id[13]);
    u_sb.mark_in_flight_lossy(0);
    u_sb.create(0, 6'd3, 3'd0, 100, id[14]);
    u_sb.accepted(id[14]);
    u_sb.received(0, id[13], 100, 6'd3, 3'd0, 1'b1);
    expect_errors(0, "loss inside the window");
    if (u_sb.outstanding() != 1) begin
      failures++;
      $display("sb_test: %0d packets outstanding, expected 1", u_sb.outstanding());
    end
    u_sb.final_check();
    expect_errors(1, "missing packet at the end");

    if (failures == 0) $display("TEST PASS tb_sb_selftest");
    else $display("TEST FAIL tb_sb_selftest: %0d cases disagree", failures);
    $finish;
  end

endmodule
