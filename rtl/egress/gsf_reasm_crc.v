// ============================================================================
// gsf_reasm_crc.v
// Reassembly CRC pass: half reads and cell CRC
// ============================================================================
`include "gsf_defs.vh"

module gsf_reasm_crc (
    input wire clk,
    input wire rst_n,
    input wire open,

    // Released cells
    input  wire                    s_rel_valid,
    output wire                    s_rel_ready,
    input  wire [`GSF_RDESC_W-1:0] s_rel_desc,

    // Buffer reads
    output wire                   crc_rd_valid,
    input  wire                   crc_rd_ready,
    output wire [`GSF_SLOT_W-1:0] crc_rd_slot,
    output wire                   crc_rd_half,
    input  wire                   crc_rsp_valid,
    input  wire                   crc_rsp_uncorr,
    input  wire [`GSF_HALF_W-1:0] crc_rsp_data,

    // Cells with their CRC {bad, left only, cell CRC, release descriptor}
    output wire                                 m_res_valid,
    output wire [`GSF_RDESC_W+`GSF_CRC32_W+1:0] m_res_data,
    input  wire                                 m_res_pop
);

  localparam HW = `GSF_HALF_W;
  localparam BW = `GSF_BCNT_W;
  localparam RDW = `GSF_RDESC_W;
  localparam CRC_W = `GSF_CRC32_W;
  localparam RES_W = 2 + CRC_W + RDW;
  localparam RES_DEPTH = 3;
  localparam RES_CW = $clog2(RES_DEPTH + 1);

  localparam [BW-1:0] HALF_BYTES = `GSF_HALF_BYTES;

  // ----------------------------------------------------------------------------
  // Buffer reads
  // ----------------------------------------------------------------------------
  reg               cell_valid_reg;
  reg  [   RDW-1:0] cell_reg;
  reg               cell_half_reg;
  reg  [RES_CW-1:0] stage_cells_reg;
  reg               tag_valid_reg;
  reg               tag_half_reg;
  reg               tag_last_reg;
  reg  [   RDW-1:0] tag_cell_reg;
  reg  [ CRC_W-1:0] part_crc_reg;
  reg               part_bad_reg;

  wire              res_push;
  wire [ RES_W-1:0] res_push_data;
  wire              res_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  wire              res_full;
  wire [RES_CW-1:0] res_count;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [    BW-1:0] cell_bcnt = cell_reg[`GSF_RD_BCNT];
  wire              cell_lost = cell_reg[`GSF_RD_LOST];
  wire              cell_two = cell_bcnt > HALF_BYTES;
  wire              cell_read_go = crc_rd_valid && crc_rd_ready;
  wire              cell_read_last = cell_read_go && (cell_half_reg || !cell_two);

  // A lost cell has no slot to read and waits for a cycle without a response
  wire              cell_skip = cell_valid_reg && cell_lost && !tag_valid_reg;
  wire              cell_done = cell_read_last || cell_skip;

  assign crc_rd_valid = cell_valid_reg && !cell_lost;
  assign crc_rd_slot  = cell_reg[`GSF_RD_SLOT];
  assign crc_rd_half  = cell_half_reg;
  assign s_rel_ready  = open && (!cell_valid_reg || cell_done) && (stage_cells_reg < RES_DEPTH);

  wire cell_load = s_rel_valid && s_rel_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      cell_valid_reg  <= 1'b0;
      cell_half_reg   <= 1'b0;
      stage_cells_reg <= {RES_CW{1'b0}};
      tag_valid_reg   <= 1'b0;
    end else begin
      if (cell_load) begin
        cell_valid_reg <= 1'b1;
      end else if (cell_done) begin
        cell_valid_reg <= 1'b0;
      end
      if (cell_load || cell_done) begin
        cell_half_reg <= 1'b0;
      end else if (cell_read_go) begin
        cell_half_reg <= 1'b1;
      end
      stage_cells_reg <= stage_cells_reg + {{(RES_CW - 1) {1'b0}}, cell_load} -
                         {{(RES_CW - 1) {1'b0}}, m_res_pop};
      tag_valid_reg <= cell_read_go;
    end
  end

  always @(posedge clk) begin
    if (cell_load) begin
      cell_reg <= s_rel_desc;
    end
    if (cell_read_go) begin
      tag_half_reg <= cell_half_reg;
      tag_last_reg <= cell_read_last;
      tag_cell_reg <= cell_reg;
    end
  end

  // Bytes past the byte count are zero, so every cell feeds 56 bytes
  wire [BW-1:0] tag_bcnt = tag_cell_reg[`GSF_RD_BCNT];
  wire [BW-1:0] tag_base = tag_half_reg ? HALF_BYTES : {BW{1'b0}};
  reg [HW-1:0] half_masked;
  integer byte_index;
  always @(*) begin
    for (byte_index = 0; byte_index < `GSF_HALF_BYTES; byte_index = byte_index + 1) begin
      half_masked[byte_index*8+:8] = crc_rsp_data[byte_index*8+:8] &
          {8{(tag_base + byte_index[BW-1:0]) < tag_bcnt}};
    end
  end

  wire [CRC_W-1:0] half_crc;

  gsf_crc32 #(
      .DATA_W(HW)
  ) u_half_crc (
      .crc_in (tag_half_reg ? part_crc_reg : {CRC_W{1'b0}}),
      .data   (half_masked),
      .crc_out(half_crc)
  );

  always @(posedge clk) begin
    if (crc_rsp_valid) begin
      part_crc_reg <= half_crc;
      part_bad_reg <= crc_rsp_uncorr;
    end
  end

  wire rsp_bad = crc_rsp_uncorr || (tag_half_reg && part_bad_reg);

  assign res_push = (crc_rsp_valid && tag_last_reg) || cell_skip;
  assign res_push_data = cell_skip ? {2'b00, {CRC_W{1'b0}}, cell_reg} :
                                     {rsp_bad, !tag_half_reg, half_crc, tag_cell_reg};

  gsf_fifo #(
      .WIDTH(RES_W),
      .DEPTH(RES_DEPTH)
  ) u_res_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (res_push),
      .push_data(res_push_data),
      .full     (res_full),
      .pop      (m_res_pop),
      .pop_data (m_res_data),
      .empty    (res_empty),
      .count    (res_count)
  );

  assign m_res_valid = !res_empty;

endmodule
