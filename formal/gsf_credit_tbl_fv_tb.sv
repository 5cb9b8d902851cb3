// ============================================================================
// gsf_credit_tbl_fv_tb.sv
// Random run of the credit balance proof harness
// ============================================================================
`include "gsf_defs.vh"

module gsf_credit_tbl_fv_tb;

  localparam NODES = 4;
  localparam CLASSES = 2;
  localparam VOQ_W = $clog2(NODES * CLASSES);
  localparam SW = `GSF_SLOT_W;
  localparam CYCLES = 200000;
  localparam WATCHDOG = CYCLES + 1000;

  logic                    clk;
  logic                    rst_n;
  logic [            15:0] env_age_time;
  logic [            15:0] env_refresh_time;
  logic                    env_pkt;
  logic [       VOQ_W-1:0] env_pkt_voq;
  logic [          SW-1:0] env_pkt_first;
  logic [             7:0] env_pkt_cells;
  logic                    env_flush;
  logic [       VOQ_W-1:0] env_flush_voq;
  logic [            15:0] env_flush_cells;
  logic                    env_cur_ready;
  logic                    env_cur_rsp;
  logic [             7:0] env_cur_cells;
  logic [          SW-1:0] env_cur_next;
  logic                    env_pick;
  logic [       VOQ_W-1:0] env_pick_voq;
  logic                    env_last;
  logic                    env_ce_out_ready;
  logic                    env_ce_in;
  logic [             1:0] env_ce_kind;
  logic [ `GSF_NODE_W-1:0] env_ce_peer;
  logic [`GSF_CLASS_W-1:0] env_ce_class;
  logic [             7:0] env_ce_behind;
  logic [ `GSF_FSEQ_W-1:0] env_ce_seq;
  logic                    env_scrub;

  gsf_credit_tbl_fv #(
      .NODES  (NODES),
      .CLASSES(CLASSES)
  ) u_fv (
      .clk             (clk),
      .rst_n           (rst_n),
      .env_age_time    (env_age_time),
      .env_refresh_time(env_refresh_time),
      .env_pkt         (env_pkt),
      .env_pkt_voq     (env_pkt_voq),
      .env_pkt_first   (env_pkt_first),
      .env_pkt_cells   (env_pkt_cells),
      .env_flush       (env_flush),
      .env_flush_voq   (env_flush_voq),
      .env_flush_cells (env_flush_cells),
      .env_cur_ready   (env_cur_ready),
      .env_cur_rsp     (env_cur_rsp),
      .env_cur_cells   (env_cur_cells),
      .env_cur_next    (env_cur_next),
      .env_pick        (env_pick),
      .env_pick_voq    (env_pick_voq),
      .env_last        (env_last),
      .env_ce_out_ready(env_ce_out_ready),
      .env_ce_in       (env_ce_in),
      .env_ce_kind     (env_ce_kind),
      .env_ce_peer     (env_ce_peer),
      .env_ce_class    (env_ce_class),
      .env_ce_behind   (env_ce_behind),
      .env_ce_seq      (env_ce_seq),
      .env_scrub       (env_scrub)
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
        $display("TEST FAIL gsf_credit_tbl_fv: watchdog");
        $finish;
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Random environment
  // ----------------------------------------------------------------------------
  // Grants mostly close behind the demand, so balances build up and drain;
  // freezes are rare so that epochs last long enough to send.
  task automatic drive;
    integer kind;
    env_pkt          = ($urandom % 8) == 0;
    env_pkt_voq      = VOQ_W'($urandom);
    env_pkt_first    = SW'($urandom % 1024);
    env_pkt_cells    = 8'(1 + $urandom % 24);
    env_flush        = ($urandom % 256) == 0;
    env_flush_voq    = VOQ_W'($urandom);
    env_flush_cells  = 16'($urandom % 64);
    env_cur_ready    = ($urandom % 4) != 0;
    env_cur_rsp      = ($urandom % 2) == 0;
    env_cur_cells    = 8'(1 + $urandom % 24);
    env_cur_next     = SW'($urandom % 1024);
    env_pick         = ($urandom % 2) == 0;
    env_pick_voq     = VOQ_W'($urandom);
    env_last         = ($urandom % 4) == 0;
    env_ce_out_ready = ($urandom % 4) != 0;
    env_ce_in        = ($urandom % 4) == 0;
    kind             = $urandom % 64;
    env_ce_kind      = (kind < 56) ? 2'd0 : (kind < 58) ? 2'd1 : (kind < 61) ? 2'd2 : 2'd3;
    env_ce_peer      = ($urandom % 32 == 0) ? 6'($urandom) : 6'($urandom % NODES);
    env_ce_class     = ($urandom % 32 == 0) ? 3'($urandom) : 3'($urandom % CLASSES);
    env_ce_behind    = ($urandom % 2 == 0) ? 8'd0 : 8'($urandom % 16);
    env_ce_seq       = `GSF_FSEQ_W'($urandom);
    env_scrub        = $urandom % 2;
  endtask

  integer sends;
  integer empties;
  integer returns;

  initial begin
    void'($urandom(13));
    sends = 0;
    empties = 0;
    returns = 0;
    rst_n = 1'b0;
    env_age_time = 16'd300;
    env_refresh_time = 16'd200;
    drive();
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (CYCLES) begin
      @(posedge clk);
      if (u_fv.sent) sends = sends + 1;
      if (u_fv.sent && !u_fv.cdq_rsp_more) empties = empties + 1;
      if (u_fv.return_sent) returns = returns + 1;
      #1 drive();
    end
    if (sends < 1000 || empties < 50 || returns < 10) begin
      $display("TEST FAIL gsf_credit_tbl_fv: too little traffic (%0d sent, %0d emptied, %0d returns)",
               sends, empties, returns);
    end else begin
      $display("gsf_credit_tbl_fv: %0d sent, %0d emptied, %0d returns", sends, empties, returns);
      $display("TEST PASS gsf_credit_tbl_fv");
    end
    $finish;
  end

endmodule
