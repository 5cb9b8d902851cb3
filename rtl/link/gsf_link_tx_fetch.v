// ============================================================================
// gsf_link_tx_fetch.v
// Link transmitter half-cell fetch and prepared cell
// ============================================================================
`include "gsf_defs.vh"

module gsf_link_tx_fetch (
    input wire clk,
    input wire rst_n,

    // Launch control
    input  wire                   running,
    input  wire                   prep_flush,
    input  wire                   prep_block,
    input  wire                   source_ok,
    input  wire                   launch_mark,
    input  wire [`GSF_SLOT_W-1:0] launch_slot,
    input  wire                   launch,
    output wire                   prep_ready,
    output wire                   prep_zero,
    output wire                   prep_uncorr_now,

    // Cell in transmission
    input  wire       cur_active,
    input  wire [3:0] cur_word,
    input  wire [3:0] word_next,
    input  wire       cell_step,
    output wire       cur_uncorr,

    // Ingress buffer half reads
    output wire                   rd_valid,
    output wire [`GSF_SLOT_W-1:0] rd_slot,
    output wire                   rd_half,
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
  localparam [3:0] WORD_LAST = 4'd15;

  // Cycles from the choice of an L read to the word 0 that may rely on it:
  // the request register, the buffer's read deadline and the lbuf load
  localparam [2:0] FETCH_WAIT = 3'd7;

  // Owner of a buffer read in flight
  localparam [1:0] TAG_NONE = 2'd0;
  localparam [1:0] TAG_PREP = 2'd1;
  localparam [1:0] TAG_CUR = 2'd2;

  // ----------------------------------------------------------------------------
  // Registers
  // ----------------------------------------------------------------------------
  reg                    prep_valid_reg;
  reg                    prep_zero_reg;
  reg                    prep_uncorr_reg;
  reg                    prep_r_sent_reg;
  reg  [            2:0] prep_age_reg;

  reg                    rd_valid_reg;
  reg  [`GSF_SLOT_W-1:0] rd_slot_reg;
  reg                    rd_half_reg;
  reg  [            1:0] rd_count_reg;
  reg                    tag0_half_reg;
  reg                    tag1_half_reg;
  reg  [            1:0] tag0_owner_reg;
  reg  [            1:0] tag1_owner_reg;

  reg                    lbuf_valid_reg;
  reg                    rbuf_valid_reg;
  reg  [         HW-1:0] lbuf_reg;
  reg  [         HW-1:0] rbuf_reg;

  // ----------------------------------------------------------------------------
  // Read choice
  // ----------------------------------------------------------------------------
  // Both halves are read for the prepared cell, L once lbuf is free and R
  // once rbuf is free, and the request leaves from a register. A cell
  // launches only with its R read chosen, so R is never asked for later
  // than the launch cycle.
  wire                   lbuf_in_use;
  wire                   rbuf_in_use;
  wire                   rd_room;
  wire                   prep_go;
  wire                   l_read;
  wire                   r_due;
  wire                   r_read;
  wire                   rsp_live;
  wire                   rsp_l;
  wire                   rsp_r;

  assign lbuf_in_use = cur_active && (cur_word < WORD_L_LAST);
  assign rbuf_in_use = cur_active && (cur_word < WORD_LAST);
  assign rd_room = (rd_count_reg != 2'd2);
  assign prep_go = running && !prep_block && !prep_valid_reg && source_ok && !lbuf_in_use &&
      (launch_mark || rd_room);
  assign l_read = prep_go && !launch_mark && !prep_flush;
  // prep_ready leaves out the flush, which the launch checks itself, so that
  // the start wait can use it without the LCW received in the same cycle
  assign r_due = running && prep_valid_reg && !prep_zero_reg && !prep_r_sent_reg &&
      !rbuf_in_use && rd_room;
  assign r_read = r_due && !prep_flush;

  assign rsp_live = buf_rsp_valid && (tag0_owner_reg != TAG_NONE);
  assign rsp_l = rsp_live && !tag0_half_reg;
  assign rsp_r = rsp_live && tag0_half_reg;
  assign prep_uncorr_now = prep_uncorr_reg ||
      (rsp_live && buf_rsp_uncorr && (tag0_owner_reg == TAG_PREP));
  assign prep_ready = prep_valid_reg && (prep_zero_reg ||
      ((lbuf_valid_reg || (prep_age_reg >= FETCH_WAIT)) && (prep_r_sent_reg || r_due)));
  assign cur_uncorr = rsp_live && buf_rsp_uncorr && (tag0_owner_reg == TAG_CUR);

  // ----------------------------------------------------------------------------
  // Prepared cell
  // ----------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n || !running || prep_flush || launch) begin
      prep_valid_reg  <= 1'b0;
      prep_zero_reg   <= 1'b0;
      prep_uncorr_reg <= 1'b0;
      prep_r_sent_reg <= 1'b0;
      prep_age_reg    <= 3'd0;
    end else if (prep_go) begin
      prep_valid_reg  <= 1'b1;
      prep_zero_reg   <= launch_mark;
      prep_uncorr_reg <= 1'b0;
      prep_r_sent_reg <= 1'b0;
      prep_age_reg    <= 3'd1;
    end else if (prep_valid_reg) begin
      prep_uncorr_reg <= prep_uncorr_now;
      if (prep_uncorr_now) begin
        prep_zero_reg <= 1'b1;
      end
      if (r_read) begin
        prep_r_sent_reg <= 1'b1;
      end
      if (prep_age_reg != 3'd7) begin
        prep_age_reg <= prep_age_reg + 3'd1;
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Buffer reads, two in flight
  // ----------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_valid_reg <= 1'b0;
    end else begin
      rd_valid_reg <= l_read || r_read;
    end
  end

  always @(posedge clk) begin
    if (l_read || r_read) begin
      rd_slot_reg <= launch_slot;
      rd_half_reg <= r_read ? `GSF_HALF_R : `GSF_HALF_L;
    end
  end

  // Owner of each read in flight, oldest first. A launch hands the prepared
  // cell's reads to the cell in transmission, and a flush or a stop leaves
  // them untagged so that their answers are dropped.
  function [1:0] owner_next;
    input [1:0] owner;
    input stop;
    input flush;
    input start;
    begin
      if (stop || (flush && (owner == TAG_PREP))) begin
        owner_next = TAG_NONE;
      end else if (start) begin
        owner_next = (owner == TAG_PREP) ? TAG_CUR : TAG_NONE;
      end else begin
        owner_next = owner;
      end
    end
  endfunction

  wire       rd_push = l_read || r_read;
  wire       rd_pop = buf_rsp_valid && (rd_count_reg != 2'd0);
  wire [1:0] push_owner = launch ? TAG_CUR : TAG_PREP;
  wire       push_half = r_read;
  wire [1:0] owner0 = owner_next(tag0_owner_reg, !running, prep_flush, launch);
  wire [1:0] owner1 = owner_next(tag1_owner_reg, !running, prep_flush, launch);
  wire [1:0] count_left = rd_count_reg - {1'b0, rd_pop};

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_count_reg   <= 2'd0;
      tag0_owner_reg <= TAG_NONE;
      tag1_owner_reg <= TAG_NONE;
    end else begin
      rd_count_reg <= count_left + {1'b0, rd_push};
      if (rd_pop) begin
        tag0_owner_reg <= (rd_push && (count_left == 2'd0)) ? push_owner : owner1;
        tag1_owner_reg <= (rd_push && (count_left == 2'd1)) ? push_owner : TAG_NONE;
      end else begin
        tag0_owner_reg <= (rd_push && (count_left == 2'd0)) ? push_owner : owner0;
        tag1_owner_reg <= (rd_push && (count_left == 2'd1)) ? push_owner : owner1;
      end
    end
  end

  always @(posedge clk) begin
    if (rd_pop) begin
      tag0_half_reg <= (rd_push && (count_left == 2'd0)) ? push_half : tag1_half_reg;
      if (rd_push && (count_left == 2'd1)) begin
        tag1_half_reg <= push_half;
      end
    end else begin
      if (rd_push && (count_left == 2'd0)) begin
        tag0_half_reg <= push_half;
      end
      if (rd_push && (count_left == 2'd1)) begin
        tag1_half_reg <= push_half;
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Half buffers
  // ----------------------------------------------------------------------------
  // lbuf belongs to the cell in transmission until its word 8 goes out and
  // rbuf until its word 15 goes out, and each belongs to the prepared cell
  // after that.
  wire l_done;
  wire r_done;
  wire l_drop;
  wire r_drop;

  assign l_done = cell_step && (word_next == WORD_L_LAST);
  assign r_done = cell_step && (word_next == WORD_LAST);
  assign l_drop = !running || (prep_flush && !lbuf_in_use);
  assign r_drop = !running || (prep_flush && !rbuf_in_use);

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
      if (r_drop || r_done) begin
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
  assign rd_valid   = rd_valid_reg;
  assign rd_slot    = rd_slot_reg;
  assign rd_half    = rd_half_reg;
  assign rd_out     = (rd_count_reg != 2'd0);
  assign lbuf_valid = lbuf_valid_reg;
  assign rbuf_valid = rbuf_valid_reg;
  assign lbuf       = lbuf_reg;
  assign rbuf       = rbuf_reg;

endmodule
