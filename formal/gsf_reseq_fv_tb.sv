// ============================================================================
// gsf_reseq_fv_tb.sv
// Random run of the resequencer proof harness
// ============================================================================
`include "gsf_defs.vh"

module gsf_reseq_fv_tb #(
    parameter LINKS   = 2,
    parameter NEAR    = 0,
    parameter TRAFFIC = 8'hff,
    parameter CLEAR   = 0,
    parameter PRELUDE = 0
);

  localparam NODES = 4;
  localparam CLASSES = 2;
  localparam SLOTS = 16;
  localparam FLOW_W = $clog2(NODES * CLASSES);
  localparam SLOTS_W = $clog2(SLOTS);
  localparam SEQ_W = `GSF_FSEQ_W;
  localparam NODE_IW = $clog2(NODES);
  localparam CLASS_IW = $clog2(CLASSES);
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
      .SLOTS  (SLOTS),
      .NEAR   (NEAR),
      .TRAFFIC(TRAFFIC),
      .CLEAR  (CLEAR),
      .PRELUDE(PRELUDE)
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
      // Stale and beyond offsets keep clear of their band's lower edge, so a
      // held cell stays in its band while the window start moves
      if (env_kind[link*2+:2] != 2'd0) env_offset[link*SEQ_W+7] = 1'b1;
      env_pos[link*`GSF_POS_W+:`GSF_POS_W] = 2'($urandom);
      env_bcnt[link*`GSF_BCNT_W+:`GSF_BCNT_W] = 6'($urandom);
    end
    env_rel_ready  = ($urandom % 4) != 0;
    env_free_ready = ($urandom % 4) != 0;
    env_arm_valid  = ($urandom % 256) == 0;
    env_arm_flow   = FLOW_W'($urandom);
    env_arm_stale  = ($urandom % 8) == 0;
    env_arm_offset = SEQ_W'($urandom);
    if (env_arm_stale) env_arm_offset[7] = 1'b1;
    env_nxt_valid  = ($urandom % 16) == 0;
    env_nxt_flow   = FLOW_W'($urandom);
    env_seta_valid = ($urandom % 64) == 0;
    env_seta_flow  = FLOW_W'($urandom);
    env_seta_seq   = SEQ_W'(2048 - 1 - ($urandom % 16));
    env_scrub      = $urandom % 2;
    hold();
  endtask

  // A request not taken is offered again unchanged. Its sequence is placed
  // afresh from the flow's window start, which may have moved meanwhile.
  task automatic hold;
    integer link;
    integer other;
    logic [`GSF_EDESC_W-1:0] desc;
    logic [`GSF_NODE_W-1:0] source;
    logic [`GSF_CLASS_W-1:0] class_id;
    logic [FLOW_W-1:0] flow;
    logic [SEQ_W-1:0] distance;
    for (link = 0; link < LINKS; link = link + 1) begin
      if (u_fv.hold_data_reg[link]) begin
        desc = u_fv.hold_desc_reg[link*`GSF_EDESC_W+:`GSF_EDESC_W];
        source = desc[`GSF_ED_SRC];
        class_id = desc[`GSF_ED_CLASS];
        flow = {source[NODE_IW-1:0], class_id[CLASS_IW-1:0]};
        distance = desc[`GSF_ED_FSEQ] - u_fv.left_seq_reg[flow];
        env_valid[link] = 1'b1;
        env_slot[link*SLOTS_W+:SLOTS_W] = SLOTS_W'(desc[`GSF_ED_SLOT]);
        env_src[link*`GSF_NODE_W+:`GSF_NODE_W] = desc[`GSF_ED_SRC];
        env_class[link*`GSF_CLASS_W+:`GSF_CLASS_W] = desc[`GSF_ED_CLASS];
        env_pos[link*`GSF_POS_W+:`GSF_POS_W] = desc[`GSF_ED_POS];
        env_bcnt[link*`GSF_BCNT_W+:`GSF_BCNT_W] = desc[`GSF_ED_BCNT];
        env_offset[link*SEQ_W+:SEQ_W] = distance;
        env_kind[link*2+:2] = distance < SEQ_W'(64) ? 2'd0 :
                              distance[SEQ_W-1-:2] == 2'b11 ? 2'd1 : 2'd2;
      end
    end

    // A new cell never names a slot that another link offers
    for (link = 0; link < LINKS; link = link + 1) begin
      for (other = 0; other < LINKS; other = other + 1) begin
        if (other != link && !u_fv.hold_data_reg[link] && env_valid[other] &&
            (u_fv.hold_data_reg[other] || other < link) &&
            env_slot[link*SLOTS_W+:SLOTS_W] == env_slot[other*SLOTS_W+:SLOTS_W])
          env_valid[link] = 1'b0;
      end
    end

    if (u_fv.hold_arm_reg) begin
      env_arm_valid = 1'b1;
      env_arm_flow = u_fv.hold_arm_word_reg[SEQ_W+:FLOW_W];
      distance = u_fv.hold_arm_word_reg[SEQ_W-1:0] - u_fv.left_seq_reg[env_arm_flow];
      env_arm_stale = distance[SEQ_W-1-:2] == 2'b11;
      env_arm_offset = distance == SEQ_W'(64) ? SEQ_W'(64) : distance;
    end

    if (u_fv.hold_nxt_reg) begin
      env_nxt_valid = 1'b1;
      env_nxt_flow = u_fv.hold_nxt_flow_reg;
    end

    // A start waiting for its flow keeps every cell and timer of that flow back
    if (u_fv.hold_seta_reg) begin
      env_seta_valid = 1'b1;
      {env_seta_flow, env_seta_seq} = u_fv.hold_seta_word_reg;
      for (link = 0; link < LINKS; link = link + 1) begin
        if (!u_fv.hold_data_reg[link] &&
            {env_src[link*`GSF_NODE_W+:NODE_IW], env_class[link*`GSF_CLASS_W+:CLASS_IW]} ==
            env_seta_flow)
          env_valid[link] = 1'b0;
      end
      if (!u_fv.hold_arm_reg && env_arm_flow == env_seta_flow) env_arm_valid = 1'b0;
    end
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
