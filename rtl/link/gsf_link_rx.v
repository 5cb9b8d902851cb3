// ============================================================================
// gsf_link_rx.v
// Link receiver: deframing, CRC-16, ACK and NAK
// ============================================================================
`include "gsf_defs.vh"

// LINK_ID keeps the instance pattern of the transmitter. The plane check is
// made by the register file from peer_plane.
/* verilator lint_off UNUSEDPARAM */
module gsf_link_rx #(
    parameter LINK_ID = 0,
    parameter NODES   = 16
) (
    input wire clk,
    input wire rst_n,

    // Own node
    input wire [`GSF_NODE_W-1:0] cfg_node_id,

    // Link state
    input wire [ 2:0] link_state,
    input wire [15:0] cfg_ack_timer,

    // Sources whose data cells are dropped at the header
    input wire [NODES-1:0] drop_source,

    // PCS receive words
    input wire        pcs_rx_valid,
    input wire [31:0] pcs_rx_data,
    input wire        pcs_rx_ctl,

    // Far-end training state seen in idle words
    output wire [`GSF_IDLE_STATE_W-1:0] peer_train_state,
    output wire [      `GSF_NODE_W-1:0] peer_node_id,
    output wire [     `GSF_PLANE_W-1:0] peer_plane,
    output wire                         rx_activity,

    // Link control received, to the paired transmitter
    output wire                   lcw_rx_valid,
    output wire [`GSF_LSEQ_W-1:0] lcw_rx_ack,
    output wire                   lcw_rx_nak,
    output wire [`GSF_LSEQ_W-1:0] lcw_rx_limit,

    // Link control to send, through the paired transmitter
    output wire                   lcw_tx_req,
    output wire [`GSF_LSEQ_W-1:0] lcw_tx_ack,
    output wire                   lcw_tx_nak,
    output wire [`GSF_LSEQ_W-1:0] lcw_tx_limit,
    input  wire                   lcw_tx_done,

    // Egress slots, shared data stage and control pool
    output wire                   dslot_req,
    input  wire                   dslot_valid,
    input  wire [`GSF_SLOT_W-1:0] dslot,
    input  wire                   cslot_valid,
    input  wire [`GSF_SLOT_W-1:0] cslot,
    output wire                   cslot_pop,

    // Egress buffer half writes, 10-cycle deadline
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
    output wire [`GSF_ECDESC_W-1:0] m_ctrl_desc,

    // Status and events
    output wire ev_cell_rx,
    output wire ev_crc_err,
    output wire ev_seq_err,
    output wire ev_no_slot,
    output wire ev_lcw_err
);

  /* verilator lint_on UNUSEDPARAM */

  localparam SEQ_W = `GSF_LSEQ_W;
  localparam CRC_W = `GSF_CRC16_W;

  localparam [3:0] WORD_HDR_HI = 4'd1;
  localparam [3:0] WORD_LAST = 4'd15;

  localparam [SEQ_W-1:0] LIMIT_AHEAD = 6'd32;

  // What happens to the cell being received
  localparam [2:0] FATE_IGNORE = 3'd0;
  localparam [2:0] FATE_STORE = 3'd1;
  localparam [2:0] FATE_NO_SLOT = 3'd2;
  localparam [2:0] FATE_OTHER = 3'd3;
  localparam [2:0] FATE_DROP = 3'd4;

  localparam SOURCE_W = (NODES > 1) ? $clog2(NODES) : 1;
  localparam integer NODE_COUNT = NODES;
  localparam [`GSF_NODE_W:0] NODE_LIMIT = NODE_COUNT[`GSF_NODE_W:0];

  // ----------------------------------------------------------------------------
  // Input register
  // ----------------------------------------------------------------------------
  reg         in_valid_reg;
  reg  [31:0] in_data_reg;
  reg         in_ctl_reg;
  reg         in_idle_reg;
  reg         in_lcw_good_reg;
  reg         in_lcw_bad_reg;

  // Idle words and LCWs are decoded, CRC-8 included, on the way into the
  // input register, so lcw_rx_valid and rx_activity leave from flops
  wire [ 7:0] pcs_code;
  wire        pcs_ctl_word;
  wire [ 7:0] lcw_crc;
  wire        pcs_lcw;
  wire        pcs_lcw_ok;

  assign pcs_code     = pcs_rx_data[7:0];
  assign pcs_ctl_word = pcs_rx_valid && pcs_rx_ctl;

  gsf_crc8 #(
      .DATA_W(24)
  ) u_lcw_crc (
      .crc_in (8'h00),
      .data   (pcs_rx_data[23:0]),
      .crc_out(lcw_crc)
  );

  assign pcs_lcw    = pcs_ctl_word && (pcs_code == `GSF_K_LCW);
  assign pcs_lcw_ok = (lcw_crc == pcs_rx_data[`GSF_LCW_CRC_LSB+:8]);

  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid_reg    <= 1'b0;
      in_idle_reg     <= 1'b0;
      in_lcw_good_reg <= 1'b0;
      in_lcw_bad_reg  <= 1'b0;
    end else begin
      in_valid_reg    <= pcs_rx_valid;
      in_idle_reg     <= pcs_ctl_word && (pcs_code == `GSF_K_IDLE);
      in_lcw_good_reg <= pcs_lcw && pcs_lcw_ok;
      in_lcw_bad_reg  <= pcs_lcw && !pcs_lcw_ok;
    end
  end

  always @(posedge clk) begin
    in_data_reg <= pcs_rx_data;
    in_ctl_reg  <= pcs_rx_ctl;
  end

  // Link state copy, one cycle behind link health as in the transmitter
  reg [2:0] link_state_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      link_state_reg <= `GSF_LINK_DISABLED;
    end else begin
      link_state_reg <= link_state;
    end
  end

  wire running;

  assign running = (link_state_reg == `GSF_LINK_UP) || (link_state_reg == `GSF_LINK_DRAINING);

  // ----------------------------------------------------------------------------
  // Registers
  // ----------------------------------------------------------------------------
  reg  [`GSF_IDLE_STATE_W-1:0] peer_state_reg;
  reg  [      `GSF_NODE_W-1:0] peer_node_reg;
  reg  [     `GSF_PLANE_W-1:0] peer_plane_reg;

  reg                          in_cell_reg;
  reg  [                  3:0] word_index_reg;
  reg  [                  2:0] fate_reg;
  reg  [            CRC_W-1:0] crc_run_reg;
  reg  [            CRC_W-1:0] crc_rx_reg;

  reg  [            SEQ_W-1:0] expect_reg;
  reg                          error_reg;

  // Data slot request and its answer two cycles after the cell start
  reg                          slot_ask_reg;
  reg                          slot_wait_reg;
  reg                          cslot_pop_reg;

  // ----------------------------------------------------------------------------
  // Word decode
  // ----------------------------------------------------------------------------
  wire [                  7:0] code;
  wire                         ctl_word;
  wire                         data_word;
  wire                         cut;
  wire                         lose;
  wire                         cell_word;
  wire                         is_idle;
  wire                         is_delim;
  wire                         delim_ctrl;

  assign code = in_data_reg[7:0];
  assign ctl_word = in_valid_reg && in_ctl_reg;
  assign data_word = in_valid_reg && !in_ctl_reg;
  assign cut = ctl_word && in_cell_reg;
  assign lose = in_cell_reg && !running;
  assign cell_word = data_word && in_cell_reg && running;

  assign is_idle = in_idle_reg;
  assign is_delim = ctl_word && ((code == `GSF_K_DATA) || (code == `GSF_K_CTRL));
  assign delim_ctrl = (code == `GSF_K_CTRL);

  wire lcw_good;
  wire lcw_bad;

  assign lcw_good = in_lcw_good_reg;
  assign lcw_bad  = in_lcw_bad_reg;

  // ----------------------------------------------------------------------------
  // Peer training state
  // ----------------------------------------------------------------------------
  // State code 3 is taken as reset
  wire [`GSF_IDLE_STATE_W-1:0] peer_state_field;

  assign peer_state_field = in_data_reg[`GSF_IDLE_STATE_LSB+:`GSF_IDLE_STATE_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      peer_state_reg <= `GSF_TRAIN_RESET;
      peer_node_reg  <= {`GSF_NODE_W{1'b0}};
      peer_plane_reg <= {`GSF_PLANE_W{1'b0}};
    end else if (is_idle) begin
      peer_state_reg <= (peer_state_field == 2'd3) ? `GSF_TRAIN_RESET : peer_state_field;
      peer_node_reg  <= in_data_reg[`GSF_IDLE_NODE_LSB+:`GSF_NODE_W];
      peer_plane_reg <= in_data_reg[`GSF_IDLE_PLANE_LSB+:`GSF_PLANE_W];
    end
  end

  // ----------------------------------------------------------------------------
  // Cell start
  // ----------------------------------------------------------------------------
  wire [SEQ_W-1:0] start_seq;
  wire [SEQ_W-1:0] start_step;
  wire             slot_there;
  wire             hdr_free;
  wire             start;
  wire             store_start;
  wire             start_dropped;
  wire             data_start;
  reg  [      2:0] start_fate;

  assign start_seq = in_data_reg[`GSF_HDR_LSEQ];
  assign start_step = start_seq - expect_reg;
  // A data cell is taken as stored until the stage answers. The control
  // slot just popped stays offered until the stage sees the pop.
  assign slot_there = !delim_ctrl || (cslot_valid && !cslot_pop_reg);
  assign start = is_delim && running;

  // A dropped data cell still runs the link layer (sequence, CRC-16, ACK)
  // but takes no slot and is never handed on.
  wire [`GSF_NODE_W-1:0] start_src = in_data_reg[`GSF_HDR_SRC];
  wire [   SOURCE_W-1:0] start_src_index = start_src[SOURCE_W-1:0];

  assign start_dropped = !delim_ctrl && ({1'b0, start_src} < NODE_LIMIT)
                       && drop_source[start_src_index];

  assign data_start = start && !delim_ctrl && (start_step == {SEQ_W{1'b0}}) && !start_dropped
                    && hdr_free;

  always @(*) begin
    if (start_step != {SEQ_W{1'b0}}) begin
      start_fate = FATE_OTHER;
    end else if (start_dropped) begin
      start_fate = FATE_DROP;
    end else if (hdr_free && slot_there) begin
      start_fate = FATE_STORE;
    end else begin
      start_fate = FATE_NO_SLOT;
    end
  end

  assign store_start = start && (start_fate == FATE_STORE);

  // ----------------------------------------------------------------------------
  // Data slot request
  // ----------------------------------------------------------------------------
  // The request leaves from a flop in the cycle after the start, and the
  // stage answers from its own flops one cycle later. A refused cell runs on
  // as NO_SLOT and gives up its header.
  wire slot_refused;

  assign slot_refused = slot_wait_reg && !dslot_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_ask_reg  <= 1'b0;
      slot_wait_reg <= 1'b0;
      cslot_pop_reg <= 1'b0;
    end else begin
      slot_ask_reg  <= data_start;
      slot_wait_reg <= slot_ask_reg;
      cslot_pop_reg <= store_start && delim_ctrl;
    end
  end

  // ----------------------------------------------------------------------------
  // CRC-16 over header bytes 1 to 5 and the payload
  // ----------------------------------------------------------------------------
  wire [CRC_W-1:0] crc_first;
  wire [CRC_W-1:0] crc_second;
  wire [CRC_W-1:0] crc_payload;

  gsf_crc16 #(
      .DATA_W(24)
  ) u_crc_first (
      .crc_in (`GSF_CRC16_INIT),
      .data   (in_data_reg[31:8]),
      .crc_out(crc_first)
  );

  gsf_crc16 #(
      .DATA_W(16)
  ) u_crc_second (
      .crc_in (crc_run_reg),
      .data   (in_data_reg[15:0]),
      .crc_out(crc_second)
  );

  gsf_crc16 #(
      .DATA_W(32)
  ) u_crc_payload (
      .crc_in (crc_run_reg),
      .data   (in_data_reg),
      .crc_out(crc_payload)
  );

  // ----------------------------------------------------------------------------
  // Cell words
  // ----------------------------------------------------------------------------
  wire storing;
  wire last_word;
  wire crc_ok;
  wire hdr_bad_now;
  wire cell_good;

  assign storing = (fate_reg == FATE_STORE);
  assign last_word = cell_word && (word_index_reg == WORD_LAST);
  assign crc_ok = (crc_payload == crc_rx_reg);

  // ----------------------------------------------------------------------------
  // Cell header, half buffers and hand-off
  // ----------------------------------------------------------------------------
  gsf_link_rx_store u_store (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg_node_id (cfg_node_id),
      .in_data     (in_data_reg),
      .word_index  (word_index_reg),
      .cell_word   (cell_word),
      .storing     (storing),
      .last_word   (last_word),
      .crc_ok      (crc_ok),
      .cut         (cut),
      .lose        (lose),
      .store_start (store_start),
      .delim_ctrl  (delim_ctrl),
      .slot_ask    (slot_ask_reg),
      .slot_wait   (slot_wait_reg),
      .slot_refused(slot_refused),
      .dslot_valid (dslot_valid),
      .dslot       (dslot),
      .cslot       (cslot),
      .hdr_free    (hdr_free),
      .hdr_bad_now (hdr_bad_now),
      .cell_good   (cell_good),
      .buf_wr_valid(buf_wr_valid),
      .buf_wr_ready(buf_wr_ready),
      .buf_wr_slot (buf_wr_slot),
      .buf_wr_half (buf_wr_half),
      .buf_wr_data (buf_wr_data),
      .ret_valid   (ret_valid),
      .ret_ready   (ret_ready),
      .ret_slot    (ret_slot),
      .ret_ctrl    (ret_ctrl),
      .m_data_valid(m_data_valid),
      .m_data_ready(m_data_ready),
      .m_data_desc (m_data_desc),
      .m_ctrl_valid(m_ctrl_valid),
      .m_ctrl_ready(m_ctrl_ready),
      .m_ctrl_desc (m_ctrl_desc)
  );

  // ----------------------------------------------------------------------------
  // Receive state
  // ----------------------------------------------------------------------------
  wire cell_end;

  assign cell_end = last_word || cut || lose;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_cell_reg    <= 1'b0;
      word_index_reg <= 4'd0;
      fate_reg       <= FATE_IGNORE;
    end else if (start) begin
      in_cell_reg    <= 1'b1;
      word_index_reg <= WORD_HDR_HI;
      fate_reg       <= start_fate;
    end else if (cell_end) begin
      in_cell_reg <= 1'b0;
      fate_reg    <= FATE_IGNORE;
    end else begin
      if (cell_word) begin
        word_index_reg <= word_index_reg + 4'd1;
      end
      if (slot_refused && storing) begin
        fate_reg <= FATE_NO_SLOT;
      end
    end
  end

  always @(posedge clk) begin
    if (start) begin
      crc_run_reg <= crc_first;
    end else if (cell_word) begin
      crc_run_reg <= (word_index_reg == WORD_HDR_HI) ? crc_second : crc_payload;
    end
    if (cell_word && (word_index_reg == WORD_HDR_HI)) begin
      crc_rx_reg <= in_data_reg[31:16];
    end
  end

  // ----------------------------------------------------------------------------
  // Expected sequence and error episode
  // ----------------------------------------------------------------------------
  wire ended_ok;
  wire no_slot;
  wire take_expected;
  wire dropped_ok;
  wire crc_error;
  wire seq_error;
  wire link_error;
  wire nak_start;

  // A cell of sequence E that could not be stored still counts in E, so the
  // link does not stall on it.
  assign ended_ok      = last_word && crc_ok;
  assign no_slot       = ended_ok && ((fate_reg == FATE_NO_SLOT) || (storing && hdr_bad_now));
  assign dropped_ok    = ended_ok && (fate_reg == FATE_DROP);
  assign take_expected = running && (cell_good || no_slot || dropped_ok);
  assign crc_error     = (fate_reg != FATE_IGNORE) && ((last_word && !crc_ok) || cut);
  assign seq_error     = ended_ok && (fate_reg == FATE_OTHER);
  assign link_error    = running && (crc_error || seq_error);
  assign nak_start     = link_error && !error_reg;

  always @(posedge clk) begin
    if (!rst_n || !running) begin
      expect_reg <= {SEQ_W{1'b0}};
      error_reg  <= 1'b0;
    end else if (take_expected) begin
      expect_reg <= expect_reg + 1'b1;
      error_reg  <= 1'b0;
    end else if (link_error) begin
      error_reg <= 1'b1;
    end
  end

  // ----------------------------------------------------------------------------
  // Link control requests
  // ----------------------------------------------------------------------------
  gsf_link_rx_lcw u_lcw (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_ack_timer(cfg_ack_timer),
      .running      (running),
      .nak_start    (nak_start),
      .take_expected(take_expected),
      .lcw_tx_req   (lcw_tx_req),
      .lcw_tx_nak   (lcw_tx_nak),
      .lcw_tx_done  (lcw_tx_done)
  );

  // ----------------------------------------------------------------------------
  // Outputs
  // ----------------------------------------------------------------------------
  assign peer_train_state = peer_state_reg;
  assign peer_node_id = peer_node_reg;
  assign peer_plane = peer_plane_reg;

  assign lcw_rx_valid = lcw_good && running;
  assign lcw_rx_ack = in_data_reg[`GSF_LCW_ACK_LSB+:SEQ_W];
  assign lcw_rx_nak = in_data_reg[`GSF_LCW_NAK_BIT];
  assign lcw_rx_limit = in_data_reg[`GSF_LCW_LIMIT_LSB+:SEQ_W];

  assign lcw_tx_ack = expect_reg;
  assign lcw_tx_limit = expect_reg + LIMIT_AHEAD;

  assign dslot_req = slot_ask_reg;
  assign cslot_pop = cslot_pop_reg;

  // Events leave from flops, because a late buffer write reaches NO_SLOT
  // through the overrun check
  reg cell_ended_reg;
  reg ev_cell_rx_reg;
  reg ev_crc_err_reg;
  reg ev_seq_err_reg;
  reg ev_no_slot_reg;
  reg ev_lcw_err_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      cell_ended_reg <= 1'b0;
      ev_cell_rx_reg <= 1'b0;
      ev_crc_err_reg <= 1'b0;
      ev_seq_err_reg <= 1'b0;
      ev_no_slot_reg <= 1'b0;
      ev_lcw_err_reg <= 1'b0;
    end else begin
      cell_ended_reg <= ended_ok;
      ev_cell_rx_reg <= (cell_good || dropped_ok) && running;
      ev_crc_err_reg <= running && crc_error;
      ev_seq_err_reg <= running && seq_error;
      ev_no_slot_reg <= running && no_slot;
      ev_lcw_err_reg <= running && lcw_bad;
    end
  end

  assign rx_activity = is_idle || lcw_good || cell_ended_reg;
  assign ev_cell_rx  = ev_cell_rx_reg;
  assign ev_crc_err  = ev_crc_err_reg;
  assign ev_seq_err  = ev_seq_err_reg;
  assign ev_no_slot  = ev_no_slot_reg;
  assign ev_lcw_err  = ev_lcw_err_reg;

endmodule
