// ============================================================================
// gsf_reseq_rel.v
// Resequencer window banks and release runs
// ============================================================================
`include "gsf_defs.vh"

module gsf_reseq_rel #(
    parameter NODES     = 16,
    parameter CLASSES   = 4,
    parameter FLOW_W    = $clog2(NODES * CLASSES),
    parameter LEN_W     = 10,
    parameter RUN_DEPTH = 4
) (
    input wire clk,
    input wire rst_n,
    input wire scrub_en,

    // Runs from the update stage {lossy, length, first sequence, flow}
    input  wire                              run_push,
    input  wire [FLOW_W+`GSF_FSEQ_W+LEN_W:0] run_push_data,
    output wire [   $clog2(RUN_DEPTH+1)-1:0] run_count,
    input  wire                              mask_load,
    input  wire [           `GSF_WINDOW-1:0] mask_data,

    // Window writes from the update stage
    input wire                                          win_we,
    input wire [                            FLOW_W-1:0] win_flow,
    input wire [               $clog2(`GSF_WINDOW)-1:0] win_index,
    input wire [`GSF_SLOT_W+`GSF_POS_W+`GSF_BCNT_W-1:0] win_ent,
    input wire                                          hold_lost,

    // In-order release
    output wire                    m_rel_valid,
    input  wire                    m_rel_ready,
    output wire [`GSF_RDESC_W-1:0] m_rel_desc,

    // Cells leaving the window
    output wire              leave_valid,
    output wire [FLOW_W-1:0] leave_flow,
    output wire              declared,
    output wire              lossy_done,

    // Errors
    output wire ecc_corr,
    output wire ecc_uncorr
);

  localparam NODE_IW = $clog2(NODES);
  localparam CLASS_IW = $clog2(CLASSES);
  localparam SEQ_W = `GSF_FSEQ_W;
  localparam SW = `GSF_SLOT_W;
  localparam RDW = `GSF_RDESC_W;

  // Four banks picked by the low sequence bits
  localparam WIN_W = 6;
  localparam BANKS = 4;
  localparam BANK_W = 2;
  localparam ROW_W = WIN_W - BANK_W;
  localparam BANK_DEPTH = (NODES * CLASSES) << ROW_W;
  localparam ENT_W = SW + `GSF_POS_W + `GSF_BCNT_W;

  localparam RUN_W = FLOW_W + SEQ_W + LEN_W + 1;
  localparam OUT_DEPTH = 4;
  localparam OUT_CW = $clog2(OUT_DEPTH + 1);

  localparam [SEQ_W-1:0] SEQ_ONE = 1;
  localparam [LEN_W-1:0] LEN_ONE = 1;

  // ----------------------------------------------------------------------------
  // Run queue
  // ----------------------------------------------------------------------------
  wire             run_pop;
  wire [RUN_W-1:0] run_head;
  wire             run_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  wire             run_full;
  wire             out_full;
  /* verilator lint_on UNUSEDSIGNAL */

  gsf_fifo #(
      .WIDTH(RUN_W),
      .DEPTH(RUN_DEPTH)
  ) u_run_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (run_push),
      .push_data(run_push_data),
      .full     (run_full),
      .pop      (run_pop),
      .pop_data (run_head),
      .empty    (run_empty),
      .count    (run_count)
  );

  // ----------------------------------------------------------------------------
  // Steps
  // ----------------------------------------------------------------------------
  reg run_valid_reg;
  reg [FLOW_W-1:0] run_flow_reg;
  reg [SEQ_W-1:0] run_seq_reg;
  reg [LEN_W-1:0] run_left_reg;
  reg run_lossy_reg;
  reg [`GSF_WINDOW-1:0] run_mask_reg;

  reg e1_valid_reg;
  reg e1_lost_reg;
  reg [FLOW_W-1:0] e1_flow_reg;
  reg [BANK_W-1:0] e1_bank_reg;

  wire [BANK_W-1:0] win_bank = win_index[BANK_W-1:0];
  wire [OUT_CW-1:0] out_count;
  wire step_lost = run_lossy_reg && !run_mask_reg[0];
  wire [BANK_W-1:0] step_bank = run_seq_reg[BANK_W-1:0];
  wire step_bank_busy = win_we && (win_bank == step_bank);
  wire [OUT_CW:0] out_claim = {1'b0, out_count} + {{OUT_CW{1'b0}}, e1_valid_reg};
  wire out_room = out_claim < OUT_DEPTH;

  // A lost step raises acct one cycle later, so it waits while the next
  // update is an arrival that may raise acct in the same cycle. Arrivals
  // writing a bank go before a release read of that bank.
  wire step = run_valid_reg && out_room && (step_lost ? !hold_lost : !step_bank_busy);
  wire step_read = step && !step_lost;
  wire run_last = step && (run_left_reg == LEN_ONE);
  assign run_pop = (!run_valid_reg || run_last) && !run_empty;

  always @(posedge clk) begin
    if (!rst_n) begin
      run_valid_reg <= 1'b0;
    end else if (run_pop) begin
      run_valid_reg <= 1'b1;
    end else if (run_last) begin
      run_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (run_pop) begin
      run_flow_reg  <= run_head[FLOW_W-1:0];
      run_seq_reg   <= run_head[FLOW_W+:SEQ_W];
      run_left_reg  <= run_head[FLOW_W+SEQ_W+:LEN_W];
      run_lossy_reg <= run_head[RUN_W-1];
    end else if (step) begin
      run_seq_reg  <= run_seq_reg + SEQ_ONE;
      run_left_reg <= run_left_reg - LEN_ONE;
    end
    if (mask_load) begin
      run_mask_reg <= mask_data;
    end else if (step && run_lossy_reg) begin
      run_mask_reg <= run_mask_reg >> 1;
    end
  end

  assign lossy_done = run_last && run_lossy_reg;

  // ----------------------------------------------------------------------------
  // Window banks
  // ----------------------------------------------------------------------------
  // Bank reads return at a fixed latency that E1 already tracks
  /* verilator lint_off UNUSEDSIGNAL */
  wire [      BANKS-1:0] bank_rvalid;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [BANKS*ENT_W-1:0] bank_rdata;
  wire [      BANKS-1:0] bank_rd_uncorr;
  wire [      BANKS-1:0] bank_err_corr;
  wire [      BANKS-1:0] bank_err_uncorr;

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      wire write_here = win_we && (win_bank == bank);
      wire read_here = step_read && (step_bank == bank);
      wire [FLOW_W+ROW_W-1:0] write_addr = {win_flow, win_index[WIN_W-1:BANK_W]};
      wire [FLOW_W+ROW_W-1:0] read_addr = {run_flow_reg, run_seq_reg[WIN_W-1:BANK_W]};
      /* verilator lint_off UNUSEDSIGNAL */
      wire rd_corr;
      /* verilator lint_on UNUSEDSIGNAL */

      gsf_ram_1p #(
          .DEPTH (BANK_DEPTH),
          .DATA_W(ENT_W)
      ) u_window_ram (
          .clk          (clk),
          .rst_n        (rst_n),
          .req          (write_here || read_here),
          .we           (write_here),
          .addr         (write_here ? write_addr : read_addr),
          .wdata        (win_ent),
          .rvalid       (bank_rvalid[bank]),
          .rdata        (bank_rdata[bank*ENT_W+:ENT_W]),
          .rd_err_corr  (rd_corr),
          .rd_err_uncorr(bank_rd_uncorr[bank]),
          .scrub_en     (scrub_en),
          .err_corr     (bank_err_corr[bank]),
          .err_uncorr   (bank_err_uncorr[bank])
      );
    end
  endgenerate

  // ----------------------------------------------------------------------------
  // Release
  // ----------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      e1_valid_reg <= 1'b0;
    end else begin
      e1_valid_reg <= step;
    end
  end

  always @(posedge clk) begin
    if (step) begin
      e1_lost_reg <= step_lost;
      e1_flow_reg <= run_flow_reg;
      e1_bank_reg <= step_bank;
    end
  end

  // A window entry that fails decoding is released as lost and its slot leaks
  wire [ENT_W-1:0] e1_ent = bank_rdata[e1_bank_reg*ENT_W+:ENT_W];
  wire e1_bad = !e1_lost_reg && bank_rd_uncorr[e1_bank_reg];
  wire e1_gone = e1_lost_reg || e1_bad;

  wire [`GSF_NODE_W-1:0] e1_src = {
    {(`GSF_NODE_W - NODE_IW) {1'b0}}, e1_flow_reg[FLOW_W-1:CLASS_IW]
  };
  wire [`GSF_CLASS_W-1:0] e1_class = {
    {(`GSF_CLASS_W - CLASS_IW) {1'b0}}, e1_flow_reg[CLASS_IW-1:0]
  };
  wire [RDW-1:0] e1_desc = {
    e1_gone,
    e1_gone ? {ENT_W - SW{1'b0}} : e1_ent[ENT_W-1:SW],
    e1_class,
    e1_src,
    e1_gone ? {SW{1'b0}} : e1_ent[SW-1:0]
  };

  wire out_empty;

  gsf_fifo #(
      .WIDTH(RDW),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (e1_valid_reg),
      .push_data(e1_desc),
      .full     (out_full),
      .pop      (m_rel_valid && m_rel_ready),
      .pop_data (m_rel_desc),
      .empty    (out_empty),
      .count    (out_count)
  );

  assign m_rel_valid = !out_empty;
  assign leave_valid = e1_valid_reg;
  assign leave_flow  = e1_flow_reg;
  assign declared    = e1_valid_reg && e1_lost_reg;
  assign ecc_corr    = |bank_err_corr;
  assign ecc_uncorr  = |bank_err_uncorr;

endmodule
