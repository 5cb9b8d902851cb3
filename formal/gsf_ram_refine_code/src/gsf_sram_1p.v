// ============================================================================
// gsf_sram_1p.v
// Single-port raw storage, model or macro tiles
// ============================================================================

// With GSF_SRAM_MACROS defined the array is built from SG13G2 macros, tiled
// in depth and width. Otherwise the behavioral model is used, so the error
// injection path is u_model.flip_bit().
module gsf_sram_1p #(
    parameter DEPTH = 1024,
    parameter WIDTH = 32
) (
    input  wire                     clk,
    input  wire                     en,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] addr,
    input  wire [        WIDTH-1:0] wdata,
    output wire [        WIDTH-1:0] rdata
);

`ifdef GSF_SRAM_MACROS

  `include "gsf_sram_macros.vh"

  // ----------------------------------------------------------------------------
  // Tile geometry
  // ----------------------------------------------------------------------------
  localparam SELECT = sram_select(0, DEPTH, WIDTH);
  localparam MACRO_DEPTH = sram_1p_depth(SELECT);
  localparam MACRO_WIDTH = sram_1p_width(SELECT);
  localparam MACRO_AW = $clog2(MACRO_DEPTH);
  localparam ADDR_W = $clog2(DEPTH);
  localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;
  localparam PAD_W = COLUMNS * MACRO_WIDTH;

  wire [     PAD_W-1:0] wdata_pad;
  wire [  MACRO_AW-1:0] macro_addr;
  wire [     ROW_W-1:0] row;
  reg  [     ROW_W-1:0] row_reg;
  wire [ROWS*PAD_W-1:0] rdata_rows;

  generate
    if (ROWS > 1) begin : gen_rows
      assign macro_addr = addr[MACRO_AW-1:0];
      assign row = addr[ADDR_W-1:MACRO_AW];
    end else if (MACRO_AW > ADDR_W) begin : gen_short
      assign macro_addr = {{(MACRO_AW - ADDR_W) {1'b0}}, addr};
      assign row = 1'b0;
    end else begin : gen_one_row
      assign macro_addr = addr;
      assign row = 1'b0;
    end

    if (PAD_W > WIDTH) begin : gen_pad
      assign wdata_pad = {{(PAD_W - WIDTH) {1'b0}}, wdata};
    end else begin : gen_no_pad
      assign wdata_pad = wdata;
    end
  endgenerate

  // Output row of the last read
  always @(posedge clk) begin
    if (en && !we) begin
      row_reg <= row;
    end
  end

  // ----------------------------------------------------------------------------
  // Macro array
  // ----------------------------------------------------------------------------
  genvar r;
  genvar c;
  generate
    for (r = 0; r < ROWS; r = r + 1) begin : gen_row
      for (c = 0; c < COLUMNS; c = c + 1) begin : gen_column
        gsf_sram_1p_macro #(
            .SELECT     (SELECT),
            .MACRO_DEPTH(MACRO_DEPTH),
            .MACRO_WIDTH(MACRO_WIDTH)
        ) u_macro (
            .clk  (clk),
            .en   (en && (row == r)),
            .we   (we),
            .addr (macro_addr),
            .wdata(wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .rdata(rdata_rows[r*PAD_W+c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end
  endgenerate

  // Pad columns of the last macro column are written as zero and never read
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PAD_W-1:0] rdata_pad = rdata_rows[row_reg*PAD_W+:PAD_W];
  /* verilator lint_on UNUSEDSIGNAL */
  assign rdata = rdata_pad[WIDTH-1:0];

`else

  gsf_sram_1p_model #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_model (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

`endif

endmodule
