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
    input wire port_rst_n,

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
  localparam [3:0] WORD_LAST = 4'd15;

  // Cycles from an L read to the word 0 that may rely on it
  localparam [2:0] FETCH_WAIT = 3'd6;
  localparam [4:0] WAIT_MAX = 5'd31;
  localparam [4:0] CELL_WORDS = 5'd16;

  // Transmitter states
  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_RUN = 2'd1;
  localparam [1:0] ST_FLUSH = 2'd2;

  // ----------------------------------------------------------------------------
  // Registers
  // ----------------------------------------------------------------------------
  reg  [      1:0] state_reg;

  reg              wait_valid_reg;
  reg  [   DW-1:0] wait_desc_reg;

  reg              cur_active_reg;
  reg  [      3:0] cur_word_reg;
  reg  [   DW-1:0] cur_desc_reg;
  reg  [SEQ_W-1:0] cur_seq_reg;
  reg              cur_mark_reg;
  reg              cur_zero_reg;
  reg              cur_underrun_reg;
  reg              write_need_reg;

  // ----------------------------------------------------------------------------
  // Unit outputs
  // ----------------------------------------------------------------------------
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SEQ_W-1:0] next_seq;
  wire [SEQ_W-1:0] ack_seq;
  wire [SEQ_W-1:0] rel_seq;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [SEQ_W-1:0] launch_seq;
  wire             replay_active;
  wire             credit_ok;
  wire             list_ok;
  wire [SEQ_W-1:0] replay_left_quiet;
  wire             replay_active_quiet;
  wire             credit_ok_quiet;
  wire             list_ok_quiet;
  wire             rewind;
  wire             rewind_quiet;
  wire             launch_new_quiet;
  wire             launch_replay_quiet;
  wire             list_idle;
  wire             replay_valid;
  wire [     DW:0] replay_entry;
  wire             write_fire;

  wire             prep_ready;
  wire             prep_zero;
  wire             prep_uncorr_now;
  wire             cur_uncorr;
  wire             rd_out;
  wire             lbuf_valid;
  wire             rbuf_valid;
  wire [   HW-1:0] lbuf;
  wire [   HW-1:0] rbuf;
  wire             underrun;

  // ----------------------------------------------------------------------------
  // Link state
  // ----------------------------------------------------------------------------
  // The transmitter acts on its own copy of the link state, one cycle behind
  // link health, so that the state does not pass through s_desc_ready,
  // start_wait or the buffer read request into another unit
  reg  [      2:0] link_state_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      link_state_reg <= `GSF_LINK_DISABLED;
    end else begin
      link_state_reg <= link_state;
    end
  end

  wire link_up;
  wire state_run;
  wire state_idle;
  wire running;
  wire flushing;

  assign link_up    = (link_state_reg == `GSF_LINK_UP) || (link_state_reg == `GSF_LINK_DRAINING);
  assign state_run  = (state_reg == ST_RUN);
  assign state_idle = (state_reg == ST_IDLE);
  assign running    = state_run && link_up;
  assign flushing   = (state_reg == ST_FLUSH);

  // ----------------------------------------------------------------------------
  // Next cell source
  // ----------------------------------------------------------------------------
  wire          accept;
  wire          back_fire;
  wire          new_ok;
  wire          prep_flush;
  wire          prep_block;
  wire [DW-1:0] launch_desc;
  wire          launch_mark;
  wire          source_ok;

  // New cells go out only while the link is up, so a draining link hands
  // its waiting descriptor back and drops the prepared one
  assign new_ok = (link_state_reg == `GSF_LINK_UP);
  assign prep_flush = rewind || back_fire || (!replay_active && !new_ok);

  // A fetch starts only on registered state. One started in the cycle of a
  // rewind or hand-back is dropped with the prepared cell, and its read
  // returns untagged.
  assign prep_block = !replay_active && (!new_ok || m_back_valid);
  assign launch_desc = replay_active ? replay_entry[DW-1:0] : wait_desc_reg;
  assign launch_mark = replay_active && replay_entry[DW];
  assign source_ok = replay_active ? replay_valid :
      (wait_valid_reg && new_ok && credit_ok && list_ok);

  // ----------------------------------------------------------------------------
  // Word slot choice
  // ----------------------------------------------------------------------------
  wire       cell_busy;
  wire       word_slot;
  wire       lcw_pending;
  wire       lcw_go;
  wire       launch;
  wire       launch_new;
  wire       launch_replay;
  wire       cell_step;
  wire [3:0] word_next;

  assign cell_busy = cur_active_reg && (cur_word_reg != WORD_LAST);
  assign word_slot = pcs_tx_ready && running && !cell_busy;
  assign lcw_go = word_slot && lcw_pending;
  assign launch = word_slot && !lcw_pending && prep_ready && !prep_flush && !write_need_reg;
  assign launch_new = launch && !replay_active;
  assign launch_replay = launch && replay_active;
  assign cell_step = pcs_tx_ready && running && cell_busy;
  assign word_next = cur_word_reg + 4'd1;

  // ----------------------------------------------------------------------------
  // State
  // ----------------------------------------------------------------------------
  wire flush_done;

  // Event outputs
  wire list_ev_replay;
  wire list_ev_replay_limit;
  wire list_ev_cell_lost;
  reg  ev_cell_tx_reg;
  reg  ev_replay_reg;
  reg  ev_replay_limit_reg;
  reg  ev_cell_lost_reg;
  reg  ev_underrun_reg;

  assign flush_done = flushing && list_idle && !write_need_reg && !rd_out;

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

  // The hand-back starts the cycle after the link stops taking new cells, so
  // m_back_valid comes from flops and not from link_state
  reg back_open_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      back_open_reg <= 1'b0;
    end else begin
      back_open_reg <= !(state_run && new_ok);
    end
  end

  // ----------------------------------------------------------------------------
  // Cell in transmission
  // ----------------------------------------------------------------------------
  wire mark_now;

  assign mark_now = cur_active_reg && cur_uncorr && !cur_mark_reg;

  always @(posedge clk) begin
    if (!rst_n || !running) begin
      cur_active_reg   <= 1'b0;
      cur_word_reg     <= 4'd0;
      cur_underrun_reg <= 1'b0;
    end else if (launch) begin
      cur_active_reg   <= 1'b1;
      cur_word_reg     <= 4'd0;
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
    end
  end

  always @(posedge clk) begin
    if (launch) begin
      cur_desc_reg <= launch_desc;
      cur_seq_reg  <= launch_seq;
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
      cur_zero_reg   <= prep_zero || prep_uncorr_now;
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
  // Replay list
  // ----------------------------------------------------------------------------
  gsf_link_tx_list u_list (
      .clk                (clk),
      .rst_n              (rst_n),
      .running            (running),
      .state_run          (state_run),
      .state_idle         (state_idle),
      .flushing           (flushing),
      .cfg_replay_timeout (cfg_replay_timeout),
      .cfg_replay_limit   (cfg_replay_limit),
      .lcw_rx_valid       (lcw_rx_valid),
      .lcw_rx_ack         (lcw_rx_ack),
      .lcw_rx_nak         (lcw_rx_nak),
      .lcw_rx_limit       (lcw_rx_limit),
      .launch_new         (launch_new),
      .launch_replay      (launch_replay),
      .launch_new_quiet   (launch_new_quiet),
      .launch_replay_quiet(launch_replay_quiet),
      .write_need         (write_need_reg),
      .write_addr         (cur_seq_reg[4:0]),
      .write_fire         (write_fire),
      .next_seq           (next_seq),
      .ack_seq            (ack_seq),
      .rel_seq            (rel_seq),
      .launch_seq         (launch_seq),
      .replay_active      (replay_active),
      .credit_ok          (credit_ok),
      .list_ok            (list_ok),
      .replay_left_quiet  (replay_left_quiet),
      .replay_active_quiet(replay_active_quiet),
      .credit_ok_quiet    (credit_ok_quiet),
      .list_ok_quiet      (list_ok_quiet),
      .rewind             (rewind),
      .rewind_quiet       (rewind_quiet),
      .list_idle          (list_idle),
      .replay_valid       (replay_valid),
      .replay_entry       (replay_entry),
      .rp_req             (rp_req),
      .rp_we              (rp_we),
      .rp_addr            (rp_addr),
      .rp_gnt             (rp_gnt),
      .rp_rvalid          (rp_rvalid),
      .rp_rdata           (rp_rdata),
      .rp_runcorr         (rp_runcorr),
      .rel_valid          (rel_valid),
      .rel_ready          (rel_ready),
      .rel_slot           (rel_slot),
      .rel_ctrl           (rel_ctrl),
      .replay_empty       (replay_empty),
      .ev_replay          (list_ev_replay),
      .ev_replay_limit    (list_ev_replay_limit),
      .ev_cell_lost       (list_ev_cell_lost)
  );

  // ----------------------------------------------------------------------------
  // Half-cell fetch
  // ----------------------------------------------------------------------------
  gsf_link_tx_fetch u_fetch (
      .clk            (clk),
      .rst_n          (rst_n),
      .running        (running),
      .prep_flush     (prep_flush),
      .prep_block     (prep_block),
      .source_ok      (source_ok),
      .launch_mark    (launch_mark),
      .launch_slot    (launch_desc[`GSF_ID_SLOT]),
      .launch         (launch),
      .prep_ready     (prep_ready),
      .prep_zero      (prep_zero),
      .prep_uncorr_now(prep_uncorr_now),
      .cur_active     (cur_active_reg),
      .cur_word       (cur_word_reg),
      .word_next      (word_next),
      .cell_step      (cell_step),
      .cur_uncorr     (cur_uncorr),
      .rd_valid       (buf_rd_valid),
      .rd_slot        (buf_rd_slot),
      .rd_half        (buf_rd_half),
      .rd_out         (rd_out),
      .buf_rsp_valid  (buf_rsp_valid),
      .buf_rsp_uncorr (buf_rsp_uncorr),
      .buf_rsp_data   (buf_rsp_data),
      .lbuf_valid     (lbuf_valid),
      .rbuf_valid     (rbuf_valid),
      .lbuf           (lbuf),
      .rbuf           (rbuf)
  );

  // ----------------------------------------------------------------------------
  // Header, CRC-16 and link words
  // ----------------------------------------------------------------------------
  gsf_link_tx_frame #(
      .LINK_ID(LINK_ID)
  ) u_frame (
      .clk         (clk),
      .rst_n       (rst_n),
      .port_rst_n  (port_rst_n),
      .train_state (train_state),
      .cfg_node_id (cfg_node_id),
      .launch_desc (launch_desc),
      .launch_seq  (launch_seq),
      .cur_desc    (cur_desc_reg),
      .cur_seq     (cur_seq_reg),
      .cur_zero    (cur_zero_reg),
      .word_next   (word_next),
      .lbuf_valid  (lbuf_valid),
      .rbuf_valid  (rbuf_valid),
      .lbuf        (lbuf),
      .rbuf        (rbuf),
      .lcw_tx_ack  (lcw_tx_ack),
      .lcw_tx_nak  (lcw_tx_nak),
      .lcw_tx_limit(lcw_tx_limit),
      .cell_step   (cell_step),
      .lcw_go      (lcw_go),
      .launch      (launch),
      .underrun    (underrun),
      .pcs_tx_data (pcs_tx_data),
      .pcs_tx_ctl  (pcs_tx_ctl),
      .pcs_tx_ready(pcs_tx_ready)
  );

  // ----------------------------------------------------------------------------
  // Start wait
  // ----------------------------------------------------------------------------
  // The wait is computed on the next state of the transmitter and its replay
  // list and leaves from a flop. It therefore holds the wait of the present
  // cycle, and the spray unit sees none of this unit's logic. The next state
  // is taken as if no LCW arrived, and a cycle that takes an LCW loads
  // WAIT_MAX instead. The received ACK and NAK then stay off this path, at
  // the cost of one blocked cycle per LCW.
  wire           lcw_heard;
  wire           prep_flush_quiet;
  wire           launch_quiet;
  wire           state_run_next;
  wire           new_ok_next;
  wire           wait_valid_next;
  wire           wait_valid_quiet;
  wire           lcw_wait_next;
  reg  [    4:0] cur_left_next;
  wire [    4:0] cur_left;
  wire [    4:0] first_left;
  wire [SEQ_W:0] cells_ahead;
  wire [    5:0] wait_sum;
  wire           wait_blocked;
  reg  [    4:0] start_wait_reg;

  assign lcw_heard = lcw_rx_valid && running;
  assign prep_flush_quiet = rewind_quiet || back_fire || (!replay_active && !new_ok);
  assign launch_quiet = word_slot && !lcw_pending && prep_ready && !prep_flush_quiet &&
      !write_need_reg;
  assign launch_new_quiet = launch_quiet && !replay_active;
  assign launch_replay_quiet = launch_quiet && replay_active;

  assign state_run_next = link_up && (state_run || (state_idle && !wait_valid_reg));
  assign new_ok_next = (link_state == `GSF_LINK_UP);
  assign wait_valid_next = accept || (wait_valid_reg && !launch_new && !back_fire);
  assign wait_valid_quiet = accept || (wait_valid_reg && !launch_new_quiet && !back_fire);

  // A link control word counts from the cycle after its request
  assign lcw_wait_next = lcw_pending && !lcw_go && running;

  assign cur_left = cur_active_reg ? (5'd15 - {1'b0, cur_word_reg}) : 5'd0;

  always @(*) begin
    cur_left_next = cur_left;
    if (!running) begin
      cur_left_next = 5'd0;
    end else if (launch_quiet) begin
      cur_left_next = 5'd15;
    end else if (cell_step) begin
      cur_left_next = cur_left - 5'd1;
    end else if (word_slot) begin
      cur_left_next = 5'd0;
    end
  end

  assign first_left = (cur_left_next > {2'b00, FETCH_WAIT}) ? cur_left_next : {2'b00, FETCH_WAIT};
  assign cells_ahead = {{SEQ_W{1'b0}}, wait_valid_quiet} +
      (replay_active_quiet ? {1'b0, replay_left_quiet} : {(SEQ_W + 1) {1'b0}});
  assign wait_sum = {1'b0, first_left} + {5'd0, lcw_wait_next} +
      ((cells_ahead == {(SEQ_W + 1) {1'b0}}) ? 6'd0 : {1'b0, CELL_WORDS});
  assign wait_blocked = lcw_heard || !state_run_next || !new_ok_next || !credit_ok_quiet ||
      !list_ok_quiet || (cells_ahead > {{SEQ_W{1'b0}}, 1'b1});

  always @(posedge clk) begin
    if (!rst_n) begin
      start_wait_reg <= WAIT_MAX;
    end else begin
      start_wait_reg <= (wait_blocked || wait_sum[5]) ? WAIT_MAX : wait_sum[4:0];
    end
  end

  assign start_wait = start_wait_reg;

  // ----------------------------------------------------------------------------
  // Descriptor ready
  // ----------------------------------------------------------------------------
  // The ready is loaded from the next state, so it is high in exactly the
  // cycles in which the transmitter runs, the link is up and no descriptor
  // waits. It leaves a flop because the spray unit steers its link choice
  // with it.
  reg s_desc_ready_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s_desc_ready_reg <= 1'b0;
    end else begin
      s_desc_ready_reg <= state_run_next && new_ok_next && !wait_valid_next;
    end
  end

  // ----------------------------------------------------------------------------
  // Outputs
  // ----------------------------------------------------------------------------
  assign s_desc_ready = s_desc_ready_reg;
  assign m_back_valid = wait_valid_reg && back_open_reg;
  assign m_back_desc = wait_desc_reg;

  assign rp_wdata = {cur_mark_reg, cur_desc_reg};

  // The receiver sees a link control word sent one cycle late, from a flop,
  // and still holds its request in that cycle, so the request is not read
  // as a new one then
  reg lcw_done_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      lcw_done_reg <= 1'b0;
    end else begin
      lcw_done_reg <= lcw_go;
    end
  end

  assign lcw_pending = lcw_tx_req && !lcw_done_reg;
  assign lcw_tx_done = lcw_done_reg;

  // Events leave from flops, because a replay event follows the received
  // link control word in the same cycle and would otherwise carry that path
  // on into the counters and link health
  always @(posedge clk) begin
    if (!rst_n) begin
      ev_cell_tx_reg <= 1'b0;
      ev_replay_reg <= 1'b0;
      ev_replay_limit_reg <= 1'b0;
      ev_cell_lost_reg <= 1'b0;
      ev_underrun_reg <= 1'b0;
    end else begin
      ev_cell_tx_reg <= launch_new;
      ev_replay_reg <= list_ev_replay;
      ev_replay_limit_reg <= list_ev_replay_limit;
      ev_cell_lost_reg <= list_ev_cell_lost;
      ev_underrun_reg <= underrun && !cur_underrun_reg;
    end
  end

  assign ev_cell_tx = ev_cell_tx_reg;
  assign ev_replay = ev_replay_reg;
  assign ev_replay_limit = ev_replay_limit_reg;
  assign ev_cell_lost = ev_cell_lost_reg;
  assign ev_underrun = ev_underrun_reg;

endmodule
