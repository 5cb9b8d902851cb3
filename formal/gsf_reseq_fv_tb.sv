// ============================================================================
// gsf_reseq_fv_tb.sv
// Random run of the resequencer proof harness
// ============================================================================
`include "gsf_defs.vh"

module gsf_reseq_fv_tb;

  localparam NODES = 4;
  localparam CLASSES = 2;
  localparam LINKS = 2;
  localparam SLOTS = 16;
  localparam FLOW_W = $clog2(NODES * CLASSES);
  localparam SLOTS_W = $clog2(SLOTS);
  localparam SEQ_W = `GSF_FSEQ_W;
  localparam CYCLES = 200000;
  localparam WATCHDOG = CYCLES + 1000;

  logic                          clk;
  logic                          rst_n;
  logic [             LINKS-1:0] env_valid;
  logic [     LINKS*SLOTS_W-1:0] env_slot;
  logic [ LINKS*`GSF_NODE_W-1:0] env_src;
  logic [LINKS*`GSF_CLASS_W-1:0] env_class;
  logic [           LINKS*2-1:0] env_kind;
  logic [       LINKS*SEQ_W-1:0] env_offset;
  logic [  LINKS*`GSF_POS_W-1:0] env_pos;
  logic [ LINKS*`GSF_BCNT_W-1:0] env_bcnt;
  logic                          env_rel_ready;
  logic                          env_free_ready;
  logic                          env_arm_valid;
  logic [            FLOW_W-1:0] env_arm_flow;
  logic                          env_arm_stale;
  logic [             SEQ_W-1:0] env_arm_offset;
  logic                          env_nxt_valid;
  logic [            FLOW_W-1:0] env_nxt_flow;
  logic                          env_seta_valid;
  logic [            FLOW_W-1:0] env_seta_flow;
  logic [             SEQ_W-1:0] env_seta_seq;
  logic                          env_scrub;
  logic [                  15:0] env_loss_timeout;

  gsf_reseq_fv #(
      .NODES  (NODES),
      .CLASSES(CLASSES),
      .LINKS  (LINKS),
      .SLOTS  (SLOTS)
  ) u_fv (
      .clk             (clk),
      .rst_n           (rst_n),
      .env_valid       (env_valid),
      .env_slot        (env_slot),
      .env_src         (env_src),
      .env_class       (env_class),
      .env_kind        (env_kind),
      .env_offset      (env_offset),
      .env_pos         (env_pos),
      .env_bcnt        (env_bcnt),
      .env_rel_ready   (env_rel_ready),
      .env_free_ready  (env_free_ready),
      .env_arm_valid   (env_arm_valid),
      .env_arm_flow    (env_arm_flow),
      .env_arm_stale   (env_arm_stale),
      .env_arm_offset  (env_arm_offset),
      .env_nxt_valid   (env_nxt_valid),
      .env_nxt_flow    (env_nxt_flow),
      .env_seta_valid  (env_seta_valid),
      .env_seta_flow   (env_seta_flow),
      .env_seta_seq    (env_seta_seq),
      .env_scrub       (env_scrub),
      .env_loss_timeout(env_loss_timeout)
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
        $display("TEST FAIL gsf_reseq_fv: watchdog");
        $finish;
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Random environment
  // ----------------------------------------------------------------------------
  // Mostly in-range flows and granted sequences, so that windows fill and
  // releases run; the loss timeout is short so that losses are declared.
  task automatic drive;
    integer link;
    for (link = 0; link < LINKS; link = link + 1) begin
      env_valid[link] = ($urandom % 4) != 0;
      env_slot[link*SLOTS_W+:SLOTS_W] = SLOTS_W'($urandom);
      env_src[link*`GSF_NODE_W+:`GSF_NODE_W] = ($urandom % 16 == 0) ? 6'($urandom) : 6'($urandom % NODES);
      env_class[link*`GSF_CLASS_W+:`GSF_CLASS_W] = ($urandom % 16 == 0) ? 3'($urandom) : 3'($urandom % CLASSES);
      env_kind[link*2+:2] = ($urandom % 8 == 0) ? 2'($urandom) : 2'd0;
      env_offset[link*SEQ_W+:SEQ_W] = ($urandom % 2 == 0) ? SEQ_W'($urandom % 8) : SEQ_W'($urandom);
      env_pos[link*`GSF_POS_W+:`GSF_POS_W] = 2'($urandom);
      env_bcnt[link*`GSF_BCNT_W+:`GSF_BCNT_W] = 6'($urandom);
    end
    env_rel_ready  = ($urandom % 4) != 0;
    env_free_ready = ($urandom % 4) != 0;
    env_arm_valid  = ($urandom % 256) == 0;
    env_arm_flow   = FLOW_W'($urandom);
    env_arm_stale  = ($urandom % 8) == 0;
    env_arm_offset = SEQ_W'($urandom);
    env_nxt_valid  = ($urandom % 16) == 0;
    env_nxt_flow   = FLOW_W'($urandom);
    env_seta_valid = ($urandom % 64) == 0;
    env_seta_flow  = FLOW_W'($urandom);
    env_seta_seq   = SEQ_W'(2048 - 1 - ($urandom % 16));
    env_scrub      = $urandom % 2;
  endtask

  integer releases;
  integer losses;
  integer drops;

  initial begin
    void'($urandom(7));
    releases = 0;
    losses = 0;
    drops = 0;
    rst_n = 1'b0;
    env_loss_timeout = 16'd40;
    drive();
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (CYCLES) begin
      @(posedge clk);
      if (u_fv.released && !u_fv.rel_lost) releases = releases + 1;
      if (u_fv.released && u_fv.rel_lost) losses = losses + 1;
      if (u_fv.freed) drops = drops + 1;
      #1 drive();
    end
    if (releases < 1000 || losses < 10 || drops < 100) begin
      $display("TEST FAIL gsf_reseq_fv: too little traffic (%0d released, %0d lost, %0d dropped)",
               releases, losses, drops);
    end else begin
      $display("gsf_reseq_fv: %0d released, %0d lost, %0d dropped", releases, losses, drops);
      $display("TEST PASS gsf_reseq_fv");
    end
    $finish;
  end

endmodule
