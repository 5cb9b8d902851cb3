// ============================================================================
// tb_tx_sched.sv
// Transmit scheduler testbench: rates, priority, shares, fairness
// ============================================================================
`timescale 1ns / 1ps
`include "gsf_defs.vh"

module tb_tx_sched;

`ifdef GSF_TB_LARGE
  localparam NODES = 64;
  localparam CLASSES = 8;
`else
  localparam NODES = 16;
  localparam CLASSES = 4;
`endif
  localparam VOQS = NODES * CLASSES;
  localparam VOQ_W = $clog2(VOQS);
  localparam DW = `GSF_IDESC_W;
  localparam WATCHDOG_CYCLES = 300000;

  // ----------------------------------------------------------------------------
  // Device under test
  // ----------------------------------------------------------------------------
  reg                     clk;
  reg                     rst_n;
  reg                     cfg_enable;
  reg  [  `GSF_CLASS_W:0] cfg_strict_level;
  reg  [   CLASSES*8-1:0] cfg_quantum;
  reg                     ne_valid;
  reg  [       VOQ_W-1:0] ne_voq;
  reg                     bal_valid;
  reg  [       VOQ_W-1:0] bal_voq;
  reg                     bal_clr_valid;
  reg  [       VOQ_W-1:0] bal_clr_voq;
  reg  [       NODES-1:0] dest_blocked;
  wire                    deq_valid;
  wire [       VOQ_W-1:0] deq_voq;
  reg                     deq_cnt_valid;
  reg  [       VOQ_W-1:0] deq_cnt_voq;
  reg                     deq_cnt_more;
  reg                     deq_rsp_valid;
  reg  [ `GSF_SLOT_W-1:0] deq_rsp_slot;
  reg  [  `GSF_POS_W-1:0] deq_rsp_pos;
  reg  [ `GSF_BCNT_W-1:0] deq_rsp_bcnt;
  reg  [`GSF_CRC16_W-1:0] deq_rsp_crc;
  wire                    cdq_valid;
  wire [       VOQ_W-1:0] cdq_voq;
  reg                     cdq_rsp_valid;
  reg  [       VOQ_W-1:0] cdq_rsp_voq;
  reg  [ `GSF_FSEQ_W-1:0] cdq_rsp_fseq;
  reg                     cdq_rsp_more;
  wire                    m_desc_valid;
  reg                     m_desc_ready;
  wire [          DW-1:0] m_desc;

  gsf_tx_sched #(
      .NODES  (NODES),
      .CLASSES(CLASSES)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_enable      (cfg_enable),
      .cfg_strict_level(cfg_strict_level),
      .cfg_quantum     (cfg_quantum),
      .ne_valid        (ne_valid),
      .ne_voq          (ne_voq),
      .bal_valid       (bal_valid),
      .bal_voq         (bal_voq),
      .bal_clr_valid   (bal_clr_valid),
      .bal_clr_voq     (bal_clr_voq),
      .dest_blocked    (dest_blocked),
      .deq_valid       (deq_valid),
      .deq_voq         (deq_voq),
      .deq_cnt_valid   (deq_cnt_valid),
      .deq_cnt_voq     (deq_cnt_voq),
      .deq_cnt_more    (deq_cnt_more),
      .deq_rsp_valid   (deq_rsp_valid),
      .deq_rsp_slot    (deq_rsp_slot),
      .deq_rsp_pos     (deq_rsp_pos),
      .deq_rsp_bcnt    (deq_rsp_bcnt),
      .deq_rsp_crc     (deq_rsp_crc),
      .cdq_valid       (cdq_valid),
      .cdq_voq         (cdq_voq),
      .cdq_rsp_valid   (cdq_rsp_valid),
      .cdq_rsp_voq     (cdq_rsp_voq),
      .cdq_rsp_fseq    (cdq_rsp_fseq),
      .cdq_rsp_more    (cdq_rsp_more),
      .m_desc_valid    (m_desc_valid),
      .m_desc_ready    (m_desc_ready),
      .m_desc          (m_desc)
  );

  // ----------------------------------------------------------------------------
  // Clock, watchdog, failure reporting
  // ----------------------------------------------------------------------------
  string scenario;
  int    trace_on;
  int    cycle;
  int    errors;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST FAIL tb_tx_sched_%s: watchdog after %0d cycles", scenario, cycle);
      $finish;
    end
  end

  task automatic fail(input string why);
    if (errors == 0) $display("TEST FAIL tb_tx_sched_%s: %s (cycle %0d)", scenario, why, cycle);
    errors++;
    $finish;
  endtask

  // ----------------------------------------------------------------------------
  // VOQ manager and credit table models
  // ----------------------------------------------------------------------------
  // Counts change when the pick is made; the pulses that report them follow
  // at the fixed latencies, and ne never overtakes an earlier deq_cnt.
  int cells[VOQS];
  bit [NODES-1:0] blocked_before;
  int balance[VOQS];
  int fseq[VOQS];
  int deq_cnt_last[VOQS];
  int picks[VOQS];
  int class_picks[CLASSES];
  int total_picks;
  int ready_percent;
  bit infinite;

  typedef struct {
    int cyc;
    int voq;
    bit more;
    int fseq;
  } pulse_t;
  pulse_t          deq_cnt_q[$];
  pulse_t          cdq_q    [$];
  pulse_t          ne_q     [$];
  pulse_t          bal_q    [$];
  int              rsp_due  [$];
  bit     [DW-1:0] rsp_data [$];
  bit     [DW-1:0] expect_q [$];

  task automatic on_pick(input int v);
    pulse_t p;
    bit [DW-1:0] d;
    int due;
    if (cells[v] <= 0) fail($sformatf("pick of VOQ %0d with no cells", v));
    if (balance[v] <= 0) fail($sformatf("pick of VOQ %0d with no balance", v));
    if (blocked_before[v/CLASSES]) fail("pick of a blocked destination");
    if (!infinite) begin
      cells[v]--;
      balance[v]--;
    end
    picks[v]++;
    class_picks[v%CLASSES]++;
    total_picks++;
    p.voq  = v;
    p.cyc  = cycle + 2;
    p.more = cells[v] > 0;
    p.fseq = 0;
    deq_cnt_q.push_back(p);
    deq_cnt_last[v] = p.cyc;
    p.cyc = cycle + 3;
    p.more = balance[v] > 0;
    p.fseq = fseq[v];
    fseq[v] = (fseq[v] + 1) & 32'h7FF;
    cdq_q.push_back(p);
    d = '0;
    d[`GSF_ID_SLOT] = $urandom;
    d[`GSF_ID_DEST] = v / CLASSES;
    d[`GSF_ID_CLASS] = v % CLASSES;
    d[`GSF_ID_FSEQ] = p.fseq;
    d[`GSF_ID_POS] = $urandom;
    d[`GSF_ID_BCNT] = 1 + ($urandom % 56);
    d[`GSF_ID_CRC] = $urandom;
    due = cycle + 2 + ($urandom % 3);
    if (rsp_due.size() > 0 && rsp_due[$] >= due) due = rsp_due[$] + 1;
    if (due > cycle + 4) fail("testbench deq_rsp model too slow");
    rsp_due.push_back(due);
    rsp_data.push_back(d);
    expect_q.push_back(d);
  endtask

  task automatic add_cells(input int v, input int n);
    pulse_t p;
    if (cells[v] == 0) begin
      p.cyc = (deq_cnt_last[v] > cycle + 1) ? deq_cnt_last[v] : cycle + 1;
      p.voq = v;
      ne_q.push_back(p);
    end
    cells[v] += n;
  endtask

  task automatic add_balance(input int v, input int n);
    pulse_t p;
    int last_cdq = -1;
    foreach (cdq_q[i]) if (cdq_q[i].voq == v) last_cdq = cdq_q[i].cyc;
    if (balance[v] == 0) begin
      p.cyc = (last_cdq >= cycle + 1) ? last_cdq + 1 : cycle + 1;
      p.voq = v;
      bal_q.push_back(p);
    end
    balance[v] += n;
  endtask

  // ----------------------------------------------------------------------------
  // Per-cycle drive and check
  // ----------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n) begin
      if (trace_on)
        $display(
            "%0d pick %0d/%0d cnt %0d/%0d cdq %0d/%0d rsp %0d desc %0d/%0d",
            cycle,
            deq_valid,
            deq_voq,
            deq_cnt_valid,
            deq_cnt_voq,
            cdq_rsp_valid,
            cdq_rsp_voq,
            deq_rsp_valid,
            m_desc_valid,
            m_desc_ready
        );
      if (deq_valid) on_pick(deq_voq);
      blocked_before <= dest_blocked;
      if (m_desc_valid && m_desc_ready) begin
        if (expect_q.size() == 0) fail("descriptor with no pick");
        else if (m_desc != expect_q[0])
          fail($sformatf("descriptor %h expected %h", m_desc, expect_q[0]));
        void'(expect_q.pop_front());
      end
    end
  end

  task automatic drive();
    @(negedge clk);
    ne_valid      = 1'b0;
    bal_valid     = 1'b0;
    bal_clr_valid = 1'b0;
    deq_cnt_valid = 1'b0;
    cdq_rsp_valid = 1'b0;
    deq_rsp_valid = 1'b0;
    if (deq_cnt_q.size() > 0 && deq_cnt_q[0].cyc == cycle) begin
      pulse_t p = deq_cnt_q.pop_front();
      deq_cnt_valid = 1'b1;
      deq_cnt_voq   = p.voq;
      deq_cnt_more  = p.more;
    end
    if (cdq_q.size() > 0 && cdq_q[0].cyc == cycle) begin
      pulse_t p = cdq_q.pop_front();
      cdq_rsp_valid = 1'b1;
      cdq_rsp_voq   = p.voq;
      cdq_rsp_fseq  = p.fseq;
      cdq_rsp_more  = p.more;
    end
    if (rsp_due.size() > 0 && rsp_due[0] == cycle) begin
      bit [DW-1:0] d = rsp_data.pop_front();
      void'(rsp_due.pop_front());
      deq_rsp_valid = 1'b1;
      deq_rsp_slot  = d[`GSF_ID_SLOT];
      deq_rsp_pos   = d[`GSF_ID_POS];
      deq_rsp_bcnt  = d[`GSF_ID_BCNT];
      deq_rsp_crc   = d[`GSF_ID_CRC];
    end
    foreach (ne_q[i]) begin
      if (ne_q[i].cyc <= cycle) begin
        ne_valid = 1'b1;
        ne_voq   = ne_q[i].voq;
        ne_q.delete(i);
        break;
      end
    end
    // Balance pulses share the credit table's output stage with cdq_rsp
    if (!cdq_rsp_valid) begin
      foreach (bal_q[i]) begin
        if (bal_q[i].cyc <= cycle) begin
          bal_valid = 1'b1;
          bal_voq   = bal_q[i].voq;
          bal_q.delete(i);
          break;
        end
      end
    end
    m_desc_ready = ($urandom % 100) < ready_percent;
  endtask

  task automatic run(input int n);
    repeat (n) drive();
  endtask

  task automatic reset_counts();
    for (int v = 0; v < VOQS; v++) picks[v] = 0;
    for (int c = 0; c < CLASSES; c++) class_picks[c] = 0;
    total_picks = 0;
  endtask

  // Backlog VOQs with more cells and balance than any run uses
  task automatic backlog(input int v);
    add_cells(v, 1000000);
    add_balance(v, 1000000);
  endtask

  function automatic int quantum_of(input int c);
    return cfg_quantum[c*8+:8] == 0 ? 1 : cfg_quantum[c*8+:8];
  endfunction

  // ----------------------------------------------------------------------------
  // Scenarios
  // ----------------------------------------------------------------------------
  task automatic run_rate_total();
    for (int v = 0; v < VOQS; v += 3) backlog(v);
    run(200);
    reset_counts();
    run(4000);
    $display("rate_total: %0d picks in 4000 cycles", total_picks);
    if (total_picks * 1000 < 4000 * 375)
      fail($sformatf("total rate %0d picks in 4000 cycles", total_picks));
  endtask

  task automatic run_rate_one();
    backlog(VOQS - 5);
    run(200);
    reset_counts();
    run(4000);
    $display("rate_one: %0d picks in 4000 cycles", total_picks);
    if (total_picks < 1000)
      fail($sformatf("single VOQ rate %0d picks in 4000 cycles", total_picks));
  endtask

  task automatic run_strict();
    cfg_strict_level = CLASSES - 2;
    ready_percent = 30;
    for (int v = 0; v < VOQS; v++) backlog(v);
    run(200);
    reset_counts();
    run(3000);
    if (class_picks[CLASSES-1] != total_picks) fail("strict class shared the link");
    // Top class blocked by destination: the next strict class takes over
    dest_blocked = '1;
    run(20);
    reset_counts();
    for (int v = 0; v < VOQS; v++) begin
      if (v % CLASSES == CLASSES - 1) balance[v] = 0;
    end
    for (int v = CLASSES - 1; v < VOQS; v += CLASSES) begin
      bal_clr_valid = 1'b1;
      bal_clr_voq   = v;
      @(negedge clk);
      bal_clr_valid = 1'b0;
    end
    dest_blocked = '0;
    run(200);
    reset_counts();
    run(3000);
    if (class_picks[CLASSES-2] != total_picks) fail("second strict class not alone");

    // Level zero: every class strict, class 0 live and still last
    cfg_strict_level = 0;
    run(200);
    reset_counts();
    run(3000);
    if (class_picks[0] != 0) fail("class 0 picked with every class strict");
    if (class_picks[CLASSES-2] != total_picks) fail("highest live class not alone at level 0");
  endtask

  task automatic run_dwrr();
    cfg_strict_level = CLASSES;
    for (int c = 0; c < CLASSES; c++) cfg_quantum[c*8+:8] = 2 + 3 * c;
    ready_percent = 35;
    for (int v = 0; v < VOQS; v++) backlog(v);
    run(200);
    reset_counts();
    run(12000);
    check_quantum_shares();
  endtask

  // One destination per class, so the class in turn often finds its only VOQ
  // masked by a pick still in flight
  task automatic run_dwrr_one();
    cfg_strict_level = CLASSES;
    for (int c = 0; c < CLASSES; c++) cfg_quantum[c*8+:8] = 4 * (c + 1);
    ready_percent = 35;
    for (int c = 0; c < CLASSES; c++) backlog(5 * CLASSES + c);
    run(200);
    reset_counts();
    run(12000);
    check_quantum_shares();
  endtask

  // The same with every descriptor taken at once: the cycles the class in
  // turn can't use go to the other classes, so one VOQ per class still
  // gives the total rate
  task automatic run_dwrr_lend();
    cfg_strict_level = CLASSES;
    for (int c = 0; c < CLASSES; c++) cfg_quantum[c*8+:8] = 4 * (c + 1);
    ready_percent = 100;
    for (int c = 0; c < CLASSES; c++) backlog(5 * CLASSES + c);
    run(200);
    reset_counts();
    run(12000);
    $display("dwrr_lend: %0d picks in 12000 cycles", total_picks);
    if (total_picks * 1000 < 12000 * 375)
      fail($sformatf("total rate %0d picks in 12000 cycles", total_picks));
    check_quantum_shares();
  endtask

  task automatic check_quantum_shares();
    int sum = 0;
    if (total_picks == 0) begin
      fail("no pick");
      return;
    end
    for (int c = 0; c < CLASSES; c++) sum += quantum_of(c);
    for (int c = 0; c < CLASSES; c++) begin
      int expect_permille = 1000 * quantum_of(c) / sum;
      int got_permille = 1000 * class_picks[c] / total_picks;
      $display("class %0d: %0d picks, %0d/1000 against %0d/1000", c, class_picks[c], got_permille,
               expect_permille);
      if (got_permille < expect_permille - 20 || got_permille > expect_permille + 20)
        fail($sformatf(
             "class %0d share %0d/1000, quantum share %0d/1000", c, got_permille, expect_permille));
    end
  endtask

  task automatic run_fair();
    int lo = 1 << 30;
    int hi = 0;
    ready_percent = 40;
    for (int d = 0; d < 5; d++) backlog(d * 3 * CLASSES + 1);
    run(200);
    reset_counts();
    run(6000);
    for (int d = 0; d < 5; d++) begin
      int n = picks[d*3*CLASSES+1];
      if (n < lo) lo = n;
      if (n > hi) hi = n;
    end
    if (hi - lo > 2) fail($sformatf("round-robin spread %0d to %0d", lo, hi));
  endtask

  // Random cells, balances, blocking and backpressure against the models
  task automatic run_random();
    infinite = 1'b0;
    cfg_strict_level = CLASSES / 2;
    for (int i = 0; i < 30000; i++) begin
      ready_percent = (i / 2000) % 2 ? 100 : 45;
      if (($urandom % 100) < 10) add_cells($urandom % VOQS, 1 + ($urandom % 6));
      if (($urandom % 100) < 10) add_balance($urandom % VOQS, 1 + ($urandom % 8));
      if (($urandom % 1000) < 3) dest_blocked[$urandom%NODES] ^= 1'b1;
      drive();
    end
    dest_blocked  = '0;
    ready_percent = 100;
    for (int v = 0; v < VOQS; v++) add_balance(v, cells[v]);
    for (int i = 0; i < 20000; i++) begin
      bit busy = 1'b0;
      drive();
      for (int v = 0; v < VOQS; v++) if (cells[v] > 0) busy = 1'b1;
      if (!busy && expect_q.size() == 0) break;
    end
    for (int v = 0; v < VOQS; v++)
      if (cells[v] != 0) fail($sformatf("VOQ %0d kept %0d cells", v, cells[v]));
    if (expect_q.size() != 0) fail("descriptors left behind");
  endtask

  // ----------------------------------------------------------------------------
  // Main
  // ----------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "random";
    if (!$value$plusargs("trace=%d", trace_on)) trace_on = 0;
    cycle = 0;
    errors = 0;
    infinite = 1'b1;
    ready_percent = 100;
    rst_n = 1'b0;
    cfg_enable = 1'b1;
    cfg_strict_level = CLASSES;
    cfg_quantum = {CLASSES{8'd8}};
    dest_blocked = '0;
    ne_valid = 1'b0;
    bal_valid = 1'b0;
    bal_clr_valid = 1'b0;
    deq_cnt_valid = 1'b0;
    cdq_rsp_valid = 1'b0;
    deq_rsp_valid = 1'b0;
    ne_voq = '0;
    bal_voq = '0;
    bal_clr_voq = '0;
    deq_cnt_voq = '0;
    deq_cnt_more = 1'b0;
    cdq_rsp_voq = '0;
    cdq_rsp_fseq = '0;
    cdq_rsp_more = 1'b0;
    deq_rsp_slot = '0;
    deq_rsp_pos = '0;
    deq_rsp_bcnt = '0;
    deq_rsp_crc = '0;
    m_desc_ready = 1'b1;
    for (int v = 0; v < VOQS; v++) begin
      cells[v] = 0;
      balance[v] = 0;
      fseq[v] = 0;
      deq_cnt_last[v] = 0;
    end
    reset_counts();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    case (scenario)
      "rate_total": run_rate_total();
      "rate_one":   run_rate_one();
      "strict":     run_strict();
      "dwrr":       run_dwrr();
      "dwrr_one":   run_dwrr_one();
      "dwrr_lend":  run_dwrr_lend();
      "fair":       run_fair();
      "random":     run_random();
      default:      fail("unknown scenario");
    endcase
    if (errors == 0) $display("TEST PASS tb_tx_sched_%s", scenario);
    $finish;
  end

endmodule
