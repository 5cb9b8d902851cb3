// ============================================================================
// gsf_reseq_timer.v
// Resequencer loss timers in deadline order
// ============================================================================
`include "gsf_defs.vh"

module gsf_reseq_timer #(
    parameter FLOWS  = 64,
    parameter FLOW_W = $clog2(FLOWS)
) (
    input wire              clk,
    input wire              rst_n,
    input wire              init_busy,
    input wire [FLOW_W-1:0] init_flow,
    input wire              scrub_en,

    // Configuration
    input wire [15:0] cfg_loss_timeout,

    // Timers armed at write-back and taken by expiries
    input  wire              push,
    input  wire [FLOW_W-1:0] push_flow,
    input  wire              pop,
    output wire              expired,
    output wire [FLOW_W-1:0] head_flow,

    // Errors
    output wire ecc_corr,
    output wire ecc_uncorr
);

  // Timer entry {flow, arm time}
  localparam TIME_W = 16;
  localparam TM_W = FLOW_W + TIME_W;

  // ----------------------------------------------------------------------------
  // Free-running time
  // ----------------------------------------------------------------------------
  reg [TIME_W-1:0] now_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      now_reg <= {TIME_W{1'b0}};
    end else begin
      now_reg <= now_reg + 1'b1;
    end
  end

  // ----------------------------------------------------------------------------
  // Timer FIFO
  // ----------------------------------------------------------------------------
  // Every deadline is the arm time plus one timeout, so arm order is
  // deadline order and only the head is compared
  reg  [  FLOW_W:0] count_reg;
  reg  [FLOW_W-1:0] wr_reg;
  reg  [FLOW_W-1:0] rd_reg;
  reg               fetch_reg;
  reg               head_valid_reg;
  reg  [  TM_W-1:0] head_reg;

  wire              fetch = !push && !head_valid_reg && !fetch_reg && (count_reg != 0);
  wire              rvalid;
  wire [  TM_W-1:0] rdata;
  /* verilator lint_off UNUSEDSIGNAL */
  wire              rd_corr;
  wire              rd_uncorr;
  /* verilator lint_on UNUSEDSIGNAL */

  // The code word is registered off the macro for the write-back, because
  // the macro's clock-to-out left no time to decode into it
  gsf_ram_1p #(
      .DEPTH    (FLOWS),
      .DATA_W   (TM_W),
      .READ_CODE(1)
  ) u_timer_ram (
      .clk          (clk),
      .rst_n        (rst_n),
      .req          (init_busy || push || fetch),
      .we           (init_busy || push),
      .addr         (init_busy ? init_flow : push ? wr_reg : rd_reg),
      .wdata        (init_busy ? {TM_W{1'b0}} : {push_flow, now_reg}),
      .rvalid       (rvalid),
      .rdata        (rdata),
      .rd_err_corr  (rd_corr),
      .rd_err_uncorr(rd_uncorr),
      .scrub_en     (scrub_en),
      .err_corr     (ecc_corr),
      .err_uncorr   (ecc_uncorr)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg      <= {(FLOW_W + 1) {1'b0}};
      wr_reg         <= {FLOW_W{1'b0}};
      rd_reg         <= {FLOW_W{1'b0}};
      fetch_reg      <= 1'b0;
      head_valid_reg <= 1'b0;
    end else begin
      fetch_reg <= fetch;
      if (push) begin
        wr_reg <= wr_reg + 1'b1;
      end
      if (fetch) begin
        rd_reg <= rd_reg + 1'b1;
      end
      if (push && !fetch) begin
        count_reg <= count_reg + 1'b1;
      end else if (fetch && !push) begin
        count_reg <= count_reg - 1'b1;
      end
      if (rvalid) begin
        head_valid_reg <= 1'b1;
      end else if (pop) begin
        head_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rvalid) begin
      head_reg <= rdata;
    end
  end

  // ----------------------------------------------------------------------------
  // Expiry
  // ----------------------------------------------------------------------------
  // The loss timeout is registered here because it comes from the register
  // file across the die and steers the issue choice and the flow state RAM
  reg  [TIME_W-1:0] loss_timeout_reg;
  wire [TIME_W-1:0] head_time = head_reg[TIME_W-1:0];
  wire [TIME_W-1:0] elapsed = now_reg - head_time;

  always @(posedge clk) begin
    if (!rst_n) begin
      loss_timeout_reg <= {TIME_W{1'b1}};
    end else begin
      loss_timeout_reg <= cfg_loss_timeout;
    end
  end

  assign head_flow = head_reg[TIME_W+:FLOW_W];
  assign expired   = head_valid_reg && (elapsed >= loss_timeout_reg);

endmodule
