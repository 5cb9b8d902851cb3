// ============================================================================
// gsf_egr_sched_fv_tb.sv
// Random run of the credit accounting proof harness
// ============================================================================
`include "gsf_defs.vh"

module gsf_egr_sched_fv_tb;

  localparam NODES = 4;
  localparam CLASSES = 2;
  localparam EBUF_CELLS = 48;
  localparam FLOW_W = $clog2(NODES * CLASSES);
  localparam CYCLES = 200000;
  localparam WATCHDOG = CYCLES + 1000;

  logic                    clk;
  logic                    rst_n;
  logic                    env_enable;
  logic [            15:0] env_shaper_rate;
  logic [            15:0] env_shaper_burst;
  logic [   CLASSES*8-1:0] env_class_weight;
  logic [            15:0] env_refresh_time;
  logic                    env_request;
  logic [             2:0] env_request_kind;
  logic [      FLOW_W-1:0] env_request_flow;
  logic [             7:0] env_request_ahead;
  logic [`GSF_EPOCH_W-1:0] env_request_epoch;
  logic                    env_state_held;
  logic                    env_grant_ready;
  logic [             1:0] env_acct;
  logic [      FLOW_W-1:0] env_acct_flow;
  logic                    env_leave;
  logic [      FLOW_W-1:0] env_leave_flow;
  logic [             1:0] env_space;
  logic                    env_scrub;

  gsf_egr_sched_fv #(
      .NODES     (NODES),
      .CLASSES   (CLASSES),
      .EBUF_CELLS(EBUF_CELLS)
  ) u_fv (
      .clk              (clk),
      .rst_n            (rst_n),
      .env_enable       (env_enable),
      .env_shaper_rate  (env_shaper_rate),
      .env_shaper_burst (env_shaper_burst),
      .env_class_weight (env_class_weight),
      .env_refresh_time (env_refresh_time),
      .env_request      (env_request),
      .env_request_kind (env_request_kind),
      .env_request_flow (env_request_flow),
      .env_request_ahead(env_request_ahead),
      .env_request_epoch(env_request_epoch),
      .env_state_held   (env_state_held),
      .env_grant_ready  (env_grant_ready),
      .env_acct         (env_acct),
      .env_acct_flow    (env_acct_flow),
      .env_leave        (env_leave),
      .env_leave_flow   (env_leave_flow),
      .env_space        (env_space),
      .env_scrub        (env_scrub)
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
        $display("TEST FAIL gsf_egr_sched_fv: watchdog");
        $finish;
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Random environment
  // ----------------------------------------------------------------------------
  // Phases of 2,048 cycles: 1,536 of traffic, then 512 with no new demand,
  // return or freeze, in which resyncs end and the unit drains
  integer phase_cycle;
  logic   busy;
  integer kind_pick;

  task automatic drive;
    busy              = (phase_cycle % 2048) < 1536;
    kind_pick         = $urandom % 64;
    env_enable        = ($urandom % 64) != 0;
    env_request       = ($urandom % 4) == 0;
    env_request_kind  = (kind_pick < 44) ? 3'd0 : (kind_pick < 52) ? 3'd1 :
                        (kind_pick < 54) ? 3'd2 : (kind_pick < 59) ? 3'd3 : 3'd4;
    if (!busy) begin
      env_request_kind = (kind_pick < 32) ? 3'd3 : 3'd4;
    end
    env_request_flow  = FLOW_W'($urandom);
    env_request_ahead = 8'($urandom % 13);
    env_request_epoch = 8'($urandom);
    env_state_held    = ($urandom % 4) != 0;
    env_grant_ready   = ($urandom % 4) != 0;
    env_acct          = 2'($urandom % 3);
    env_acct_flow     = FLOW_W'($urandom);
    env_leave         = ($urandom % 2) == 0;
    env_leave_flow    = FLOW_W'($urandom);
    env_space         = 2'($urandom);
    env_scrub         = $urandom % 2;
  endtask

  integer grants;
  integer waits;
  integer returns;
  integer resyncs;
  integer refreshes;
  integer quiets;

  initial begin
    void'($urandom(11));
    grants = 0;
    waits = 0;
    returns = 0;
    resyncs = 0;
    refreshes = 0;
    quiets = 0;
    phase_cycle = 0;
    rst_n = 1'b0;
    env_shaper_rate = 16'h4000;
    env_shaper_burst = 16'd24;
    env_class_weight = {8'd2, 8'd3};
    env_refresh_time = 16'd500;
    drive();
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (CYCLES) begin
      @(posedge clk);
      if (u_fv.granted_out) grants = grants + 1;
      if (u_fv.ev_reserve_wait) waits = waits + 1;
      if (u_fv.goal[4]) returns = returns + 1;
      if (u_fv.goal[5]) resyncs = resyncs + 1;
      if (u_fv.goal[6]) refreshes = refreshes + 1;
      if (u_fv.quiet) quiets = quiets + 1;
      phase_cycle = phase_cycle + 1;
      #1 drive();
    end
    if (grants < 1000 || waits < 10 || returns < 100 || resyncs < 100 || refreshes < 10 ||
        quiets < 1000) begin
      $display("TEST FAIL gsf_egr_sched_fv: too little traffic (%0d grants, %0d reservation waits, %0d returns, %0d resyncs, %0d refreshes, %0d quiet cycles)",
               grants, waits, returns, resyncs, refreshes, quiets);
    end else begin
      $display("gsf_egr_sched_fv: %0d grants, %0d reservation waits, %0d returns, %0d resyncs, %0d refreshes, %0d quiet cycles",
               grants, waits, returns, resyncs, refreshes, quiets);
      $display("TEST PASS gsf_egr_sched_fv");
    end
    $finish;
  end

endmodule
