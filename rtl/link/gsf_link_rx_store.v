// ============================================================================
// gsf_link_rx_store.v
// Received cell header, half buffers and hand-off
// ============================================================================
`include "gsf_defs.vh"

module gsf_link_rx_store (
    input wire clk,
    input wire rst_n,

    // Own node, for the destination of control cells
    input wire [`GSF_NODE_W-1:0] cfg_node_id,

    // Cell words from the input register
    input wire [31:0] in_data,
    input wire [ 3:0] word_index,
    input wire        cell_word,
    input wire        storing,
    input wire        last_word,
    input wire        crc_ok,
    input wire        cut,
    input wire        lose,

    // Cell start and its slot
    input  wire                   store_start,
    input  wire                   delim_ctrl,
    input  wire                   slot_ask,
    input  wire                   slot_wait,
    input  wire                   slot_refused,
    input  wire                   dslot_valid,
    input  wire [`GSF_SLOT_W-1:0] dslot,
    input  wire [`GSF_SLOT_W-1:0] cslot,
    output wire                   hdr_free,

    // Cell result
    output wire hdr_bad_now,
    output wire cell_good,

    // Egress buffer half writes
    output wire                   buf_wr_valid,
    input  wire                   buf_wr_ready,
    output wire [`GSF_SLOT_W-1:0] buf_wr_slot,
    output wire                   buf_wr_half,
    output wire [`GSF_HALF_W-1:0] buf_wr_data,

    // Slot of a bad cell
    output wire                   ret_valid,
    input  wire                   ret_ready,
    output wire [`GSF_SLOT_W-1:0] ret_slot,
    output wire                   ret_ctrl,

    // Good cells
    output wire                     m_data_valid,
    input  wire                     m_data_ready,
    output wire [ `GSF_EDESC_W-1:0] m_data_desc,
    output wire                     m_ctrl_valid,
    input  wire                     m_ctrl_ready,
    output wire [`GSF_ECDESC_W-1:0] m_ctrl_desc
);

  localparam HW = `GSF_HALF_W;
  localparam SW = `GSF_SLOT_W;

  localparam [3:0] WORD_HDR_HI = 4'd1;
  localparam [3:0] WORD_L_FIRST = 4'd2;
  localparam [3:0] WORD_L_LAST = 4'd8;

  localparam [`GSF_BCNT_W-1:0] MAX_ENTRIES = `GSF_CTRL_ENTRIES;
  localparam [`GSF_BCNT_W-1:0] MALFORMED = {`GSF_BCNT_W{1'b1}};

  // ----------------------------------------------------------------------------
  // Registers
  // ----------------------------------------------------------------------------
  // Cell being stored
  reg                     hdr_valid_reg;
  reg                     hdr_done_reg;
  reg                     hdr_good_reg;
  reg                     hdr_bad_reg;
  reg                     hdr_ctrl_reg;
  reg  [             1:0] hdr_tag_reg;
  reg  [          SW-1:0] hdr_slot_reg;
  reg  [ `GSF_NODE_W-1:0] hdr_src_reg;
  reg  [`GSF_CLASS_W-1:0] hdr_class_reg;
  reg  [ `GSF_FSEQ_W-1:0] hdr_fseq_reg;
  reg  [  `GSF_POS_W-1:0] hdr_pos_reg;
  reg  [ `GSF_BCNT_W-1:0] hdr_bcnt_reg;
  reg  [             1:0] tag_reg;

  // Finished cell waiting for the hand-off stage
  reg                     held_valid_reg;
  reg                     held_good_reg;
  reg                     held_ctrl_reg;
  reg  [             1:0] held_tag_reg;
  reg  [          SW-1:0] held_slot_reg;
  reg  [ `GSF_NODE_W-1:0] held_src_reg;
  reg  [`GSF_CLASS_W-1:0] held_class_reg;
  reg  [ `GSF_FSEQ_W-1:0] held_fseq_reg;
  reg  [  `GSF_POS_W-1:0] held_pos_reg;
  reg  [ `GSF_BCNT_W-1:0] held_bcnt_reg;

  // Finished cell waiting for its writes and hand-off
  reg                     fin_valid_reg;
  reg                     fin_good_reg;
  reg                     fin_ctrl_reg;
  reg  [             1:0] fin_tag_reg;
  reg  [          SW-1:0] fin_slot_reg;
  reg  [ `GSF_NODE_W-1:0] fin_src_reg;
  reg  [`GSF_CLASS_W-1:0] fin_class_reg;
  reg  [ `GSF_FSEQ_W-1:0] fin_fseq_reg;
  reg  [  `GSF_POS_W-1:0] fin_pos_reg;
  reg  [ `GSF_BCNT_W-1:0] fin_bcnt_reg;
  reg                     fin_shed_reg;

  // Half buffers and their writes
  reg  [          HW-1:0] lbuf_reg;
  reg  [          HW-1:0] rbuf_reg;
  reg                     l_pend_reg;
  reg                     r_pend_reg;
  reg  [             1:0] l_tag_reg;
  reg  [             1:0] r_tag_reg;
  reg                     r_older_reg;
  reg                     wr_sel_reg;
  reg  [          SW-1:0] l_slot_reg;
  reg  [          SW-1:0] r_slot_reg;

  // ----------------------------------------------------------------------------
  // Cell words
  // ----------------------------------------------------------------------------
  wire                    held_take;
  wire                    fin_take;
  wire                    in_l;
  wire                    in_r;
  wire [             2:0] l_index;
  wire [             2:0] r_index;
  wire                    wr_fire;
  wire                    l_fire;
  wire                    r_fire;
  wire                    l_put;
  wire                    r_put;
  wire                    overrun;
  wire                    arm_l;
  wire                    arm_r;

  // Two finished cells can wait for the hand-off, so a consumer has about
  // two cell times to take a descriptor before a new cell finds no room.
  assign fin_take = held_valid_reg && !fin_valid_reg;
  assign held_take = hdr_valid_reg && hdr_done_reg && !slot_ask && !slot_wait &&
      (!held_valid_reg || fin_take);
  assign hdr_free = !hdr_valid_reg || held_take;

  assign in_l = (word_index >= WORD_L_FIRST) && (word_index <= WORD_L_LAST);
  assign in_r = (word_index > WORD_L_LAST);
  assign l_index = word_index[2:0] - 3'd2;
  assign r_index = word_index[2:0] - 3'd1;

  assign wr_fire = buf_wr_valid && buf_wr_ready;
  assign l_fire = wr_fire && !wr_sel_reg;
  assign r_fire = wr_fire && wr_sel_reg;

  // A half still waiting for its write when the next cell needs the buffer
  // means the arbiter missed its deadline. The new cell is then dropped as
  // if it had found no slot.
  assign l_put = cell_word && storing && in_l;
  assign r_put = cell_word && storing && in_r;
  assign overrun = (l_put && l_pend_reg && !l_fire) || (r_put && r_pend_reg && !r_fire);
  assign hdr_bad_now = hdr_bad_reg || overrun;

  assign arm_l = l_put && (word_index == WORD_L_LAST) && !hdr_bad_now;
  assign cell_good = last_word && storing && crc_ok && !hdr_bad_now;
  assign arm_r = cell_good;

  always @(posedge clk) begin
    if (l_put && !hdr_bad_now) begin
      lbuf_reg[l_index*32+:32] <= in_data;
    end
    if (r_put && !hdr_bad_now) begin
      rbuf_reg[r_index*32+:32] <= in_data;
    end
  end

  // ----------------------------------------------------------------------------
  // Stored cell header
  // ----------------------------------------------------------------------------
  wire hdr_end;

  assign hdr_end = hdr_valid_reg && !hdr_done_reg && (cut || lose || last_word);

  always @(posedge clk) begin
    if (!rst_n) begin
      hdr_valid_reg <= 1'b0;
      hdr_done_reg  <= 1'b0;
      hdr_good_reg  <= 1'b0;
      hdr_bad_reg   <= 1'b0;
      tag_reg       <= 2'd0;
    end else begin
      if (store_start) begin
        hdr_valid_reg <= 1'b1;
        hdr_done_reg  <= 1'b0;
        hdr_good_reg  <= 1'b0;
        hdr_bad_reg   <= 1'b0;
        tag_reg       <= tag_reg + 2'd1;
      end else if (held_take || slot_refused) begin
        hdr_valid_reg <= 1'b0;
      end
      if (!store_start) begin
        if (hdr_end) begin
          hdr_done_reg <= 1'b1;
          hdr_good_reg <= cell_good;
        end
        if (overrun) begin
          hdr_bad_reg <= 1'b1;
        end
      end
    end
  end

  // A control cell for another node, or with more than 13 entries, keeps
  // the count MALFORMED, which reaches the peer controller as an entry
  // count of 15 so that the cell is discarded and counted there. The
  // destination is seen in word 0 and the count in word 1, so the count
  // register itself carries the destination check between the two.
  wire hdr_foreign = delim_ctrl && (in_data[`GSF_HDR_DEST] != cfg_node_id);
  wire [`GSF_BCNT_W-1:0] in_bcnt = in_data[15:10];
  wire hdr_malformed = hdr_ctrl_reg && ((hdr_bcnt_reg == MALFORMED) || (in_bcnt > MAX_ENTRIES));

  always @(posedge clk) begin
    if (store_start && delim_ctrl) begin
      hdr_slot_reg <= cslot;
    end else if (slot_wait && dslot_valid) begin
      hdr_slot_reg <= dslot;
    end
    if (store_start) begin
      hdr_ctrl_reg  <= delim_ctrl;
      hdr_tag_reg   <= tag_reg;
      hdr_src_reg   <= in_data[`GSF_HDR_SRC];
      hdr_class_reg <= in_data[`GSF_HDR_CLASS];
      hdr_fseq_reg  <= {{(`GSF_FSEQ_W - 3) {1'b0}}, in_data[31:29]};
      hdr_bcnt_reg  <= hdr_foreign ? MALFORMED : {`GSF_BCNT_W{1'b0}};
    end else if (cell_word && storing && (word_index == WORD_HDR_HI)) begin
      hdr_fseq_reg[`GSF_FSEQ_W-1:3] <= in_data[7:0];
      hdr_pos_reg                   <= in_data[9:8];
      hdr_bcnt_reg                  <= hdr_malformed ? MALFORMED : in_bcnt;
    end
  end

  // ----------------------------------------------------------------------------
  // Finished cell
  // ----------------------------------------------------------------------------
  wire fin_writes_done;
  wire fin_show;
  wire fin_fire;

  assign fin_writes_done = !(l_pend_reg && (l_tag_reg == fin_tag_reg)) &&
      !(r_pend_reg && (r_tag_reg == fin_tag_reg));
  assign fin_show = fin_valid_reg && fin_writes_done;
  assign fin_fire = (m_data_valid && m_data_ready) || (m_ctrl_valid && m_ctrl_ready) ||
      (ret_valid && ret_ready);

  // A control cell is offered to its queue for one cycle only. If the queue
  // is full it is shed and its slot returned, so the data cells behind it
  // never wait for the peer controller.
  wire ctrl_refused;

  assign ctrl_refused = m_ctrl_valid && !m_ctrl_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      fin_shed_reg <= 1'b0;
    end else if (fin_take || fin_fire) begin
      fin_shed_reg <= 1'b0;
    end else if (ctrl_refused) begin
      fin_shed_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      held_valid_reg <= 1'b0;
    end else if (held_take) begin
      held_valid_reg <= 1'b1;
    end else if (fin_take) begin
      held_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (held_take) begin
      held_good_reg  <= hdr_good_reg;
      held_ctrl_reg  <= hdr_ctrl_reg;
      held_tag_reg   <= hdr_tag_reg;
      held_slot_reg  <= hdr_slot_reg;
      held_src_reg   <= hdr_src_reg;
      held_class_reg <= hdr_class_reg;
      held_fseq_reg  <= hdr_fseq_reg;
      held_pos_reg   <= hdr_pos_reg;
      held_bcnt_reg  <= hdr_bcnt_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      fin_valid_reg <= 1'b0;
    end else if (fin_take) begin
      fin_valid_reg <= 1'b1;
    end else if (fin_fire) begin
      fin_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (fin_take) begin
      fin_good_reg  <= held_good_reg;
      fin_ctrl_reg  <= held_ctrl_reg;
      fin_tag_reg   <= held_tag_reg;
      fin_slot_reg  <= held_slot_reg;
      fin_src_reg   <= held_src_reg;
      fin_class_reg <= held_class_reg;
      fin_fseq_reg  <= held_fseq_reg;
      fin_pos_reg   <= held_pos_reg;
      fin_bcnt_reg  <= held_bcnt_reg;
    end
  end

  // ----------------------------------------------------------------------------
  // Half writes, oldest first
  // ----------------------------------------------------------------------------
  // The half to write is chosen into a register from the next pending state,
  // so the write port leaves the receiver through one flop-steered mux.
  reg l_pend_next;
  reg r_pend_next;
  reg r_older_next;

  always @(*) begin
    l_pend_next  = l_pend_reg;
    r_pend_next  = r_pend_reg;
    r_older_next = r_older_reg;
    if (arm_l) begin
      l_pend_next = 1'b1;
    end else if (l_fire) begin
      l_pend_next = 1'b0;
    end
    if (arm_r) begin
      r_pend_next = 1'b1;
    end else if (r_fire) begin
      r_pend_next = 1'b0;
    end
    if (arm_l) begin
      r_older_next = 1'b1;
    end else if (arm_r) begin
      r_older_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      l_pend_reg  <= 1'b0;
      r_pend_reg  <= 1'b0;
      r_older_reg <= 1'b0;
      wr_sel_reg  <= 1'b0;
    end else begin
      l_pend_reg  <= l_pend_next;
      r_pend_reg  <= r_pend_next;
      r_older_reg <= r_older_next;
      wr_sel_reg  <= r_pend_next && (!l_pend_next || r_older_next);
    end
  end

  always @(posedge clk) begin
    if (arm_l) begin
      l_tag_reg  <= hdr_tag_reg;
      l_slot_reg <= hdr_slot_reg;
    end
    if (arm_r) begin
      r_tag_reg  <= hdr_tag_reg;
      r_slot_reg <= hdr_slot_reg;
    end
  end

  // ----------------------------------------------------------------------------
  // Outputs
  // ----------------------------------------------------------------------------
  assign buf_wr_valid = l_pend_reg || r_pend_reg;
  assign buf_wr_half = wr_sel_reg ? `GSF_HALF_R : `GSF_HALF_L;
  assign buf_wr_data = wr_sel_reg ? rbuf_reg : lbuf_reg;
  assign buf_wr_slot = wr_sel_reg ? r_slot_reg : l_slot_reg;

  assign ret_valid = fin_show && (!fin_good_reg || fin_shed_reg);
  assign ret_slot = fin_slot_reg;
  assign ret_ctrl = fin_ctrl_reg;

  assign m_data_valid = fin_show && fin_good_reg && !fin_ctrl_reg;
  assign m_data_desc = {
    fin_bcnt_reg, fin_pos_reg, fin_fseq_reg, fin_class_reg, fin_src_reg, fin_slot_reg
  };
  assign m_ctrl_valid = fin_show && fin_good_reg && fin_ctrl_reg && !fin_shed_reg;
  assign m_ctrl_desc = {
    fin_bcnt_reg[3:0], fin_fseq_reg[`GSF_MASK_W-1:0], fin_class_reg, fin_src_reg, fin_slot_reg
  };

endmodule
