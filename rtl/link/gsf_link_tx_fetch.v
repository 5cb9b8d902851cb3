// ============================================================================
// gsf_link_tx_fetch.v
// Link transmitter half-cell fetch and prepared cell
// ============================================================================
`include "gsf_defs.vh"

module gsf_link_tx_fetch (
    input wire clk,
    input wire rst_n,

    // Launch control
    input  wire running,
    input  wire prep_flush,
    input  wire prep_block,
    input  wire source_ok,
    input  wire launch_mark,
    input  wire launch,
    output wire prep_ready,
    output wire prep_zero,
    output wire prep_uncorr_now,

    // Cell in transmission
    input  wire       cur_active,
    input  wire [3:0] cur_word,
    input  wire [3:0] word_next,
    input  wire       cur_r_sent,
    input  wire       cur_zero,
    input  wire       cell_step,
    output wire       cur_uncorr,

    // Ingress buffer half reads
    output wire                   rd_issue,
    output wire                   r_read,
    output wire                   rd_out,
    input  wire                   buf_rsp_valid,
    input  wire                   buf_rsp_uncorr,
    input  wire [`GSF_HALF_W-1:0] buf_rsp_data,

    // Half buffers
    output wire                   lbuf_valid,
    output wire                   rbuf_valid,
    output wire [`GSF_HALF_W-1:0] lbuf,
    output wire [`GSF_HALF_W-1:0] rbuf
);

  localparam HW = `GSF_HALF_W;

  // Cell word indices
  localparam [3:0] WORD_L_LAST = 4'd8;
  localparam [3:0] WORD_R_FIRST = 4'd9;
  localparam [3:0] WORD_LAST = 4'd15;

  // Cycles from an L read to the word 0 that may rely on it
  localparam [2:0] FETCH_WAIT = 3'd6;

  // Owner of the buffer read in flight
  localparam [1:0] TAG_NONE = 2'd0;
  localparam [1:0] TAG_PREP = 2'd1;
  localparam [1:0] TAG_CUR = 2'd2;

  // ----------------------------------------------------------------------------
  // Registers
  // ----------------------------------------------------------------------------
  reg           prep_valid_reg;
  reg           prep_zero_reg;
  reg           prep_uncorr_reg;
  reg  [   2:0] prep_age_reg;

  reg           rd_out_reg;
  reg           rd_half_reg;
  reg  [   1:0] rd_tag_reg;
  reg           lbuf_valid_reg;
  reg           rbuf_valid_reg;
  reg  [HW-1:0] lbuf_reg;
  reg  [HW-1:0] rbuf_reg;

  // ----------------------------------------------------------------------------
  // Read choice
  // ----------------------------------------------------------------------------
  wire          lbuf_in_use;
  wire          rd_free;
  wire          prep_go;
  wire          l_read;
  wire          rsp_live;
  wire          rsp_l;
  wire          rsp_r;

  assign lbuf_in_use = cur_active && (cur_word < WORD_L_LAST);
  assign rd_free = !rd_out_reg || buf_rsp_valid;
  assign r_read = running && cur_active && !cur_r_sent && !cur_zero && rd_free &&
      (cur_word < WORD_R_FIRST);
  assign prep_go = running && !prep_block && !prep_valid_reg && source_ok && !lbuf_in_use &&
      (launch_mark || (rd_free && !r_read));
  assign l_read = prep_go && !launch_mark;
  assign rd_issue = r_read || l_read;

  assign rsp_live = buf_rsp_valid && (rd_tag_reg != TAG_NONE);
  assign rsp_l = rsp_live && !rd_half_reg;
  assign rsp_r = rsp_live && rd_half_reg;
  assign prep_uncorr_now = prep_uncorr_reg ||
      (rsp_live && buf_rsp_uncorr && (rd_tag_reg == TAG_PREP));
  assign prep_ready = prep_valid_reg &&
      (prep_zero_reg || lbuf_valid_reg || (prep_age_reg >= FETCH_WAIT));
  assign cur_uncorr = rsp_live && buf_rsp_uncorr && (rd_tag_reg == TAG_CUR);

  // ----------------------------------------------------------------------------
  // Prepared cell
  // ----------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n || !running || prep_flush || launch) begin
      prep_valid_reg  <= 1'b0;
      prep_zero_reg   <= 1'b0;
      prep_uncorr_reg <= 1'b0;
      prep_age_reg    <= 3'd0;
    end else if (prep_go) begin
      prep_valid_reg  <= 1'b1;
      prep_zero_reg   <= launch_mark;
      prep_uncorr_reg <= 1'b0;
      prep_age_reg    <= 3'd1;
    end else if (prep_valid_reg) begin
      prep_uncorr_reg <= prep_uncorr_now;
      if (prep_uncorr_now) begin
        prep_zero_reg <= 1'b1;
      end
      if (prep_age_reg != 3'd7) begin
        prep_age_reg <= prep_age_reg + 3'd1;
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Buffer reads, one in flight
  // ----------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_out_reg  <= 1'b0;
      rd_half_reg <= 1'b0;
      rd_tag_reg  <= TAG_NONE;
    end else begin
      if (rd_issue) begin
        rd_out_reg  <= 1'b1;
        rd_half_reg <= r_read ? `GSF_HALF_R : `GSF_HALF_L;
        rd_tag_reg  <= r_read ? TAG_CUR : prep_flush ? TAG_NONE : TAG_PREP;
      end else if (buf_rsp_valid) begin
        rd_out_reg <= 1'b0;
        rd_tag_reg <= TAG_NONE;
      end else if (!running || (prep_flush && (rd_tag_reg == TAG_PREP))) begin
        rd_tag_reg <= TAG_NONE;
      end else if (launch) begin
        rd_tag_reg <= (rd_tag_reg == TAG_PREP) ? TAG_CUR : TAG_NONE;
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Half buffers
  // ----------------------------------------------------------------------------
  // lbuf belongs to the cell in transmission until its word 8 goes out and
  // to the prepared cell after that.
  wire l_done;
  wire r_done;
  wire l_drop;

  assign l_done = cell_step && (word_next == WORD_L_LAST);
  assign r_done = cell_step && (word_next == WORD_LAST);
  assign l_drop = !running || (prep_flush && !lbuf_in_use);

  always @(posedge clk) begin
    if (!rst_n) begin
      lbuf_valid_reg <= 1'b0;
      rbuf_valid_reg <= 1'b0;
    end else begin
      if (l_drop || l_done) begin
        lbuf_valid_reg <= 1'b0;
      end else if (rsp_l) begin
        lbuf_valid_reg <= 1'b1;
      end
      if (!running || r_done || launch) begin
        rbuf_valid_reg <= 1'b0;
      end else if (rsp_r) begin
        rbuf_valid_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rsp_l) begin
      lbuf_reg <= buf_rsp_data;
    end
    if (rsp_r) begin
      rbuf_reg <= buf_rsp_data;
    end
  end

  // ----------------------------------------------------------------------------
  // Outputs
  // ----------------------------------------------------------------------------
  assign prep_zero  = prep_zero_reg;
  assign rd_out     = rd_out_reg;
  assign lbuf_valid = lbuf_valid_reg;
  assign rbuf_valid = rbuf_valid_reg;
  assign lbuf       = lbuf_reg;
  assign rbuf       = rbuf_reg;

endmodule
