// ============================================================================
// gsf_link_tx_frame.v
// Link transmitter header, CRC-16 and link words
// ============================================================================
`include "gsf_defs.vh"

module gsf_link_tx_frame #(
    parameter LINK_ID = 0
) (
    input wire clk,
    input wire rst_n,
    input wire port_rst_n,

    // Identity and training
    input wire [`GSF_IDLE_STATE_W-1:0] train_state,
    input wire [      `GSF_NODE_W-1:0] cfg_node_id,

    // Cells to launch and in transmission, of which only header fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`GSF_IDESC_W-1:0] launch_desc,
    input wire [ `GSF_LSEQ_W-1:0] launch_seq,
    input wire [`GSF_IDESC_W-1:0] cur_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [ `GSF_LSEQ_W-1:0] cur_seq,
    input wire                    cur_zero,
    input wire [             3:0] word_next,

    // Half buffers
    input wire                   lbuf_valid,
    input wire                   rbuf_valid,
    input wire [`GSF_HALF_W-1:0] lbuf,
    input wire [`GSF_HALF_W-1:0] rbuf,

    // Link control to send
    input wire [`GSF_LSEQ_W-1:0] lcw_tx_ack,
    input wire                   lcw_tx_nak,
    input wire [`GSF_LSEQ_W-1:0] lcw_tx_limit,

    // Word choice
    input  wire cell_step,
    input  wire lcw_go,
    input  wire launch,
    output wire underrun,

    // PCS transmit word
    output wire [31:0] pcs_tx_data,
    output wire        pcs_tx_ctl,
    input  wire        pcs_tx_ready
);

  localparam SEQ_W = `GSF_LSEQ_W;
  localparam COVER_W = 40;

  // Cell word indices
  localparam [3:0] WORD_HDR_HI = 4'd1;
  localparam [3:0] WORD_L_LAST = 4'd8;

  // ----------------------------------------------------------------------------
  // Header
  // ----------------------------------------------------------------------------
  // Header bits 47:0, everything except the CRC-16
  localparam HB_W = 48;

  function [HB_W-1:0] header;
    input ctrl;
    input [SEQ_W-1:0] seq;
    input [`GSF_NODE_W-1:0] dest;
    input [`GSF_NODE_W-1:0] source;
    input [`GSF_CLASS_W-1:0] class_id;
    input [`GSF_FSEQ_W-1:0] fseq;
    input [`GSF_POS_W-1:0] pos;
    input [`GSF_BCNT_W-1:0] bcnt;
    begin
      header                 = {HB_W{1'b0}};
      header[`GSF_HDR_DELIM] = ctrl ? `GSF_K_CTRL : `GSF_K_DATA;
      header[`GSF_HDR_LSEQ]  = seq;
      header[`GSF_HDR_DEST]  = dest;
      header[`GSF_HDR_SRC]   = source;
      header[`GSF_HDR_CLASS] = class_id;
      header[`GSF_HDR_FSEQ]  = fseq;
      header[`GSF_HDR_POS]   = pos;
      header[`GSF_HDR_BCNT]  = bcnt;
    end
  endfunction

  // Word 0 is taken from the launch header and word 1 from the cell header
  /* verilator lint_off UNUSEDSIGNAL */
  wire [HB_W-1:0] launch_hdr;
  wire [HB_W-1:0] cur_hdr;

  assign launch_hdr = header(
      launch_desc[`GSF_ID_CTRL],
      launch_seq,
      launch_desc[`GSF_ID_DEST],
      cfg_node_id,
      launch_desc[`GSF_ID_CLASS],
      launch_desc[`GSF_ID_FSEQ],
      launch_desc[`GSF_ID_POS],
      launch_desc[`GSF_ID_BCNT]
  );
  assign cur_hdr = header(
      cur_desc[`GSF_ID_CTRL],
      cur_seq,
      cur_desc[`GSF_ID_DEST],
      cfg_node_id,
      cur_desc[`GSF_ID_CLASS],
      cur_desc[`GSF_ID_FSEQ],
      cur_desc[`GSF_ID_POS],
      cur_desc[`GSF_ID_BCNT]
  );
  /* verilator lint_on UNUSEDSIGNAL */

  // ----------------------------------------------------------------------------
  // CRC-16
  // ----------------------------------------------------------------------------
  // The header bytes are followed by a zero payload in one update, so each
  // CRC bit is one XOR over header bits. The payload part comes with the
  // descriptor.
  wire [`GSF_CRC16_W-1:0] hdr_crc;
  wire [`GSF_CRC16_W-1:0] payload_crc;
  wire [`GSF_CRC16_W-1:0] cell_crc;

  gsf_crc16 #(
      .DATA_W(COVER_W + `GSF_PAYLOAD_W)
  ) u_hdr_crc (
      .crc_in (`GSF_CRC16_INIT),
      .data   ({{`GSF_PAYLOAD_W{1'b0}}, cur_hdr[`GSF_HDR_CRC_COVER]}),
      .crc_out(hdr_crc)
  );

  assign payload_crc = cur_zero ? {`GSF_CRC16_W{1'b0}} : cur_desc[`GSF_ID_CRC];
  assign cell_crc    = hdr_crc ^ payload_crc;

  // ----------------------------------------------------------------------------
  // Idle and link control words
  // ----------------------------------------------------------------------------
  wire [31:0] idle_word;
  wire [23:0] lcw_body;
  wire [ 7:0] lcw_crc;

  assign idle_word[7:0]   = `GSF_K_IDLE;
  assign idle_word[15:8]  = {{(8 - `GSF_IDLE_STATE_W) {1'b0}}, train_state};
  assign idle_word[23:16] = {{(8 - `GSF_NODE_W) {1'b0}}, cfg_node_id};
  assign idle_word[31:24] = {{(8 - `GSF_PLANE_W) {1'b0}}, LINK_ID[`GSF_PLANE_W-1:0]};

  assign lcw_body[7:0]    = `GSF_K_LCW;
  assign lcw_body[13:8]   = lcw_tx_ack;
  assign lcw_body[14]     = lcw_tx_nak;
  assign lcw_body[15]     = 1'b0;
  assign lcw_body[21:16]  = lcw_tx_limit;
  assign lcw_body[23:22]  = 2'b00;

  gsf_crc8 #(
      .DATA_W(24)
  ) u_lcw_crc (
      .crc_in (8'h00),
      .data   (lcw_body),
      .crc_out(lcw_crc)
  );

  // ----------------------------------------------------------------------------
  // Payload words
  // ----------------------------------------------------------------------------
  wire [ 2:0] l_index;
  wire [ 2:0] r_index;
  wire        next_in_l;
  wire [31:0] l_word;
  wire [31:0] r_word;
  wire        payload_step;
  wire        payload_missing;

  assign l_index = word_next[2:0] - 3'd2;
  assign r_index = word_next[2:0] - 3'd1;
  assign next_in_l = (word_next <= WORD_L_LAST);
  assign l_word = lbuf[l_index*32+:32];
  assign r_word = rbuf[r_index*32+:32];
  assign payload_step = cell_step && (word_next != WORD_HDR_HI);
  assign payload_missing = next_in_l ? !lbuf_valid : !rbuf_valid;
  assign underrun = payload_step && !cur_zero && payload_missing;

  reg [31:0] cell_word;

  always @(*) begin
    if (word_next == WORD_HDR_HI) begin
      cell_word = {cell_crc, cur_hdr[47:32]};
    end else if (cur_zero) begin
      cell_word = 32'd0;
    end else if (next_in_l) begin
      cell_word = l_word;
    end else begin
      cell_word = r_word;
    end
  end

  // ----------------------------------------------------------------------------
  // Output word
  // ----------------------------------------------------------------------------
  reg [31:0] word_reg;
  reg        word_ctl_reg;

  // The word also takes rst_n itself, a cycle ahead of the transmitter's
  // reset, so a reset of one cycle still leaves a zero word at its end.
  always @(posedge clk) begin
    if (!rst_n || !port_rst_n) begin
      word_reg     <= 32'd0;
      word_ctl_reg <= 1'b0;
    end else if (pcs_tx_ready) begin
      if (cell_step) begin
        word_reg     <= cell_word;
        word_ctl_reg <= 1'b0;
      end else if (lcw_go) begin
        word_reg     <= {lcw_crc, lcw_body};
        word_ctl_reg <= 1'b1;
      end else if (launch) begin
        word_reg     <= launch_hdr[31:0];
        word_ctl_reg <= 1'b1;
      end else begin
        word_reg     <= idle_word;
        word_ctl_reg <= 1'b1;
      end
    end
  end

  assign pcs_tx_data = word_reg;
  assign pcs_tx_ctl  = word_ctl_reg;

endmodule
