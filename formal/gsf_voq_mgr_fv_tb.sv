// ============================================================================
// gsf_voq_mgr_fv_tb.sv
// Random run of the VOQ list proof harness
// ============================================================================
`include "gsf_defs.vh"

module gsf_voq_mgr_fv_tb;

  localparam NODES = 4;
  localparam CLASSES = 2;
  localparam LINKS = 2;
  localparam CTRL_SLOTS = 4;
  localparam IBUF_CELLS = 20;
  localparam DATA_SLOTS = IBUF_CELLS - CTRL_SLOTS;
  localparam VOQ_W = $clog2(NODES * CLASSES);
  localparam SIW = $clog2(IBUF_CELLS);
  localparam CYCLES = 200000;
  localparam WATCHDOG = CYCLES + 1000;

  logic                 clk;
  logic                 rst_n;
  logic                 env_pop;
  logic                 env_two_cells;
  logic                 env_drop;
  logic [    VOQ_W-1:0] env_voq;
  logic                 env_adm;
  logic                 env_deq;
  logic [    VOQ_W-1:0] env_deq_voq;
  logic                 env_flush;
  logic [    VOQ_W-1:0] env_flush_voq;
  logic [    LINKS-1:0] env_rel;
  logic [LINKS*SIW-1:0] env_rel_slot;
  logic                 env_cpool_pop;
  logic                 env_scrub;

  gsf_voq_mgr_fv #(
      .NODES     (NODES),
      .CLASSES   (CLASSES),
      .LINKS     (LINKS),
      .CTRL_SLOTS(CTRL_SLOTS),
      .IBUF_CELLS(IBUF_CELLS)
  ) u_fv (
      .clk          (clk),
      .rst_n        (rst_n),
      .env_pop      (env_pop),
      .env_two_cells(env_two_cells),
      .env_drop     (env_drop),
      .env_voq      (env_voq),
      .env_adm      (env_adm),
      .env_deq      (env_deq),
      .env_deq_voq  (env_deq_voq),
      .env_flush    (env_flush),
      .env_flush_voq(env_flush_voq),
      .env_rel      (env_rel),
      .env_rel_slot (env_rel_slot),
      .env_cpool_pop(env_cpool_pop),
      .env_scrub    (env_scrub)
  );

  // ----------------------------------------------------------------------------
  // Clock and watchdog
  // ----------------------------------------------------------------------------
  initial clk = 1'b0;
  always #5 clk = ~clk;

  integer cycle;
  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle = cycle + 1;
      if (cycle > WATCHDOG) begin
        $display("TEST FAIL gsf_voq_mgr_fv: watchdog");
        $finish;
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Random environment
  // ----------------------------------------------------------------------------
  // Phases of 4,096 cycles: fill with few dequeues, mixed, then drain, so
  // that the free list runs empty and fills again
  task automatic drive(input integer now);
    integer link;
    integer phase;
    phase         = (now / 1024) % 4;
    env_pop       = (phase != 3) && (($urandom % 2) == 0);
    env_two_cells = ($urandom % 2) == 0;
    env_drop      = ($urandom % 8) == 0;
    env_voq       = VOQ_W'($urandom);
    env_adm       = ($urandom % 8) == 0;
    env_deq       = (phase == 0) ? (($urandom % 16) == 0) : (phase == 3) || (($urandom % 3) == 0);
    env_deq_voq   = VOQ_W'($urandom);
    env_flush     = ($urandom % 64) == 0;
    env_flush_voq = VOQ_W'($urandom);
    for (link = 0; link < LINKS; link = link + 1) begin
      env_rel[link] = ($urandom % 2) == 0;
      env_rel_slot[link*SIW+:SIW] = SIW'($urandom % IBUF_CELLS);
    end
    env_cpool_pop = ($urandom % 4) == 0;
    env_scrub     = $urandom % 2;
  endtask

  integer dequeued;
  integer flushed;
  integer emptied;
  integer refilled;
  reg     was_empty;

  initial begin
    void'($urandom(13));
    dequeued = 0;
    flushed = 0;
    emptied = 0;
    refilled = 0;
    was_empty = 1'b0;
    rst_n = 1'b0;
    drive(0);
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (CYCLES) begin
      @(posedge clk);
      if (u_fv.deq_rsp_valid && u_fv.follow_real_reg[3]) dequeued = dequeued + 1;
      if (u_fv.flush_done_valid && (u_fv.flush_done_cells != 0)) flushed = flushed + 1;

      // Free list runs empty, then fills again to every data slot
      if (u_fv.init_done && (u_fv.free_count == 0) && !was_empty) begin
        emptied = emptied + 1;
        was_empty = 1'b1;
      end
      if (was_empty && (u_fv.free_count == DATA_SLOTS)) begin
        refilled = refilled + 1;
        was_empty = 1'b0;
      end
      #1 drive(cycle);
    end
    if (dequeued < 1000 || flushed < 10 || emptied < 10 || refilled < 10) begin
      $display("TEST FAIL gsf_voq_mgr_fv: too little traffic (%0d dequeued, %0d flushes, %0d empty, %0d full)",
               dequeued, flushed, emptied, refilled);
    end else begin
      $display("gsf_voq_mgr_fv: %0d dequeued, %0d flushes, free list %0d times empty and %0d times full again",
               dequeued, flushed, emptied, refilled);
      $display("TEST PASS gsf_voq_mgr_fv");
    end
    $finish;
  end

endmodule
