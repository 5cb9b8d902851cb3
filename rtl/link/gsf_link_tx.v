// ============================================================================
// gsf_link_tx.v
// Link transmitter: framing, CRC-16, go-back-N replay
// ============================================================================
`include "gsf_defs.vh"

module gsf_link_tx #(
    parameter LINK_ID = 0
) (
    input wire clk,
    input wire rst_n,

    // Link state and identity
    input wire [                  2:0] link_state,
    input wire [`GSF_IDLE_STATE_W-1:0] train_state,
    input wire [      `GSF_NODE_W-1:0] cfg_node_id,
    input wire [                 15:0] cfg_replay_timeout,
    input wire [                  7:0] cfg_replay_limit,

    // Descriptors from the spray unit
    input  wire                    s_desc_valid,
    output wire                    s_desc_ready,
    input  wire [`GSF_IDESC_W-1:0] s_desc,
    output wire [             4:0] start_wait,

    // Descriptor handed back when the link fails or drains
    output wire                    m_back_valid,
    input  wire                    m_back_ready,
    output wire [`GSF_IDESC_W-1:0] m_back_desc,

    // Ingress buffer half reads
    output wire                   buf_rd_valid,
    output wire [`GSF_SLOT_W-1:0] buf_rd_slot,
    output wire                   buf_rd_half,
    input  wire                   buf_rsp_valid,
    input  wire                   buf_rsp_uncorr,
    input  wire [`GSF_HALF_W-1:0] buf_rsp_data,

    // Replay RAM port
    output wire                  rp_req,
    output wire                  rp_we,
    output wire [           4:0] rp_addr,
    output wire [`GSF_IDESC_W:0] rp_wdata,
    input  wire                  rp_gnt,
    input  wire                  rp_rvalid,
    input  wire [`GSF_IDESC_W:0] rp_rdata,
    input  wire                  rp_runcorr,

    // Link control received by the paired receiver
    input wire                   lcw_rx_valid,
    input wire [`GSF_LSEQ_W-1:0] lcw_rx_ack,
    input wire                   lcw_rx_nak,
    input wire [`GSF_LSEQ_W-1:0] lcw_rx_limit,

    // Link control to send for the paired receiver
    input  wire                   lcw_tx_req,
    input  wire [`GSF_LSEQ_W-1:0] lcw_tx_ack,
    input  wire                   lcw_tx_nak,
    input  wire [`GSF_LSEQ_W-1:0] lcw_tx_limit,
    output wire                   lcw_tx_done,

    // Slot release on acknowledgement
    output wire                   rel_valid,
    input  wire                   rel_ready,
    output wire [`GSF_SLOT_W-1:0] rel_slot,
    output wire                   rel_ctrl,

    // PCS transmit words
    output wire [31:0] pcs_tx_data,
    output wire        pcs_tx_ctl,
    input  wire        pcs_tx_ready,

    // Status and events
    output wire replay_empty,
    output wire ev_cell_tx,
    output wire ev_replay,
    output wire ev_replay_limit,
    output wire ev_cell_lost,
    output wire ev_underrun
);

  localparam DW = `GSF_IDESC_W;
  localparam SEQ_W = `GSF_LSEQ_W;
  localparam HW = `GSF_HALF_W;

  // Cell word indices
  localparam [3:0] WORD_HDR_HI = 4'd1;
  localparam [3:0] WORD_L_LAST = 4'd8;
  localparam [3:0] WORD_R_FIRST = 4'd9;
  localparam [3:0] WORD_LAST = 4'd15;

  // Cycles from an L read to the word 0 that may rely on it
  localparam [2:0] FETCH_WAIT = 3'd6;
  localparam [4:0] WAIT_MAX = 5'd31;
  localparam [4:0] CELL_WORDS = 5'd16;

  // Transmitter states
  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_RUN = 2'd1;
  localparam [1:0] ST_FLUSH = 2'd2;

  // Replay RAM operations
  localparam [1:0] OP_NONE = 2'd0;
  localparam [1:0] OP_WRITE = 2'd1;
  localparam [1:0] OP_FETCH = 2'd2;
  localparam [1:0] OP_RELEASE = 2'd3;

  // Owner of the buffer read in flight
  localparam [1:0] TAG_NONE = 2'd0;
  localparam [1:0] TAG_PREP = 2'd1;
  localparam [1:0] TAG_CUR = 2'd2;

  // ----------------------------------------------------------------------------
  // Registers
  // ----------------------------------------------------------------------------
  reg  [            1:0] state_reg;

  reg                    wait_valid_reg;
  reg  [         DW-1:0] wait_desc_reg;

  reg  [      SEQ_W-1:0] next_seq_reg;
  reg  [      SEQ_W-1:0] ack_seq_reg;
  reg  [      SEQ_W-1:0] rel_seq_reg;
  reg  [      SEQ_W-1:0] limit_reg;

  reg                    replay_active_reg;
  reg  [      SEQ_W-1:0] replay_seq_reg;
  reg                    replay_valid_reg;
  reg  [           DW:0] replay_entry_reg;
  reg  [           15:0] timer_reg;
  reg  [            7:0] replay_count_reg;

  reg                    prep_valid_reg;
  reg                    prep_zero_reg;
  reg                    prep_uncorr_reg;
  reg  [            2:0] prep_age_reg;

  reg                    cur_active_reg;
  reg  [            3:0] cur_word_reg;
  reg  [         DW-1:0] cur_desc_reg;
  reg  [      SEQ_W-1:0] cur_seq_reg;
  reg                    cur_mark_reg;
  reg                    cur_zero_reg;
  reg                    cur_r_sent_reg;
  reg                    cur_underrun_reg;
  reg                    write_need_reg;

  reg                    rd_out_reg;
  reg                    rd_half_reg;
  reg  [            1:0] rd_tag_reg;
  reg                    lbuf_valid_reg;
  reg                    rbuf_valid_reg;
  reg  [         HW-1:0] lbuf_reg;
  reg  [         HW-1:0] rbuf_reg;

  reg  [            1:0] op_reg;
  reg  [            4:0] op_addr_reg;
  reg  [            1:0] flight_op_reg;
  reg  [            4:0] flight_addr_reg;

  reg                    rel_valid_reg;
  reg  [`GSF_SLOT_W-1:0] rel_slot_reg;
  reg                    rel_ctrl_reg;

  reg  [           31:0] word_reg;
  reg                    word_ctl_reg;

  // ----------------------------------------------------------------------------
  // Link state
  // ----------------------------------------------------------------------------
  wire                   link_up;
  wire                   running;
  wire                   flushing;

  assign link_up  = (link_state == `GSF_LINK_UP) || (link_state == `GSF_LINK_DRAINING);
  assign running  = (state_reg == ST_RUN) && link_up;
  assign flushing = (state_reg == ST_FLUSH);

  // ----------------------------------------------------------------------------
  // Sequence arithmetic
  // ----------------------------------------------------------------------------
  wire [SEQ_W-1:0] unacked;
  wire [SEQ_W-1:0] listed;
  wire [SEQ_W-1:0] credit_gap;
  wire             credit_ok;
  wire             list_ok;
  wire [SEQ_W-1:0] rx_ack_step;
  wire             rx_ack_ok;
  wire             lcw_take;
  wire             ack_progress;
  wire [SEQ_W-1:0] ack_new;
  wire [SEQ_W-1:0] replay_step;
  wire             nak_rewind;
  wire             timeout_rewind;
  wire             ack_skip;
  wire             replay_event;
  wire             rewind;

  assign unacked = next_seq_reg - ack_seq_reg;
  assign listed = next_seq_reg - rel_seq_reg;
  assign credit_gap = next_seq_reg - limit_reg;
  assign credit_ok = credit_gap[SEQ_W-1];
  assign list_ok = !listed[SEQ_W-1];

  // Received link control word
  assign rx_ack_step = lcw_rx_ack - ack_seq_reg;
  assign rx_ack_ok = (rx_ack_step <= unacked);
  assign lcw_take = lcw_rx_valid && running;
  assign ack_progress = lcw_take && rx_ack_ok && (rx_ack_step != {SEQ_W{1'b0}});
  assign ack_new = (lcw_take && rx_ack_ok) ? lcw_rx_ack : ack_seq_reg;
  assign replay_step = replay_seq_reg - ack_seq_reg;

  // A NAK restarts the replay from its own ACK value, also in mid-replay
  assign nak_rewind = lcw_take && lcw_rx_nak && rx_ack_ok && (lcw_rx_ack != next_seq_reg);
  assign timeout_rewind = running && (cfg_replay_timeout != 16'd0) &&
      (unacked != {SEQ_W{1'b0}}) && (timer_reg >= cfg_replay_timeout);

  // An ACK that overtakes the replay pointer moves the pass up to it
  assign ack_skip = ack_progress && replay_active_reg && (rx_ack_step > replay_step);

  assign replay_event = running && (nak_rewind || timeout_rewind);
  assign rewind = replay_event || ack_skip;

  // ----------------------------------------------------------------------------
  // Next cell preparation
  // ----------------------------------------------------------------------------
  wire          accept;
  wire          back_fire;
  wire          new_ok;
  wire          prep_flush;
  wire [DW-1:0] launch_desc;
  wire          launch_mark;
  wire          source_ok;
  wire          lbuf_in_use;
  wire          rd_free;
  wire          r_read;
  wire          prep_go;
  wire          l_read;
  wire          rsp_live;
  wire          rsp_l;
  wire          rsp_r;
  wire          prep_uncorr_now;
  wire          prep_ready;

  // New cells go out only while the link is up, so a draining link hands
  // its waiting descriptor back and drops the prepared one
  assign new_ok = (link_state == `GSF_LINK_UP);
  assign prep_flush = rewind || back_fire || (!replay_active_reg && !new_ok);
  assign launch_desc = replay_active_reg ? replay_entry_reg[DW-1:0] : wait_desc_reg;
  assign launch_mark = replay_active_reg && replay_entry_reg[DW];
  assign source_ok = replay_active_reg ? replay_valid_reg :
      (wait_valid_reg && new_ok && credit_ok && list_ok);
  assign lbuf_in_use = cur_active_reg && (cur_word_reg < WORD_L_LAST);
  assign rd_free = !rd_out_reg || buf_rsp_valid;
  assign r_read = running && cur_active_reg && !cur_r_sent_reg && !cur_zero_reg && rd_free &&
      (cur_word_reg < WORD_R_FIRST);
  assign prep_go = running && !prep_flush && !prep_valid_reg && source_ok && !lbuf_in_use &&
      (launch_mark || (rd_free && !r_read));
  assign l_read = prep_go && !launch_mark;

  assign rsp_live = buf_rsp_valid && (rd_tag_reg != TAG_NONE);
  assign rsp_l = rsp_live && !rd_half_reg;
  assign rsp_r = rsp_live && rd_half_reg;
  assign prep_uncorr_now = prep_uncorr_reg ||
      (rsp_live && buf_rsp_uncorr && (rd_tag_reg == TAG_PREP));
  assign prep_ready = prep_valid_reg &&
      (prep_zero_reg || lbuf_valid_reg || (prep_age_reg >= FETCH_WAIT));

  // ----------------------------------------------------------------------------
  // Word slot choice
  // ----------------------------------------------------------------------------
  wire       cell_busy;
  wire       word_slot;
  wire       lcw_go;
  wire       launch;
  wire       launch_new;
  wire       launch_replay;
  wire       cell_step;
  wire [3:0] word_next;

  assign cell_busy = cur_active_reg && (cur_word_reg != WORD_LAST);
  assign word_slot = pcs_tx_ready && running && !cell_busy;
  assign lcw_go = word_slot && lcw_tx_req;
  assign launch = word_slot && !lcw_tx_req && prep_ready && !prep_flush && !write_need_reg;
  assign launch_new = launch && !replay_active_reg;
  assign launch_replay = launch && replay_active_reg;
  assign cell_step = pcs_tx_ready && running && cell_busy;
  assign word_next = cur_word_reg + 4'd1;

  // ----------------------------------------------------------------------------
  // Header and CRC-16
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
      replay_active_reg ? replay_seq_reg : next_seq_reg,
      launch_desc[`GSF_ID_DEST],
      cfg_node_id,
      launch_desc[`GSF_ID_CLASS],
      launch_desc[`GSF_ID_FSEQ],
      launch_desc[`GSF_ID_POS],
      launch_desc[`GSF_ID_BCNT]
  );
  assign cur_hdr = header(
      cur_desc_reg[`GSF_ID_CTRL],
      cur_seq_reg,
      cur_desc_reg[`GSF_ID_DEST],
      cfg_node_id,
      cur_desc_reg[`GSF_ID_CLASS],
      cur_desc_reg[`GSF_ID_FSEQ],
      cur_desc_reg[`GSF_ID_POS],
      cur_desc_reg[`GSF_ID_BCNT]
  );
  /* verilator lint_on UNUSEDSIGNAL */

  wire [`GSF_CRC16_W-1:0] hdr_crc;
  wire [`GSF_CRC16_W-1:0] hdr_crc_advanced;

  gsf_crc16 #(
      .DATA_W(40)
  ) u_hdr_crc (
      .crc_in (`GSF_CRC16_INIT),
      .data   (cur_hdr[`GSF_HDR_CRC_COVER]),
      .crc_out(hdr_crc)
  );

  // Zero data, so this folds to a constant 16 x 16 XOR matrix
  gsf_crc16 #(
      .DATA_W(`GSF_PAYLOAD_W)
  ) u_hdr_advance (
      .crc_in (hdr_crc),
      .data   ({`GSF_PAYLOAD_W{1'b0}}),
      .crc_out(hdr_crc_advanced)
  );

  wire [`GSF_CRC16_W-1:0] payload_crc;
  wire [`GSF_CRC16_W-1:0] cell_crc;

  assign payload_crc = cur_zero_reg ? {`GSF_CRC16_W{1'b0}} : cur_desc_reg[`GSF_ID_CRC];
  assign cell_crc    = hdr_crc_advanced ^ payload_crc;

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
  wire        underrun;

  assign l_index = word_next[2:0] - 3'd2;
  assign r_index = word_next[2:0] - 3'd1;
  assign next_in_l = (word_next <= WORD_L_LAST);
  assign l_word = lbuf_reg[l_index*32+:32];
  assign r_word = rbuf_reg[r_index*32+:32];
  assign payload_step = cell_step && (word_next != WORD_HDR_HI);
  assign payload_missing = next_in_l ? !lbuf_valid_reg : !rbuf_valid_reg;
  assign underrun = payload_step && !cur_zero_reg && payload_missing;

  reg [31:0] cell_word;

  always @(*) begin
    if (word_next == WORD_HDR_HI) begin
      cell_word = {cell_crc, cur_hdr[47:32]};
    end else if (cur_zero_reg) begin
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
  always @(posedge clk) begin
    if (!rst_n) begin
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

  // ----------------------------------------------------------------------------
  // State
  // ----------------------------------------------------------------------------
  wire flush_done;

  assign flush_done = flushing && (rel_seq_reg == next_seq_reg) && !rel_valid_reg &&
      (op_reg == OP_NONE) && (flight_op_reg == OP_NONE) && !write_need_reg && !rd_out_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
    end else begin
      case (state_reg)
        ST_IDLE:  if (link_up && !wait_valid_reg) state_reg <= ST_RUN;
        ST_RUN:   if (!link_up) state_reg <= ST_FLUSH;
        ST_FLUSH: if (flush_done) state_reg <= ST_IDLE;
        default:  state_reg <= ST_IDLE;
      endcase
    end
  end

  // ----------------------------------------------------------------------------
  // Waiting descriptor
  // ----------------------------------------------------------------------------
  assign accept    = s_desc_valid && s_desc_ready;
  assign back_fire = m_back_valid && m_back_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      wait_valid_reg <= 1'b0;
    end else if (accept) begin
      wait_valid_reg <= 1'b1;
    end else if (launch_new || back_fire) begin
      wait_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      wait_desc_reg <= s_desc;
    end
  end

  // ----------------------------------------------------------------------------
  // Sequences, credit and replay pointer
  // ----------------------------------------------------------------------------
  wire             rel_fire;
  wire             release_skip;
  wire [SEQ_W-1:0] replay_seq_inc;

  assign rel_fire = rel_valid_reg && rel_ready;

  // An entry read back uncorrectable names no trustworthy slot. It leaves
  // the list without a release, so at most that one slot leaks.
  assign release_skip = rp_rvalid && (flight_op_reg == OP_RELEASE) && rp_runcorr;
  assign replay_seq_inc = replay_seq_reg + 1'b1;

  always @(posedge clk) begin
    if (!rst_n || (state_reg == ST_IDLE)) begin
      next_seq_reg      <= {SEQ_W{1'b0}};
      ack_seq_reg       <= {SEQ_W{1'b0}};
      rel_seq_reg       <= {SEQ_W{1'b0}};
      limit_reg         <= {SEQ_W{1'b0}};
      replay_active_reg <= 1'b0;
      replay_seq_reg    <= {SEQ_W{1'b0}};
    end else begin
      if (launch_new) begin
        next_seq_reg <= next_seq_reg + 1'b1;
      end
      if (rel_fire || release_skip) begin
        rel_seq_reg <= rel_seq_reg + 1'b1;
      end
      ack_seq_reg <= ack_new;
      if (lcw_take) begin
        limit_reg <= lcw_rx_limit;
      end

      if (!running) begin
        replay_active_reg <= 1'b0;
      end else if (rewind) begin
        replay_active_reg <= (ack_new != next_seq_reg);
        replay_seq_reg    <= ack_new;
      end else if (launch_replay) begin
        replay_seq_reg <= replay_seq_inc;
        if (replay_seq_inc == next_seq_reg) begin
          replay_active_reg <= 1'b0;
        end
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Replay timer and consecutive replay count
  // ----------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n || !running || (unacked == {SEQ_W{1'b0}}) || ack_progress || rewind) begin
      timer_reg <= 16'd0;
    end else if (timer_reg != 16'hFFFF) begin
      timer_reg <= timer_reg + 16'd1;
    end
  end

  wire [7:0] replay_count_base;

  assign replay_count_base = ack_progress ? 8'd0 : replay_count_reg;

  always @(posedge clk) begin
    if (!rst_n || !running) begin
      replay_count_reg <= 8'd0;
    end else if (replay_event && (replay_count_base != 8'hFF)) begin
      replay_count_reg <= replay_count_base + 8'd1;
    end else begin
      replay_count_reg <= replay_count_base;
    end
  end

  // ----------------------------------------------------------------------------
  // Staged replay descriptor
  // ----------------------------------------------------------------------------
  // An uncorrectable entry is sent marked, with its header fields as read
  // and a zero payload.
  wire fetch_back;
  wire fetch_take;

  assign fetch_back = rp_rvalid && (flight_op_reg == OP_FETCH);
  assign fetch_take = fetch_back && running && !rewind && replay_active_reg && !replay_valid_reg &&
      (flight_addr_reg == replay_seq_reg[4:0]);

  always @(posedge clk) begin
    if (!rst_n || !running || rewind || launch_replay) begin
      replay_valid_reg <= 1'b0;
    end else if (fetch_take) begin
      replay_valid_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (fetch_take) begin
      replay_entry_reg <= {rp_rdata[DW] || rp_runcorr, rp_rdata[DW-1:0]};
    end
  end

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
  // Cell in transmission
  // ----------------------------------------------------------------------------
  wire cur_uncorr;
  wire mark_now;
  wire write_fire;

  assign cur_uncorr = rsp_live && buf_rsp_uncorr && (rd_tag_reg == TAG_CUR);
  assign mark_now   = cur_active_reg && cur_uncorr && !cur_mark_reg;
  assign write_fire = (op_reg == OP_WRITE) && rp_gnt;

  always @(posedge clk) begin
    if (!rst_n || !running) begin
      cur_active_reg   <= 1'b0;
      cur_word_reg     <= 4'd0;
      cur_r_sent_reg   <= 1'b0;
      cur_underrun_reg <= 1'b0;
    end else if (launch) begin
      cur_active_reg   <= 1'b1;
      cur_word_reg     <= 4'd0;
      cur_r_sent_reg   <= 1'b0;
      cur_underrun_reg <= 1'b0;
    end else begin
      if (underrun) begin
        cur_underrun_reg <= 1'b1;
      end
      if (cell_step) begin
        cur_word_reg <= word_next;
      end else if (word_slot) begin
        cur_active_reg <= 1'b0;
      end
      if (r_read) begin
        cur_r_sent_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (launch) begin
      cur_desc_reg <= launch_desc;
      cur_seq_reg  <= replay_active_reg ? replay_seq_reg : next_seq_reg;
    end
  end

  // The entry is written at launch, and written again with its mark set when
  // an uncorrectable half is seen, so every replay sends it with a zero
  // payload. The write reads cur_* live, so the mark is taken when granted.
  always @(posedge clk) begin
    if (!rst_n) begin
      cur_mark_reg   <= 1'b0;
      cur_zero_reg   <= 1'b0;
      write_need_reg <= 1'b0;
    end else if (launch) begin
      cur_mark_reg   <= launch_mark || prep_uncorr_now;
      cur_zero_reg   <= prep_zero_reg || prep_uncorr_now;
      write_need_reg <= launch_new || (prep_uncorr_now && !launch_mark);
    end else begin
      if (mark_now) begin
        cur_mark_reg <= 1'b1;
      end
      if (cur_uncorr) begin
        cur_zero_reg <= 1'b1;
      end
      if (mark_now) begin
        write_need_reg <= 1'b1;
      end else if (write_fire) begin
        write_need_reg <= 1'b0;
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Buffer reads, one in flight
  // ----------------------------------------------------------------------------
  wire rd_issue;

  assign rd_issue = r_read || l_read;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_out_reg  <= 1'b0;
      rd_half_reg <= 1'b0;
      rd_tag_reg  <= TAG_NONE;
    end else begin
      if (rd_issue) begin
        rd_out_reg  <= 1'b1;
        rd_half_reg <= r_read ? `GSF_HALF_R : `GSF_HALF_L;
        rd_tag_reg  <= r_read ? TAG_CUR : TAG_PREP;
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

  // Half buffers. lbuf belongs to the cell in transmission until its word 8
  // goes out and to the prepared cell after that.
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
  // Replay RAM port
  // ----------------------------------------------------------------------------
  // Entry writes go first, so a fetch or release of a cell never reads its
  // entry before it is written.
  wire             need_fetch;
  wire [SEQ_W-1:0] rel_target;
  wire             need_release;

  assign need_fetch = running && replay_active_reg && !replay_valid_reg &&
      (flight_op_reg != OP_FETCH);
  assign rel_target = (state_reg == ST_RUN) ? ack_seq_reg : next_seq_reg;
  assign need_release = (state_reg != ST_IDLE) && (rel_seq_reg != rel_target) && !rel_valid_reg &&
      (flight_op_reg != OP_RELEASE);

  always @(posedge clk) begin
    if (!rst_n) begin
      op_reg        <= OP_NONE;
      flight_op_reg <= OP_NONE;
    end else begin
      flight_op_reg <= (rp_gnt && (op_reg != OP_WRITE)) ? op_reg : OP_NONE;
      if (op_reg != OP_NONE) begin
        if (rp_gnt) begin
          op_reg <= OP_NONE;
        end
      end else if (write_need_reg) begin
        op_reg      <= OP_WRITE;
        op_addr_reg <= cur_seq_reg[4:0];
      end else if (need_fetch) begin
        op_reg      <= OP_FETCH;
        op_addr_reg <= replay_seq_reg[4:0];
      end else if (need_release) begin
        op_reg      <= OP_RELEASE;
        op_addr_reg <= rel_seq_reg[4:0];
      end
    end
  end

  always @(posedge clk) begin
    if (rp_gnt) begin
      flight_addr_reg <= op_addr_reg;
    end
  end

  // ----------------------------------------------------------------------------
  // Release
  // ----------------------------------------------------------------------------
  wire release_back;

  assign release_back = rp_rvalid && (flight_op_reg == OP_RELEASE);

  always @(posedge clk) begin
    if (!rst_n) begin
      rel_valid_reg <= 1'b0;
    end else if (release_back && !rp_runcorr) begin
      rel_valid_reg <= 1'b1;
    end else if (rel_fire) begin
      rel_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (release_back) begin
      rel_slot_reg <= rp_rdata[`GSF_ID_SLOT];
      rel_ctrl_reg <= rp_rdata[`GSF_ID_CTRL];
    end
  end

  wire [SEQ_W-1:0] rel_step;
  wire             rel_unacked;

  assign rel_step = rel_seq_reg - ack_seq_reg;
  assign rel_unacked = (rel_step < unacked);

  // ----------------------------------------------------------------------------
  // Start wait
  // ----------------------------------------------------------------------------
  wire [      4:0] cur_left;
  wire [      4:0] fetch_left;
  wire [      4:0] first_left;
  wire [SEQ_W-1:0] replay_left;
  wire [  SEQ_W:0] cells_ahead;
  wire [      5:0] wait_sum;
  wire             wait_blocked;

  assign cur_left = cur_active_reg ? (5'd15 - {1'b0, cur_word_reg}) : 5'd0;
  assign fetch_left = {2'b00, FETCH_WAIT};
  assign first_left = (cur_left > fetch_left) ? cur_left : fetch_left;
  assign replay_left = next_seq_reg - replay_seq_reg;
  assign cells_ahead = {{SEQ_W{1'b0}}, wait_valid_reg} +
      (replay_active_reg ? {1'b0, replay_left} : {(SEQ_W + 1) {1'b0}});
  assign wait_sum = {1'b0, first_left} + {5'd0, lcw_tx_req} +
      ((cells_ahead == {(SEQ_W + 1) {1'b0}}) ? 6'd0 : {1'b0, CELL_WORDS});
  assign wait_blocked = (state_reg != ST_RUN) || (link_state != `GSF_LINK_UP) || !credit_ok ||
      !list_ok ||
      (cells_ahead > {{SEQ_W{1'b0}}, 1'b1});

  assign start_wait = (wait_blocked || wait_sum[5]) ? WAIT_MAX : wait_sum[4:0];

  // ----------------------------------------------------------------------------
  // Outputs
  // ----------------------------------------------------------------------------
  assign s_desc_ready = (state_reg == ST_RUN) && (link_state == `GSF_LINK_UP) && !wait_valid_reg;
  assign m_back_valid = wait_valid_reg && ((state_reg != ST_RUN) || !new_ok);
  assign m_back_desc = wait_desc_reg;

  assign buf_rd_valid = rd_issue;
  assign buf_rd_slot = r_read ? cur_desc_reg[`GSF_ID_SLOT] : launch_desc[`GSF_ID_SLOT];
  assign buf_rd_half = r_read ? `GSF_HALF_R : `GSF_HALF_L;

  assign rp_req = (op_reg != OP_NONE);
  assign rp_we = (op_reg == OP_WRITE);
  assign rp_addr = op_addr_reg;
  assign rp_wdata = {cur_mark_reg, cur_desc_reg};

  assign lcw_tx_done = lcw_go;

  assign rel_valid = rel_valid_reg;
  assign rel_slot = rel_slot_reg;
  assign rel_ctrl = rel_ctrl_reg;

  assign pcs_tx_data = word_reg;
  assign pcs_tx_ctl = word_ctl_reg;

  assign replay_empty = (rel_seq_reg == next_seq_reg) && !rel_valid_reg;
  assign ev_cell_tx = launch_new;
  assign ev_replay = replay_event;
  assign ev_replay_limit = replay_event && (cfg_replay_limit != 8'd0) &&
      (replay_count_base + 8'd1 == cfg_replay_limit);
  assign ev_cell_lost = rel_fire && flushing && !rel_ctrl_reg && rel_unacked;
  assign ev_underrun = underrun && !cur_underrun_reg;

endmodule
