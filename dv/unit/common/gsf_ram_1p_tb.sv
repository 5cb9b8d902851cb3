// ============================================================================
// gsf_ram_1p_tb.sv
// Testbench for gsf_ram_1p and gsf_ram_mirror_1p
// ============================================================================

// Every wrapper sees the same stimulus. Errors are injected through the
// models' flip_bit task, in copy 0 of each and in copy 1 of the mirror.
// The wrappers with a read register must answer as the plain single copy
// did one cycle before, and the one with the late write-back as it does.
module gsf_ram_1p_tb;

  localparam DEPTH = 64;
  localparam DATA_W = 40;
  localparam ADDR_W = $clog2(DEPTH);
  localparam CODE_W = `GSF_ECC_W(DATA_W);
  localparam RANDOM_CYCLES = 20000;
  localparam WATCHDOG_CYCLES = 100000;

  reg               clk;
  reg               rst_n;
  reg               req;
  reg               we;
  reg  [ADDR_W-1:0] addr;
  reg  [DATA_W-1:0] wdata;
  reg               scrub_en;

  wire              s_rvalid;
  wire [DATA_W-1:0] s_rdata;
  wire              s_rd_err_corr;
  wire              s_rd_err_uncorr;
  wire              s_err_corr;
  wire              s_err_uncorr;

  wire              r_rvalid;
  wire [DATA_W-1:0] r_rdata;
  wire              r_rd_err_corr;
  wire              r_rd_err_uncorr;
  wire              r_err_corr;
  wire              r_err_uncorr;

  wire              c_rvalid;
  wire [DATA_W-1:0] c_rdata;
  wire              c_rd_err_corr;
  wire              c_rd_err_uncorr;
  wire              c_err_corr;
  wire              c_err_uncorr;

  wire              l_rvalid;
  wire [DATA_W-1:0] l_rdata;
  wire              l_rd_err_corr;
  wire              l_rd_err_uncorr;
  wire              l_err_corr;
  wire              l_err_uncorr;

  wire              m_rvalid;
  wire [DATA_W-1:0] m_rdata;
  wire              m_rd_err_corr;
  wire              m_rd_err_uncorr;
  wire              m_err_corr;
  wire              m_err_uncorr;
  wire              m_err_repair;

  // ----------------------------------------------------------------------------
  // Devices under test
  // ----------------------------------------------------------------------------
  gsf_ram_1p #(
      .DEPTH (DEPTH),
      .DATA_W(DATA_W)
  ) u_single (
      .clk          (clk),
      .rst_n        (rst_n),
      .req          (req),
      .we           (we),
      .addr         (addr),
      .wdata        (wdata),
      .rvalid       (s_rvalid),
      .rdata        (s_rdata),
      .rd_err_corr  (s_rd_err_corr),
      .rd_err_uncorr(s_rd_err_uncorr),
      .scrub_en     (scrub_en),
      .err_corr     (s_err_corr),
      .err_uncorr   (s_err_uncorr)
  );

  gsf_ram_1p #(
      .DEPTH   (DEPTH),
      .DATA_W  (DATA_W),
      .READ_REG(1)
  ) u_registered (
      .clk          (clk),
      .rst_n        (rst_n),
      .req          (req),
      .we           (we),
      .addr         (addr),
      .wdata        (wdata),
      .rvalid       (r_rvalid),
      .rdata        (r_rdata),
      .rd_err_corr  (r_rd_err_corr),
      .rd_err_uncorr(r_rd_err_uncorr),
      .scrub_en     (scrub_en),
      .err_corr     (r_err_corr),
      .err_uncorr   (r_err_uncorr)
  );

  gsf_ram_1p #(
      .DEPTH    (DEPTH),
      .DATA_W   (DATA_W),
      .READ_REG (1),
      .READ_CODE(1)
  ) u_code (
      .clk          (clk),
      .rst_n        (rst_n),
      .req          (req),
      .we           (we),
      .addr         (addr),
      .wdata        (wdata),
      .rvalid       (c_rvalid),
      .rdata        (c_rdata),
      .rd_err_corr  (c_rd_err_corr),
      .rd_err_uncorr(c_rd_err_uncorr),
      .scrub_en     (scrub_en),
      .err_corr     (c_err_corr),
      .err_uncorr   (c_err_uncorr)
  );

  gsf_ram_1p #(
      .DEPTH    (DEPTH),
      .DATA_W   (DATA_W),
      .READ_CODE(1)
  ) u_late (
      .clk          (clk),
      .rst_n        (rst_n),
      .req          (req),
      .we           (we),
      .addr         (addr),
      .wdata        (wdata),
      .rvalid       (l_rvalid),
      .rdata        (l_rdata),
      .rd_err_corr  (l_rd_err_corr),
      .rd_err_uncorr(l_rd_err_uncorr),
      .scrub_en     (scrub_en),
      .err_corr     (l_err_corr),
      .err_uncorr   (l_err_uncorr)
  );

  gsf_ram_mirror_1p #(
      .DEPTH (DEPTH),
      .DATA_W(DATA_W)
  ) u_mirror (
      .clk          (clk),
      .rst_n        (rst_n),
      .req          (req),
      .we           (we),
      .addr         (addr),
      .wdata        (wdata),
      .rvalid       (m_rvalid),
      .rdata        (m_rdata),
      .rd_err_corr  (m_rd_err_corr),
      .rd_err_uncorr(m_rd_err_uncorr),
      .scrub_en     (scrub_en),
      .err_corr     (m_err_corr),
      .err_uncorr   (m_err_uncorr),
      .err_repair   (m_err_repair)
  );

  // ----------------------------------------------------------------------------
  // Clock, watchdog and error pulse counters
  // ----------------------------------------------------------------------------
  initial clk = 1'b0;
  always #5 clk = ~clk;

  integer cycle;
  integer failures;
  integer s_corr_count;
  integer s_uncorr_count;
  integer r_corr_count;
  integer r_uncorr_count;
  integer c_corr_count;
  integer c_uncorr_count;
  integer l_corr_count;
  integer l_uncorr_count;
  integer m_corr_count;
  integer m_uncorr_count;
  integer m_repair_count;

  initial begin
    cycle = 0;
    s_corr_count = 0;
    s_uncorr_count = 0;
    r_corr_count = 0;
    r_uncorr_count = 0;
    c_corr_count = 0;
    c_uncorr_count = 0;
    l_corr_count = 0;
    l_uncorr_count = 0;
    m_corr_count = 0;
    m_uncorr_count = 0;
    m_repair_count = 0;
  end

  always @(posedge clk) begin
    cycle = cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST FAIL gsf_ram_1p_tb: watchdog after %0d cycles", cycle);
      $finish;
    end
    if (rst_n) begin
      s_corr_count   = s_corr_count + s_err_corr;
      s_uncorr_count = s_uncorr_count + s_err_uncorr;
      r_corr_count   = r_corr_count + r_err_corr;
      r_uncorr_count = r_uncorr_count + r_err_uncorr;
      c_corr_count   = c_corr_count + c_err_corr;
      c_uncorr_count = c_uncorr_count + c_err_uncorr;
      l_corr_count   = l_corr_count + l_err_corr;
      l_uncorr_count = l_uncorr_count + l_err_uncorr;
      m_corr_count   = m_corr_count + m_err_corr;
      m_uncorr_count = m_uncorr_count + m_err_uncorr;
      m_repair_count = m_repair_count + m_err_repair;
    end
  end

  // ----------------------------------------------------------------------------
  // Scoreboard and helpers
  // ----------------------------------------------------------------------------
  reg [DATA_W-1:0] model[0:DEPTH-1];

  task fail;
    input [8*80-1:0] message;
    begin
      failures = failures + 1;
      if (failures <= 10) begin
        $display("ERROR cycle %0d: %0s", cycle, message);
      end
    end
  endtask

  task idle;
    begin
      @(negedge clk);
      req   = 1'b0;
      we    = 1'b0;
      addr  = {ADDR_W{1'b0}};
      wdata = {DATA_W{1'b0}};
    end
  endtask

  task write_word;
    input [ADDR_W-1:0] address;
    input [DATA_W-1:0] value;
    begin
      @(negedge clk);
      req   = 1'b1;
      we    = 1'b1;
      addr  = address;
      wdata = value;
      model[address] = value;
    end
  endtask

  // Issue a read and check its result in the next cycle, which is left idle
  // unless the caller drives something else after the return.
  task read_check;
    input [ADDR_W-1:0] address;
    input expect_s_corr;
    input expect_s_uncorr;
    input expect_m_corr;
    input expect_m_uncorr;
    begin
      @(negedge clk);
      req  = 1'b1;
      we   = 1'b0;
      addr = address;
      idle;
      if (!s_rvalid || !m_rvalid) fail("rvalid missing");
      if (!expect_s_uncorr && s_rdata !== model[address]) fail("single copy read data");
      if (!expect_m_uncorr && m_rdata !== model[address]) fail("mirror read data");
      if (s_rd_err_corr !== expect_s_corr) fail("single copy rd_err_corr");
      if (s_rd_err_uncorr !== expect_s_uncorr) fail("single copy rd_err_uncorr");
      if (m_rd_err_corr !== expect_m_corr) fail("mirror rd_err_corr");
      if (m_rd_err_uncorr !== expect_m_uncorr) fail("mirror rd_err_uncorr");
    end
  endtask

  function [DATA_W-1:0] random_data;
    input integer unused;
    reg [63:0] bits;
    begin
      bits = {$urandom, $urandom};
      random_data = bits[DATA_W-1:0];
    end
  endfunction

  // ----------------------------------------------------------------------------
  // Read register against the plain single copy
  // ----------------------------------------------------------------------------
  // The correction flag is compared only while no write-back can have been
  // dropped, because the registered wrappers drop one that a newer read
  // replaces and then flag the word again. The code register wrapper scrubs
  // at a third of the rate, so it keeps such a word longer.
  reg              compare_corr;
  reg              compare_code_corr;
  reg              s_rvalid_seen;
  reg [DATA_W-1:0] s_rdata_seen;
  reg              s_corr_seen;
  reg              s_uncorr_seen;

  initial compare_corr = 1'b1;
  initial compare_code_corr = 1'b1;

  always @(posedge clk) begin
    s_rvalid_seen <= rst_n && s_rvalid;
    s_rdata_seen  <= s_rdata;
    s_corr_seen   <= s_rd_err_corr;
    s_uncorr_seen <= s_rd_err_uncorr;
  end

  always @(negedge clk) begin
    if (rst_n && cycle > 2) begin
      if (r_rvalid !== s_rvalid_seen) fail("registered rvalid");
      if (r_rvalid && r_rdata !== s_rdata_seen) fail("registered read data");
      if (r_rvalid && r_rd_err_uncorr !== s_uncorr_seen) fail("registered rd_err_uncorr");
      if (r_rvalid && compare_corr && r_rd_err_corr !== s_corr_seen) fail("registered rd_err_corr");
      if (c_rvalid !== s_rvalid_seen) fail("code register rvalid");
      if (c_rvalid && c_rdata !== s_rdata_seen) fail("code register read data");
      if (c_rvalid && c_rd_err_uncorr !== s_uncorr_seen) fail("code register rd_err_uncorr");
      if (c_rvalid && compare_corr && compare_code_corr && c_rd_err_corr !== s_corr_seen)
        fail("code register rd_err_corr");
      if (l_rvalid !== s_rvalid) fail("late write-back rvalid");
      if (l_rvalid && l_rdata !== s_rdata) fail("late write-back read data");
      if (l_rvalid && l_rd_err_uncorr !== s_rd_err_uncorr) fail("late write-back rd_err_uncorr");
      if (l_rvalid && compare_corr && compare_code_corr && l_rd_err_corr !== s_rd_err_corr)
        fail("late write-back rd_err_corr");
    end
  end

  // ----------------------------------------------------------------------------
  // Random traffic
  // ----------------------------------------------------------------------------
  integer index;
  integer choice;
  reg pending_read;
  reg [ADDR_W-1:0] pending_addr;

  // With inject set, a single bit is flipped now and then in a word that
  // holds no flip yet, so every word keeps at most one flip per copy until
  // the port rewrites it. Reads must then return correct data, flagged or
  // not, which also catches a stale write-back.
  reg [DEPTH-1:0] flipped;
  integer inject_addr;

  task random_traffic;
    input integer cycles;
    input inject;
    begin
      pending_read = 1'b0;
      flipped = {DEPTH{1'b0}};
      for (index = 0; index < cycles; index = index + 1) begin
        @(negedge clk);
        if (pending_read) begin
          if (!s_rvalid || !m_rvalid) fail("rvalid missing in traffic");
          if (s_rdata !== model[pending_addr]) fail("single copy data in traffic");
          if (m_rdata !== model[pending_addr]) fail("mirror data in traffic");
          if (s_rd_err_uncorr || m_rd_err_uncorr) fail("uncorrectable flag in traffic");
          if (!inject && (s_rd_err_corr || m_rd_err_corr)) fail("error flag in traffic");
        end else if (s_rvalid || m_rvalid) begin
          fail("rvalid without read");
        end
        if (index % 500 == 0) begin
          scrub_en = ($urandom % 2) != 0;
        end
        choice       = $urandom % 10;
        pending_read = 1'b0;
        req          = choice < 7;
        we           = choice < 3;
        addr         = $urandom;
        wdata        = random_data(0);
        if (req && we) begin
          model[addr]   = wdata;
          flipped[addr] = 1'b0;
        end
        inject_addr = $urandom % DEPTH;
        if (inject && (index % 20 == 0) && !flipped[inject_addr] &&
            !(req && we && addr == inject_addr)) begin
          flipped[inject_addr] = 1'b1;
          choice = $urandom % CODE_W;
          u_single.u_core.u_copy0.u_model.flip_bit(inject_addr, choice);
          u_registered.u_core.u_copy0.u_model.flip_bit(inject_addr, choice);
          u_code.u_core.u_copy0.u_model.flip_bit(inject_addr, choice);
          u_late.u_core.u_copy0.u_model.flip_bit(inject_addr, choice);
          u_mirror.u_core.u_copy0.u_model.flip_bit(inject_addr, $urandom % CODE_W);
          u_mirror.u_core.gen_mirror.u_copy1.u_model.flip_bit(inject_addr, $urandom % CODE_W);
        end
        if (req && !we) begin
          pending_read = 1'b1;
          pending_addr = addr;
        end
      end
      idle;
      if (pending_read && s_rdata !== model[pending_addr]) fail("last traffic read");
    end
  endtask

  // ----------------------------------------------------------------------------
  // Sequence
  // ----------------------------------------------------------------------------
  integer base_s_corr;
  integer base_m_corr;
  integer base_s_uncorr;
  integer base_m_uncorr;
  integer base_m_repair;
  integer base_r_corr;
  integer base_c_corr;
  integer base_c_uncorr;
  integer base_l_corr;
  integer base_l_uncorr;
  reg [ADDR_W-1:0] target;
  reg [DATA_W-1:0] newer;

  initial begin
    failures = 0;
    rst_n    = 1'b0;
    req      = 1'b0;
    we       = 1'b0;
    addr     = {ADDR_W{1'b0}};
    wdata    = {DATA_W{1'b0}};
    scrub_en = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Fill every word
    for (index = 0; index < DEPTH; index = index + 1) begin
      write_word(index[ADDR_W-1:0], random_data(0));
    end
    idle;
    if (s_corr_count + s_uncorr_count + m_corr_count + m_uncorr_count + m_repair_count != 0)
      fail("error pulse during fill");

    // Random traffic with scrub toggling
    random_traffic(RANDOM_CYCLES, 1'b0);
    if (s_corr_count + s_uncorr_count + m_corr_count + m_uncorr_count + m_repair_count != 0)
      fail("error pulse during clean traffic");

    // Single-bit error, corrected on read and written back
    scrub_en = 1'b0;
    target   = 5;
    u_single.u_core.u_copy0.u_model.flip_bit({26'd0, target}, 3);
    u_registered.u_core.u_copy0.u_model.flip_bit({26'd0, target}, 3);
    u_code.u_core.u_copy0.u_model.flip_bit({26'd0, target}, 3);
    u_late.u_core.u_copy0.u_model.flip_bit({26'd0, target}, 3);
    u_mirror.u_core.u_copy0.u_model.flip_bit({26'd0, target}, DATA_W + 2);
    base_s_corr = s_corr_count;
    base_m_corr = m_corr_count;
    base_r_corr = r_corr_count;
    base_c_corr = c_corr_count;
    base_l_corr = l_corr_count;
    read_check(target, 1, 0, 1, 0);
    repeat (3) idle;
    if (s_corr_count != base_s_corr + 1) fail("single copy err_corr count");
    if (r_corr_count != base_r_corr + 1) fail("registered err_corr count");
    if (c_corr_count != base_c_corr + 1) fail("code register err_corr count");
    if (l_corr_count != base_l_corr + 1) fail("late write-back err_corr count");
    if (m_corr_count != base_m_corr + 1) fail("mirror err_corr count");
    read_check(target, 0, 0, 0, 0);

    // Single-bit error found and fixed by the scrub
    target = 17;
    u_single.u_core.u_copy0.u_model.flip_bit({26'd0, target}, CODE_W - 1);
    u_registered.u_core.u_copy0.u_model.flip_bit({26'd0, target}, CODE_W - 1);
    u_code.u_core.u_copy0.u_model.flip_bit({26'd0, target}, CODE_W - 1);
    u_late.u_core.u_copy0.u_model.flip_bit({26'd0, target}, CODE_W - 1);
    u_mirror.u_core.gen_mirror.u_copy1.u_model.flip_bit({26'd0, target}, 0);
    base_s_corr = s_corr_count;
    base_m_corr = m_corr_count;
    base_c_corr = c_corr_count;
    base_l_corr = l_corr_count;
    scrub_en = 1'b1;
    repeat (DEPTH + 8) idle;
    scrub_en = 1'b0;
    idle;
    if (s_corr_count != base_s_corr + 1) fail("single copy scrub err_corr count");
    if (m_corr_count != base_m_corr + 1) fail("mirror scrub err_corr count");

    // Two more passes complete the code register wrapper's walk, and the
    // write-backs leave every count at one find
    scrub_en = 1'b1;
    repeat (2 * DEPTH + 8) idle;
    scrub_en = 1'b0;
    idle;
    if (s_corr_count != base_s_corr + 1) fail("single copy scrub write-back");
    if (m_corr_count != base_m_corr + 1) fail("mirror scrub write-back");
    if (c_corr_count != base_c_corr + 1) fail("code register scrub err_corr count");
    if (l_corr_count != base_l_corr + 1) fail("late write-back scrub err_corr count");
    read_check(target, 0, 0, 0, 0);

    // Double-bit error in copy 0: flagged by one copy, repaired by the mirror
    target = 33;
    u_single.u_core.u_copy0.u_model.flip_bit({26'd0, target}, 1);
    u_registered.u_core.u_copy0.u_model.flip_bit({26'd0, target}, 1);
    u_code.u_core.u_copy0.u_model.flip_bit({26'd0, target}, 1);
    u_late.u_core.u_copy0.u_model.flip_bit({26'd0, target}, 1);
    u_single.u_core.u_copy0.u_model.flip_bit({26'd0, target}, 30);
    u_registered.u_core.u_copy0.u_model.flip_bit({26'd0, target}, 30);
    u_code.u_core.u_copy0.u_model.flip_bit({26'd0, target}, 30);
    u_late.u_core.u_copy0.u_model.flip_bit({26'd0, target}, 30);
    u_mirror.u_core.u_copy0.u_model.flip_bit({26'd0, target}, 1);
    u_mirror.u_core.u_copy0.u_model.flip_bit({26'd0, target}, 30);
    base_s_uncorr = s_uncorr_count;
    base_c_uncorr = c_uncorr_count;
    base_l_uncorr = l_uncorr_count;
    base_m_uncorr = m_uncorr_count;
    base_m_repair = m_repair_count;
    read_check(target, 0, 1, 1, 0);
    repeat (3) idle;
    if (s_uncorr_count != base_s_uncorr + 1) fail("single copy err_uncorr count");
    if (c_uncorr_count != base_c_uncorr + 1) fail("code register err_uncorr count");
    if (l_uncorr_count != base_l_uncorr + 1) fail("late write-back err_uncorr count");
    if (m_uncorr_count != base_m_uncorr) fail("mirror err_uncorr on one-copy error");
    if (m_repair_count != base_m_repair + 1) fail("mirror err_repair count");
    read_check(target, 0, 1, 0, 0);
    write_word(target, random_data(0));
    read_check(target, 0, 0, 0, 0);

    // Double-bit error in copy 1 found by the scrub and repaired
    target = 40;
    u_mirror.u_core.gen_mirror.u_copy1.u_model.flip_bit({26'd0, target}, 7);
    u_mirror.u_core.gen_mirror.u_copy1.u_model.flip_bit({26'd0, target}, DATA_W + 1);
    base_m_repair = m_repair_count;
    scrub_en = 1'b1;
    repeat (DEPTH + 8) idle;
    scrub_en = 1'b0;
    idle;
    if (m_repair_count != base_m_repair + 1) fail("mirror scrub err_repair count");
    read_check(target, 0, 0, 0, 0);

    // Double-bit error in both copies
    target = 50;
    u_mirror.u_core.u_copy0.u_model.flip_bit({26'd0, target}, 4);
    u_mirror.u_core.u_copy0.u_model.flip_bit({26'd0, target}, 9);
    u_mirror.u_core.gen_mirror.u_copy1.u_model.flip_bit({26'd0, target}, 12);
    u_mirror.u_core.gen_mirror.u_copy1.u_model.flip_bit({26'd0, target}, 20);
    base_m_uncorr = m_uncorr_count;
    read_check(target, 0, 0, 0, 1);
    repeat (3) idle;
    if (m_uncorr_count != base_m_uncorr + 1) fail("mirror err_uncorr count");
    write_word(target, random_data(0));
    read_check(target, 0, 0, 0, 0);

    // Scrub race: the port writes the word in the cycle its scrub read
    // decodes. The scrub pointer is watched to time the write.
    rst_n = 1'b0;
    repeat (2) idle;
    rst_n  = 1'b1;
    target = 9;
    u_single.u_core.u_copy0.u_model.flip_bit({26'd0, target}, 2);
    u_registered.u_core.u_copy0.u_model.flip_bit({26'd0, target}, 2);
    u_code.u_core.u_copy0.u_model.flip_bit({26'd0, target}, 2);
    u_late.u_core.u_copy0.u_model.flip_bit({26'd0, target}, 2);
    u_mirror.u_core.u_copy0.u_model.flip_bit({26'd0, target}, 2);
    scrub_en = 1'b1;
    while (u_single.u_core.scrub_addr_reg != target) idle;
    if (u_mirror.u_core.scrub_addr_reg != target) fail("scrub pointers differ");
    newer = random_data(0);
    write_word(target, newer);
    scrub_en = 1'b0;
    repeat (4) idle;
    read_check(target, 0, 0, 0, 0);

    // Scrub race: a port read holds off the write-back, then the port writes
    // the word while the write-back is pending
    rst_n = 1'b0;
    repeat (2) idle;
    rst_n  = 1'b1;
    target = 12;
    u_single.u_core.u_copy0.u_model.flip_bit({26'd0, target}, 6);
    u_registered.u_core.u_copy0.u_model.flip_bit({26'd0, target}, 6);
    u_code.u_core.u_copy0.u_model.flip_bit({26'd0, target}, 6);
    u_late.u_core.u_copy0.u_model.flip_bit({26'd0, target}, 6);
    u_mirror.u_core.gen_mirror.u_copy1.u_model.flip_bit({26'd0, target}, 6);
    scrub_en = 1'b1;
    while (u_single.u_core.scrub_addr_reg != target) idle;
    @(negedge clk);
    req = 1'b1;
    we = 1'b0;
    addr = 0;
    newer = random_data(0);
    write_word(target, newer);
    scrub_en = 1'b0;
    repeat (4) idle;
    read_check(target, 0, 0, 0, 0);

    // Port write race: the port writes a word one or two cycles after
    // reading it, before the code register wrapper has written it back
    for (index = 0; index < 2; index = index + 1) begin
      target = 27 + index;
      u_single.u_core.u_copy0.u_model.flip_bit({26'd0, target}, 4);
      u_registered.u_core.u_copy0.u_model.flip_bit({26'd0, target}, 4);
      u_code.u_core.u_copy0.u_model.flip_bit({26'd0, target}, 4);
      u_late.u_core.u_copy0.u_model.flip_bit({26'd0, target}, 4);
      @(negedge clk);
      req  = 1'b1;
      we   = 1'b0;
      addr = target;
      if (index != 0) idle;
      newer = random_data(0);
      write_word(target, newer);
      repeat (4) idle;
      read_check(target, 0, 0, 0, 0);
    end

    // The registered wrapper drops the write-back of a word that a newer
    // read replaces while the port stays busy, and the scrub then finds the
    // word again. The plain single copy has written it back by then.
    rst_n = 1'b0;
    repeat (2) idle;
    rst_n  = 1'b1;
    target = 21;
    u_single.u_core.u_copy0.u_model.flip_bit({26'd0, target}, 5);
    u_registered.u_core.u_copy0.u_model.flip_bit({26'd0, target}, 5);
    u_code.u_core.u_copy0.u_model.flip_bit({26'd0, target}, 5);
    u_late.u_core.u_copy0.u_model.flip_bit({26'd0, target}, 5);
    compare_corr = 1'b0;
    compare_code_corr = 1'b0;
    @(negedge clk);
    req  = 1'b1;
    we   = 1'b0;
    addr = target;
    @(negedge clk);
    addr = target + 1;
    @(negedge clk);
    addr = target + 2;
    repeat (3) idle;
    base_s_corr = s_corr_count;
    base_r_corr = r_corr_count;
    scrub_en = 1'b1;
    repeat (DEPTH + 8) idle;
    scrub_en = 1'b0;
    idle;
    if (s_corr_count != base_s_corr) fail("single copy write-back missing");
    if (r_corr_count != base_r_corr + 1) fail("registered write-back not dropped");
    compare_corr = 1'b1;
    read_check(target, 0, 0, 0, 0);
    repeat (2) idle;

    // Traffic with scattered single-bit errors
    compare_corr = 1'b0;
    base_s_uncorr = s_uncorr_count;
    base_m_uncorr = m_uncorr_count;
    scrub_en = 1'b1;
    random_traffic(RANDOM_CYCLES, 1'b1);
    if (s_uncorr_count != base_s_uncorr || m_uncorr_count != base_m_uncorr)
      fail("err_uncorr pulse during single-bit traffic");

    // Clean traffic after rewriting every word
    for (index = 0; index < DEPTH; index = index + 1) begin
      write_word(index[ADDR_W-1:0], random_data(0));
    end
    compare_corr = 1'b1;
    compare_code_corr = 1'b1;
    random_traffic(2000, 1'b0);

    if (failures == 0) begin
      $display("TEST PASS gsf_ram_1p_tb");
    end else begin
      $display("TEST FAIL gsf_ram_1p_tb: %0d check(s) failed", failures);
    end
    $finish;
  end

endmodule
