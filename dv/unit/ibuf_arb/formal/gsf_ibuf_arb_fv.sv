// ============================================================================
// gsf_ibuf_arb_fv.sv
// Formal harness for the transmitter read deadline
// ============================================================================
`include "gsf_defs.vh"

module gsf_ibuf_arb_fv #(
    parameter LINKS      = 6,
    parameter IBUF_CELLS = 64
) (
    input wire                         clk,
    input wire                         seg_wr_valid,
    input wire [      `GSF_SLOT_W-1:0] seg_wr_slot,
    input wire                         seg_wr_half,
    input wire                         pc_wr_valid,
    input wire [      `GSF_SLOT_W-1:0] pc_wr_slot,
    input wire                         pc_wr_half,
    input wire [            LINKS-1:0] tx_rd_valid,
    input wire [LINKS*`GSF_SLOT_W-1:0] tx_rd_slot,
    input wire [            LINKS-1:0] tx_rd_half
);

  localparam DEADLINE = `GSF_TX_READ_DEADLINE;

  // Reset in the first cycle only
  reg first_reg = 1'b1;
  always @(posedge clk) first_reg <= 1'b0;
  wire rst_n = !first_reg;

  wire [LINKS-1:0] tx_rsp_valid;

  /* verilator lint_off PINCONNECTEMPTY */
  gsf_ibuf_arb #(
      .LINKS     (LINKS),
      .IBUF_CELLS(IBUF_CELLS)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .scrub_en     (1'b0),
      .seg_wr_valid (seg_wr_valid),
      .seg_wr_ready (),
      .seg_wr_slot  (seg_wr_slot),
      .seg_wr_half  (seg_wr_half),
      .seg_wr_data  ({`GSF_HALF_W{1'b0}}),
      .pc_wr_valid  (pc_wr_valid),
      .pc_wr_ready  (),
      .pc_wr_slot   (pc_wr_slot),
      .pc_wr_half   (pc_wr_half),
      .pc_wr_data   ({`GSF_HALF_W{1'b0}}),
      .tx_rd_valid  (tx_rd_valid),
      .tx_rd_slot   (tx_rd_slot),
      .tx_rd_half   (tx_rd_half),
      .tx_rsp_valid (tx_rsp_valid),
      .tx_rsp_uncorr(),
      .tx_rsp_data  (),
      .ecc_corr     (),
      .ecc_uncorr   ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ----------------------------------------------------------------------------
  // Per-link reads in flight, their ages and the half of the newest
  // ----------------------------------------------------------------------------
  genvar link;
  generate
    for (link = 0; link < LINKS; link = link + 1) begin : gen_link
      reg  [1:0] outstanding = 2'd0;
      reg  [3:0] age0 = 4'd0;
      reg  [3:0] age1 = 4'd0;
      reg        last_half = 1'b0;
      wire [1:0] left = outstanding - {1'b0, tx_rsp_valid[link]};

      always @(posedge clk) begin
        if (!rst_n) begin
          outstanding <= 2'd0;
        end else begin
          outstanding <= left + {1'b0, tx_rd_valid[link]};
          if (tx_rd_valid[link]) last_half <= tx_rd_half[link];
          case ({
            tx_rd_valid[link], tx_rsp_valid[link]
          })
            2'b10: begin
              if (outstanding == 2'd0) age0 <= 4'd1;
              else begin
                age0 <= age0 + 4'd1;
                age1 <= 4'd1;
              end
            end
            2'b01: age0 <= age1 + 4'd1;
            2'b11: begin
              if (outstanding == 2'd1) age0 <= 4'd1;
              else begin
                age0 <= age1 + 4'd1;
                age1 <= 4'd1;
              end
            end
            default: begin
              if (age0 != 4'hF) age0 <= age0 + 4'd1;
              if (age1 != 4'hF) age1 <= age1 + 4'd1;
            end
          endcase
        end
      end

      // Transmitter rules: no read during reset, at most two reads in flight,
      // and two reads in flight are for different halves
      always @(*) begin
        if (!rst_n) assume (!tx_rd_valid[link]);
        if (tx_rd_valid[link]) assume (left != 2'd2);
        if (tx_rd_valid[link] && (left == 2'd1)) assume (tx_rd_half[link] != last_half);
      end

      always @(posedge clk) begin
        if (rst_n) begin
          assert ((outstanding == 2'd0) || (age0 <= DEADLINE));
          assert (!tx_rsp_valid[link] || (outstanding != 2'd0));
        end
      end
    end
  endgenerate

endmodule
