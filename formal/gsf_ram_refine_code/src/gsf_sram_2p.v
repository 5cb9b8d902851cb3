// ============================================================================
// gsf_sram_2p.v
// Two-port raw storage, model or macro tiles
// ============================================================================

// With GSF_SRAM_MACROS defined the array is built from SG13G2 two-port
// macros, tiled in depth and width. Otherwise the behavioral model is used,
// so the error injection path is u_model.flip_bit().
module gsf_sram_2p #(
    parameter DEPTH = 64,
    parameter WIDTH = 32
) (
    input  wire                     clk,
    input  wire                     rd_en,
    input  wire [$clog2(DEPTH)-1:0] rd_addr,
    output wire [        WIDTH-1:0] rd_data,
    input  wire                     wr_en,
    input  wire [$clog2(DEPTH)-1:0] wr_addr,
    input  wire [        WIDTH-1:0] wr_data
);

`ifdef GSF_SRAM_MACROS

  `include "gsf_sram_macros.vh"

  // ----------------------------------------------------------------------------
  // Tile geometry
  // ----------------------------------------------------------------------------
  localparam SELECT = sram_select(1, DEPTH, WIDTH);
  localparam MACRO_DEPTH = sram_2p_depth(SELECT);
  localparam MACRO_WIDTH = sram_2p_width(SELECT);
  localparam MACRO_AW = $clog2(MACRO_DEPTH);
  localparam ADDR_W = $clog2(DEPTH);
  localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;
  localparam PAD_W = COLUMNS * MACRO_WIDTH;

  wire [     PAD_W-1:0] wr_data_pad;
  wire [  MACRO_AW-1:0] macro_rd_addr;
  wire [  MACRO_AW-1:0] macro_wr_addr;
  wire [     ROW_W-1:0] rd_row;
  wire [     ROW_W-1:0] wr_row;
  reg  [     ROW_W-1:0] rd_row_reg;
  wire [ROWS*PAD_W-1:0] rd_data_rows;

  generate
    if (ROWS > 1) begin : gen_rows
      assign macro_rd_addr = rd_addr[MACRO_AW-1:0];
      assign macro_wr_addr = wr_addr[MACRO_AW-1:0];
      assign rd_row = rd_addr[ADDR_W-1:MACRO_AW];
      assign wr_row = wr_addr[ADDR_W-1:MACRO_AW];
    end else if (MACRO_AW > ADDR_W) begin : gen_short
      assign macro_rd_addr = {{(MACRO_AW - ADDR_W) {1'b0}}, rd_addr};
      assign macro_wr_addr = {{(MACRO_AW - ADDR_W) {1'b0}}, wr_addr};
      assign rd_row = 1'b0;
      assign wr_row = 1'b0;
    end else begin : gen_one_row
      assign macro_rd_addr = rd_addr;
      assign macro_wr_addr = wr_addr;
      assign rd_row = 1'b0;
      assign wr_row = 1'b0;
    end

    if (PAD_W > WIDTH) begin : gen_pad
      assign wr_data_pad = {{(PAD_W - WIDTH) {1'b0}}, wr_data};
    end else begin : gen_no_pad
      assign wr_data_pad = wr_data;
    end
  endgenerate

  // Output row of the last read
  always @(posedge clk) begin
    if (rd_en) begin
      rd_row_reg <= rd_row;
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
        gsf_sram_2p_macro #(
            .SELECT     (SELECT),
            .MACRO_DEPTH(MACRO_DEPTH),
            .MACRO_WIDTH(MACRO_WIDTH)
        ) u_macro (
            .clk    (clk),
            .rd_en  (rd_en && (rd_row == r)),
            .rd_addr(macro_rd_addr),
            .rd_data(rd_data_rows[r*PAD_W+c*MACRO_WIDTH+:MACRO_WIDTH]),
            .wr_en  (wr_en && (wr_row == r)),
            .wr_addr(macro_wr_addr),
            .wr_data(wr_data_pad[c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end
  endgenerate

  // Pad columns of the last macro column are written as zero and never read
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PAD_W-1:0] rd_data_pad = rd_data_rows[rd_row_reg*PAD_W+:PAD_W];
  /* verilator lint_on UNUSEDSIGNAL */
  assign rd_data = rd_data_pad[WIDTH-1:0];

`else

  gsf_sram_2p_model #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_model (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data)
  );

`endif

endmodule
