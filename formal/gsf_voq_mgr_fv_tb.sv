// ============================================================================
// gsf_voq_mgr_fv_tb.sv
// Random run of the VOQ list proof harness
// ============================================================================
`include "gsf_defs.vh"

module gsf_voq_mgr_fv_tb;

  localparam NODES = 4;
  localparam CLASSES = 2;
  localparam LINKS = 2;
  localparam IBUF_CELLS = 64;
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
  task automatic drive;
    integer link;
    env_pop       = ($urandom % 2) == 0;
    env_two_cells = ($urandom % 2) == 0;
    env_drop      = ($urandom % 8) == 0;
    env_voq       = VOQ_W'($urandom);
    env_adm       = ($urandom % 8) == 0;
    env_deq       = ($urandom % 3) == 0;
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

  initial begin
    void'($urandom(13));
    dequeued = 0;
    flushed = 0;
    rst_n = 1'b0;
    drive();
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (CYCLES) begin
      @(posedge clk);
      if (u_fv.deq_rsp_valid && u_fv.follow_real_reg[3]) dequeued = dequeued + 1;
      if (u_fv.flush_done_valid && (u_fv.flush_done_cells != 0)) flushed = flushed + 1;
      #1 drive();
    end
    if (dequeued < 1000 || flushed < 10) begin
      $display("TEST FAIL gsf_voq_mgr_fv: too little traffic (%0d dequeued, %0d flushes)",
               dequeued, flushed);
    end else begin
      $display("gsf_voq_mgr_fv: %0d dequeued, %0d flushes", dequeued, flushed);
      $display("TEST PASS gsf_voq_mgr_fv");
    end
    $finish;
  end

endmodule
