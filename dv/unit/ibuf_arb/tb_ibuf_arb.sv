// ============================================================================
// tb_ibuf_arb.sv
// Ingress buffer arbiter unit test
// ============================================================================
`include "gsf_defs.vh"

module tb_ibuf_arb #(
    parameter LINKS      = 4,
    parameter IBUF_CELLS = 1024,
    parameter NAME       = "ibuf_arb"
);

  localparam SW = `GSF_SLOT_W;
  localparam HW = `GSF_HALF_W;
  localparam DEADLINE = `GSF_TX_READ_DEADLINE;
  localparam WATCHDOG = 200000;
  localparam REGION = 256;

  // ----------------------------------------------------------------------------
  // Clock, reset and DUT
  // ----------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  logic                scrub_en;
  logic                seg_wr_valid;
  logic                seg_wr_ready;
  logic [      SW-1:0] seg_wr_slot;
  logic                seg_wr_half;
  logic [      HW-1:0] seg_wr_data;
  logic                pc_wr_valid;
  logic                pc_wr_ready;
  logic [      SW-1:0] pc_wr_slot;
  logic                pc_wr_half;
  logic [      HW-1:0] pc_wr_data;
  logic [   LINKS-1:0] tx_rd_valid;
  logic [LINKS*SW-1:0] tx_rd_slot;
  logic [   LINKS-1:0] tx_rd_half;
  logic [   LINKS-1:0] tx_rsp_valid;
  logic [   LINKS-1:0] tx_rsp_uncorr;
  logic [LINKS*HW-1:0] tx_rsp_data;
  logic                ecc_corr;
  logic                ecc_uncorr;

  gsf_ibuf_arb #(
      .LINKS     (LINKS),
      .IBUF_CELLS(IBUF_CELLS)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .scrub_en     (scrub_en),
      .seg_wr_valid (seg_wr_valid),
      .seg_wr_ready (seg_wr_ready),
      .seg_wr_slot  (seg_wr_slot),
      .seg_wr_half  (seg_wr_half),
      .seg_wr_data  (seg_wr_data),
      .pc_wr_valid  (pc_wr_valid),
      .pc_wr_ready  (pc_wr_ready),
      .pc_wr_slot   (pc_wr_slot),
      .pc_wr_half   (pc_wr_half),
      .pc_wr_data   (pc_wr_data),
      .tx_rd_valid  (tx_rd_valid),
      .tx_rd_slot   (tx_rd_slot),
      .tx_rd_half   (tx_rd_half),
      .tx_rsp_valid (tx_rsp_valid),
      .tx_rsp_uncorr(tx_rsp_uncorr),
      .tx_rsp_data  (tx_rsp_data),
      .ecc_corr     (ecc_corr),
      .ecc_uncorr   (ecc_uncorr)
  );

  // ----------------------------------------------------------------------------
  // Model
  // ----------------------------------------------------------------------------
  logic [HW-1:0] mem_l  [IBUF_CELLS];
  logic [HW-1:0] mem_r  [IBUF_CELLS];
  bit            known_l[IBUF_CELLS];
  bit            known_r[IBUF_CELLS];

  typedef struct {
    int slot;
    int half;
    int cyc;
    logic [HW-1:0] data;
    bit known;
  } rd_t;

  rd_t   pend[LINKS][$];
  int    cyc;
  int    errors;
  string first_error;
  int    reads_done;
  int    worst_latency;
  int    seg_stall_cycles;
  int    writes_done;
  int    corr_seen;
  int    uncorr_seen;

  function automatic void fail(input string msg);
    if (errors == 0) first_error = msg;
    errors++;
    $display("ERROR cycle %0d: %s", cyc, msg);
  endfunction

  function automatic logic [HW-1:0] random_half();
    logic [HW-1:0] d;
    for (int i = 0; i < HW; i += 32) d[i+:32] = $urandom;
    return d;
  endfunction

  // ----------------------------------------------------------------------------
  // Writers: segmenter and peer controller
  // ----------------------------------------------------------------------------
  int seg_left;
  int pc_left;
  int seg_base;
  int pc_base;

  task automatic writer_drive();
    if (!seg_wr_valid && seg_left > 0) begin
      seg_wr_valid = 1'b1;
      seg_wr_slot  = SW'(seg_base + $urandom % REGION);
      seg_wr_half  = $urandom % 2;
      seg_wr_data  = random_half();
    end
    if (!pc_wr_valid && pc_left > 0) begin
      pc_wr_valid = 1'b1;
      pc_wr_slot  = SW'(pc_base + $urandom % 32);
      pc_wr_half  = $urandom % 2;
      pc_wr_data  = random_half();
    end
  endtask

  // ----------------------------------------------------------------------------
  // Link reads
  // ----------------------------------------------------------------------------
  int rd_pct;
  int rd_base;
  int rd_span;
  bit next_half[LINKS];

  int req_prev1[LINKS];
  int req_prev2[LINKS];

  task automatic issue_read(input int link, input int slot, input int half);
    rd_t r;
    req_prev2[link] = req_prev1[link];
    req_prev1[link] = cyc + 1;
    tx_rd_valid[link] = 1'b1;
    tx_rd_slot[link*SW+:SW] = SW'(slot);
    tx_rd_half[link] = half[0];
    r.slot = slot;
    r.half = half;
    r.cyc = cyc + 1;
    r.data = half ? mem_r[slot] : mem_l[slot];
    r.known = half ? known_r[slot] : known_l[slot];
    pend[link].push_back(r);
  endtask

  task automatic reader_drive();
    for (int link = 0; link < LINKS; link++) begin
      if (pend[link].size() < 2 && ($urandom % 100) < rd_pct) begin
        issue_read(link, rd_base + $urandom % rd_span, next_half[link]);
        next_half[link] = !next_half[link];
      end
    end
  endtask

  // ----------------------------------------------------------------------------
  // Cycle
  // ----------------------------------------------------------------------------
  bit seg_taken;
  bit pc_taken;

  task automatic observe();
    seg_taken = seg_wr_valid && seg_wr_ready;
    pc_taken  = pc_wr_valid && pc_wr_ready;
    if (seg_wr_valid && !seg_wr_ready) seg_stall_cycles++;
    if (seg_taken) begin
      if (seg_wr_half) begin
        mem_r[seg_wr_slot]   = seg_wr_data;
        known_r[seg_wr_slot] = 1'b1;
      end else begin
        mem_l[seg_wr_slot]   = seg_wr_data;
        known_l[seg_wr_slot] = 1'b1;
      end
      seg_left--;
      writes_done++;
    end
    if (pc_taken) begin
      if (pc_wr_half) begin
        mem_r[pc_wr_slot]   = pc_wr_data;
        known_r[pc_wr_slot] = 1'b1;
      end else begin
        mem_l[pc_wr_slot]   = pc_wr_data;
        known_l[pc_wr_slot] = 1'b1;
      end
      pc_left--;
      writes_done++;
    end
    for (int link = 0; link < LINKS; link++) begin
      if (tx_rsp_valid[link]) begin
        if (pend[link].size() == 0) fail($sformatf("link %0d answer without a read", link));
        else begin
          rd_t r;
          int  lat;
          r   = pend[link].pop_front();
          lat = cyc - r.cyc;
          if (lat > worst_latency) worst_latency = lat;
          if (lat > DEADLINE) fail($sformatf("link %0d answered after %0d cycles", link, lat));
          if (r.known && !tx_rsp_uncorr[link] && tx_rsp_data[link*HW+:HW] != r.data)
            fail($sformatf("link %0d slot %0d half %0d data", link, r.slot, r.half));
          reads_done++;
        end
      end
    end
    if (ecc_corr) corr_seen++;
    if (ecc_uncorr) uncorr_seen++;
  endtask

  task automatic cycle();
    @(negedge clk);
    writer_drive();
    reader_drive();
    #1;
    cyc++;
    observe();
    @(posedge clk);
    #1;
    tx_rd_valid = '0;
    if (seg_taken) seg_wr_valid = 1'b0;
    if (pc_taken) pc_wr_valid = 1'b0;
    if (cyc > WATCHDOG) begin
      $display("TEST FAIL %s: watchdog at cycle %0d", NAME, cyc);
      $finish;
    end
  endtask

  task automatic quiet();
    int guard;
    rd_pct = 0;
    guard  = 0;
    while ((seg_left > 0 || pc_left > 0 || seg_wr_valid || pc_wr_valid) && guard < 50000) begin
      cycle();
      guard++;
    end
    if (guard >= 50000) fail("writers never finished");
    repeat (20) cycle();
    for (int link = 0; link < LINKS; link++) begin
      if (pend[link].size() != 0) fail($sformatf("link %0d reads left unanswered", link));
    end
  endtask

  // ----------------------------------------------------------------------------
  // Test sequence
  // ----------------------------------------------------------------------------
  initial begin
    void'($urandom(32'd777 + LINKS));
    errors = 0;
    cyc = 0;
    reads_done = 0;
    worst_latency = 0;
    seg_stall_cycles = 0;
    writes_done = 0;
    corr_seen = 0;
    uncorr_seen = 0;
    scrub_en = 1'b0;
    seg_wr_valid = 1'b0;
    pc_wr_valid = 1'b0;
    seg_wr_slot = '0;
    seg_wr_half = 1'b0;
    seg_wr_data = '0;
    pc_wr_slot = '0;
    pc_wr_half = 1'b0;
    pc_wr_data = '0;
    tx_rd_valid = '0;
    tx_rd_slot = '0;
    tx_rd_half = '0;
    rd_pct = 0;
    rd_base = 0;
    rd_span = REGION;
    seg_left = 0;
    pc_left = 0;
    for (int link = 0; link < LINKS; link++) begin
      next_half[link] = 1'b0;
      req_prev1[link] = -100;
      req_prev2[link] = -100;
    end
    for (int s = 0; s < IBUF_CELLS; s++) begin
      known_l[s] = 1'b0;
      known_r[s] = 1'b0;
    end

    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Writers wait through initialization
    seg_left = 1;
    seg_base = 0;
    for (int i = 0; i < IBUF_CELLS; i++) begin
      cycle();
      if (seg_taken && i < IBUF_CELLS - 2) fail("write taken during initialization");
    end
    quiet();
    scrub_en = 1'b1;

    // Fill the read region, both writers
    seg_base = 0;
    pc_base  = REGION;
    seg_left = 4 * REGION;
    pc_left  = 64;
    quiet();

    // Every link requests in the same cycle, then its second half
    for (int round = 0; round < 50; round++) begin
      @(negedge clk);
      for (int link = 0; link < LINKS; link++) issue_read(link, $urandom % REGION, 0);
      #1;
      cyc++;
      observe();
      @(posedge clk);
      #1;
      tx_rd_valid = '0;
      @(negedge clk);
      for (int link = 0; link < LINKS; link++) issue_read(link, $urandom % REGION, 1);
      #1;
      cyc++;
      observe();
      @(posedge clk);
      #1;
      tx_rd_valid = '0;
      repeat (12) cycle();
    end
    $display("%s: same-cycle bursts done, worst latency %0d", NAME, worst_latency);

    // Writers stalled behind continuous reads of another region
    seg_base = 2 * REGION;
    pc_base  = IBUF_CELLS - 32;
    seg_left = 2000;
    pc_left  = 300;
    rd_base  = 0;
    rd_span  = REGION;
    rd_pct   = 100;
    repeat (3000) cycle();
    rd_pct = 40;
    repeat (3000) cycle();
    quiet();
    if (seg_stall_cycles == 0) fail("writers were never stalled by reads");

    // Read back what the writers wrote
    rd_base = 2 * REGION;
    rd_pct  = 50;
    repeat (3000) cycle();
    quiet();

    // Reset during reads and writes: no answer survives it, writers wait for
    // the new initialization, and the buffer reads back what is written after
    rd_base  = 0;
    rd_pct   = 60;
    seg_base = 0;
    seg_left = 200;
    repeat (40) cycle();
    @(negedge clk);
    rst_n = 1'b0;
    tx_rd_valid = '0;
    seg_wr_valid = 1'b0;
    pc_wr_valid = 1'b0;
    repeat (3) @(negedge clk);
    for (int link = 0; link < LINKS; link++) begin
      pend[link].delete();
      req_prev1[link] = -100;
      req_prev2[link] = -100;
    end
    for (int s = 0; s < IBUF_CELLS; s++) begin
      known_l[s] = 1'b0;
      known_r[s] = 1'b0;
    end
    rd_pct   = 0;
    seg_left = 1;
    pc_left  = 1;
    writer_drive();
    rst_n = 1'b1;
    for (int i = 0; i < IBUF_CELLS - 2; i++) begin
      cycle();
      if (seg_taken || pc_taken) fail("write taken during initialization after reset");
    end
    seg_left = 4 * REGION;
    pc_left  = 64;
    pc_base  = REGION;
    quiet();
    rd_pct = 50;
    repeat (2000) cycle();
    quiet();

    // Reads of halves held for writing return the held words. Two writes
    // wait behind reads of their bank, then two links read them back.
    rd_pct = 0;
    for (int round = 0; round < 20; round++) begin
      int held_slot[2];
      held_slot[0] = REGION + $urandom % (REGION / 2);
      held_slot[1] = REGION + REGION / 2 + $urandom % (REGION / 2);
      for (int step = 0; step < 2; step++) begin
        @(negedge clk);
        issue_read(step, $urandom % REGION, round % 2);
        seg_wr_valid = 1'b1;
        seg_wr_slot  = SW'(held_slot[step]);
        seg_wr_half  = 1'(round % 2);
        seg_wr_data  = random_half();
        #1;
        cyc++;
        observe();
        if (!seg_taken) fail("write not taken with a holding register free");
        @(posedge clk);
        #1;
        tx_rd_valid  = '0;
        seg_wr_valid = 1'b0;
      end
      @(negedge clk);
      issue_read(2, held_slot[1], round % 2);
      issue_read(3, held_slot[0], round % 2);
      #1;
      cyc++;
      if (dut.seg_count_reg != 2'd2) fail("writes not held behind reads of their bank");
      observe();
      @(posedge clk);
      #1;
      tx_rd_valid = '0;
      repeat (12) cycle();
    end
    quiet();

    // Single-bit error corrected, double-bit error flagged
    scrub_en = 1'b0;
    repeat (5) cycle();
    dut.gen_bank[0].u_ram.u_core.u_copy0.u_model.flip_bit(5, 7);
    dut.gen_bank[1].u_ram.u_core.u_copy0.u_model.flip_bit(6, 1);
    dut.gen_bank[1].u_ram.u_core.u_copy0.u_model.flip_bit(6, 100);
    @(negedge clk);
    issue_read(0, 5, 0);
    #1;
    cyc++;
    observe();
    @(posedge clk);
    #1;
    tx_rd_valid = '0;
    @(negedge clk);
    issue_read(0, 6, 1);
    pend[0][1].known = 1'b0;
    #1;
    cyc++;
    observe();
    @(posedge clk);
    #1;
    tx_rd_valid = '0;
    begin
      bit saw_uncorr;
      saw_uncorr = 1'b0;
      repeat (10) begin
        @(negedge clk);
        #1;
        cyc++;
        if (tx_rsp_valid[0] && tx_rsp_uncorr[0]) saw_uncorr = 1'b1;
        observe();
        @(posedge clk);
        #1;
      end
      if (!saw_uncorr) fail("double-bit error not flagged on the answer");
    end
    if (corr_seen == 0 || uncorr_seen == 0) fail("ECC events missing");

    $display("%s: reads %0d writes %0d worst latency %0d writer stall cycles %0d", NAME,
             reads_done, writes_done, worst_latency, seg_stall_cycles);
    if (errors == 0) $display("TEST PASS %s", NAME);
    else $display("TEST FAIL %s: %0d errors, first: %s", NAME, errors, first_error);
    $finish;
  end

endmodule
