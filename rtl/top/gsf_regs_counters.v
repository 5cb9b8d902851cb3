// ============================================================================
// gsf_regs_counters.v
// Event counters in SECDED RAM with pending accumulators
// ============================================================================
`include "gsf_defs.vh"

module gsf_regs_counters #(
    parameter COUNT   = 89,
    parameter INDEX_W = $clog2(COUNT)
) (
    input wire clk,
    input wire rst_n,

    // One increment per counter and cycle
    input wire [COUNT-1:0] inc,

    // Read issued in the APB setup phase, value two cycles later
    input  wire               rd_go,
    input  wire [INDEX_W-1:0] rd_index,
    output wire [       31:0] rd_value,

    // Clear in the APB access phase
    input wire               clr_go,
    input wire [INDEX_W-1:0] clr_index,

    // RAM scrub and reports
    input  wire scrub_en,
    output wire saturated,
    output wire err_uncorr
);

  // Pending accumulator width. The scan folds one counter per cycle except
  // in cycles taken by an APB read or clear, and an APB transfer takes at
  // least two cycles, so one counter is visited at least every
  // 2 * COUNT + 1 cycles: 179 in the small build (89 counters) and 219 in
  // the large (109). One event per cycle at most, so 8 bits never overflow.
  localparam PEND_W = 8;

  localparam integer LAST_INDEX = COUNT - 1;
  localparam [31:0] ALL_ONES = 32'hFFFF_FFFF;

  // Pipeline operations
  localparam [1:0] OP_SCAN = 2'd0;
  localparam [1:0] OP_READ = 2'd1;
  localparam [1:0] OP_CLEAR = 2'd2;

  // ----------------------------------------------------------------------------
  // Registers
  // ----------------------------------------------------------------------------
  reg [COUNT*PEND_W-1:0] pend_reg;
  reg [INDEX_W-1:0] scan_index_reg;
  reg first_pass_reg;

  reg s1_valid_reg;
  reg [1:0] s1_op_reg;
  reg [INDEX_W-1:0] s1_index_reg;
  reg [PEND_W-1:0] s1_add_reg;
  reg s1_fresh_reg;

  reg s2_valid_reg;
  reg [INDEX_W-1:0] s2_index_reg;
  reg [PEND_W-1:0] s2_add_reg;
  reg [31:0] s2_base_reg;

  reg w1_valid_reg;
  reg [INDEX_W-1:0] w1_index_reg;
  reg [31:0] w1_value_reg;

  reg [31:0] rd_base_reg;
  reg [PEND_W-1:0] rd_pend_reg;

  reg saturated_reg;

  // ----------------------------------------------------------------------------
  // Stage 0: operation choice
  // ----------------------------------------------------------------------------
  wire scan_go = !clr_go && !rd_go;
  wire [INDEX_W-1:0] s0_index = clr_go ? clr_index : rd_go ? rd_index : scan_index_reg;
  wire [1:0] s0_op = clr_go ? OP_CLEAR : rd_go ? OP_READ : OP_SCAN;
  wire [PEND_W-1:0] s0_pend = pend_reg[scan_index_reg*PEND_W+:PEND_W];

  // In the first pass after reset the RAM holds no counts yet. A counter the
  // scan has not reached reads as its pending count alone, and its word is
  // not read, because random contents would raise false ECC errors.
  wire s0_fresh = first_pass_reg && (s0_index >= scan_index_reg);
  wire s0_read = !clr_go && !s0_fresh;

  always @(posedge clk) begin
    if (!rst_n) begin
      scan_index_reg <= {INDEX_W{1'b0}};
      first_pass_reg <= 1'b1;
    end else if (scan_go) begin
      if (scan_index_reg == LAST_INDEX[INDEX_W-1:0]) begin
        scan_index_reg <= {INDEX_W{1'b0}};
        first_pass_reg <= 1'b0;
      end else begin
        scan_index_reg <= scan_index_reg + 1'b1;
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Pending accumulators
  // ----------------------------------------------------------------------------
  genvar k;
  generate
    for (k = 0; k < COUNT; k = k + 1) begin : gen_pend
      localparam [INDEX_W-1:0] INDEX = k;
      wire take = (scan_go && (scan_index_reg == INDEX)) || (clr_go && (clr_index == INDEX));
      wire [PEND_W-1:0] base = take ? {PEND_W{1'b0}} : pend_reg[k*PEND_W+:PEND_W];

      always @(posedge clk) begin
        if (!rst_n) begin
          pend_reg[k*PEND_W+:PEND_W] <= {PEND_W{1'b0}};
        end else begin
          pend_reg[k*PEND_W+:PEND_W] <= base + {{(PEND_W - 1) {1'b0}}, inc[k]};
        end
      end
    end
  endgenerate

  // ----------------------------------------------------------------------------
  // Counter RAM
  // ----------------------------------------------------------------------------
  wire [31:0] ram_rdata;
  wire        s2_write = s2_valid_reg;
  wire [32:0] s2_sum = {1'b0, s2_base_reg} + {{(33 - PEND_W) {1'b0}}, s2_add_reg};
  wire [31:0] s2_value = s2_sum[32] ? ALL_ONES : s2_sum[31:0];

  // Read-port flags cover the same errors as err_uncorr
  /* verilator lint_off PINCONNECTEMPTY */
  gsf_ram_2p #(
      .DEPTH (COUNT),
      .DATA_W(32)
  ) u_ram (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd_req       (s0_read),
      .rd_addr      (s0_index),
      .rvalid       (),
      .rdata        (ram_rdata),
      .rd_err_corr  (),
      .rd_err_uncorr(),
      .wr_req       (s2_write),
      .wr_addr      (s2_index_reg),
      .wr_data      (s2_value),
      .scrub_en     (scrub_en && !first_pass_reg),
      .err_corr     (),
      .err_uncorr   (err_uncorr)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ----------------------------------------------------------------------------
  // Stage 1: read data with forwarding
  // ----------------------------------------------------------------------------
  // The word written in this cycle (stage 2) or the last one is newer than
  // the RAM output, and a same-cycle read and write of one address returns
  // undefined data.
  wire fwd_s2 = s2_write && (s2_index_reg == s1_index_reg);
  wire fwd_w1 = w1_valid_reg && (w1_index_reg == s1_index_reg);
  wire [31:0] s1_ram = fwd_s2 ? s2_value : fwd_w1 ? w1_value_reg : ram_rdata;
  wire [31:0] s1_base = s1_fresh_reg ? 32'd0 : s1_ram;
  wire [PEND_W-1:0] s1_pend = pend_reg[s1_index_reg*PEND_W+:PEND_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
      s1_op_reg    <= OP_SCAN;
    end else begin
      s1_valid_reg <= 1'b1;
      s1_op_reg    <= s0_op;
    end
  end

  always @(posedge clk) begin
    s1_index_reg <= s0_index;
    s1_add_reg   <= scan_go ? s0_pend : {PEND_W{1'b0}};
    s1_fresh_reg <= s0_fresh;
  end

  // ----------------------------------------------------------------------------
  // Stage 2: fold and write
  // ----------------------------------------------------------------------------
  wire s1_writes = s1_valid_reg && (s1_op_reg != OP_READ);

  always @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_reg <= 1'b0;
      w1_valid_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_writes;
      w1_valid_reg <= s2_write;
    end
  end

  always @(posedge clk) begin
    s2_index_reg <= s1_index_reg;
    s2_add_reg   <= s1_add_reg;
    s2_base_reg  <= (s1_op_reg == OP_CLEAR) ? 32'd0 : s1_base;
    w1_index_reg <= s2_index_reg;
    w1_value_reg <= s2_value;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      saturated_reg <= 1'b0;
    end else begin
      saturated_reg <= s2_write && (s2_base_reg != ALL_ONES) && (s2_value == ALL_ONES);
    end
  end

  // ----------------------------------------------------------------------------
  // Read value
  // ----------------------------------------------------------------------------
  // The stage 1 word and pending count are registered before the add, which
  // keeps the RAM read, SECDED decode and forwarding apart from the sum and
  // the APB read mux. The snapshot is still the one of stage 1.
  always @(posedge clk) begin
    rd_base_reg <= s1_base;
    rd_pend_reg <= s1_pend;
  end

  wire [32:0] rd_sum = {1'b0, rd_base_reg} + {{(33 - PEND_W) {1'b0}}, rd_pend_reg};

  // ----------------------------------------------------------------------------
  // Outputs
  // ----------------------------------------------------------------------------
  assign rd_value  = rd_sum[32] ? ALL_ONES : rd_sum[31:0];
  assign saturated = saturated_reg;

endmodule
