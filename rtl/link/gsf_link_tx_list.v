// ============================================================================
// gsf_link_tx_list.v
// Link transmitter replay list, ACK/NAK and replay RAM port
// ============================================================================
`include "gsf_defs.vh"

module gsf_link_tx_list (
    input wire clk,
    input wire rst_n,

    // Transmitter state
    input wire        running,
    input wire        state_run,
    input wire        state_idle,
    input wire        flushing,
    input wire [15:0] cfg_replay_timeout,
    input wire [ 7:0] cfg_replay_limit,

    // Link control received by the paired receiver
    input wire                   lcw_rx_valid,
    input wire [`GSF_LSEQ_W-1:0] lcw_rx_ack,
    input wire                   lcw_rx_nak,
    input wire [`GSF_LSEQ_W-1:0] lcw_rx_limit,

    // Cells launched and their entry writes
    input  wire       launch_new,
    input  wire       launch_replay,
    input  wire       launch_new_quiet,
    input  wire       launch_replay_quiet,
    input  wire       write_need,
    input  wire [4:0] write_addr,
    output wire       write_fire,

    // Sequence state
    output wire [`GSF_LSEQ_W-1:0] next_seq,
    output wire [`GSF_LSEQ_W-1:0] ack_seq,
    output wire [`GSF_LSEQ_W-1:0] rel_seq,
    output wire [`GSF_LSEQ_W-1:0] launch_seq,
    output wire                   replay_active,
    output wire                   credit_ok,
    output wire                   list_ok,
    output wire [`GSF_LSEQ_W-1:0] replay_left_quiet,
    output wire                   replay_active_quiet,
    output wire                   credit_ok_quiet,
    output wire                   list_ok_quiet,
    output wire                   rewind,
    output wire                   rewind_quiet,
    output wire                   list_idle,

    // Staged replay entry
    output wire                  replay_valid,
    output wire [`GSF_IDESC_W:0] replay_entry,

    // Replay RAM port
    output wire                  rp_req,
    output wire                  rp_we,
    output wire [           4:0] rp_addr,
    input  wire                  rp_gnt,
    input  wire                  rp_rvalid,
    input  wire [`GSF_IDESC_W:0] rp_rdata,
    input  wire                  rp_runcorr,

    // Slot release on acknowledgement
    output wire                   rel_valid,
    input  wire                   rel_ready,
    output wire [`GSF_SLOT_W-1:0] rel_slot,
    output wire                   rel_ctrl,

    // Status and events
    output wire replay_empty,
    output wire ev_replay,
    output wire ev_replay_limit,
    output wire ev_cell_lost
);

  localparam DW = `GSF_IDESC_W;
  localparam SEQ_W = `GSF_LSEQ_W;

  // Replay RAM operations
  localparam [1:0] OP_NONE = 2'd0;
  localparam [1:0] OP_WRITE = 2'd1;
  localparam [1:0] OP_FETCH = 2'd2;
  localparam [1:0] OP_RELEASE = 2'd3;

  // ----------------------------------------------------------------------------
  // Registers
  // ----------------------------------------------------------------------------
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

  reg  [            1:0] op_reg;
  reg  [            4:0] op_addr_reg;
  reg  [            1:0] flight_op_reg;
  reg  [            4:0] flight_addr_reg;

  reg                    credit_ok_reg;
  reg                    list_ok_reg;

  reg                    rel_valid_reg;
  reg  [`GSF_SLOT_W-1:0] rel_slot_reg;
  reg                    rel_ctrl_reg;

  // ----------------------------------------------------------------------------
  // Sequence arithmetic
  // ----------------------------------------------------------------------------
  wire [      SEQ_W-1:0] unacked;
  wire [      SEQ_W-1:0] rx_ack_step;
  wire                   rx_ack_ok;
  wire                   lcw_take;
  wire                   ack_progress;
  wire [      SEQ_W-1:0] ack_new;
  wire [      SEQ_W-1:0] replay_step;
  wire                   nak_rewind;
  wire                   timeout_rewind;
  wire                   ack_skip;
  wire                   replay_event;

  assign unacked = next_seq_reg - ack_seq_reg;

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
  // Sequences, credit and replay pointer
  // ----------------------------------------------------------------------------
  wire             rel_fire;
  wire             release_skip;
  wire [SEQ_W-1:0] replay_seq_inc;
  wire [SEQ_W-1:0] replay_seq_next;
  wire [SEQ_W-1:0] next_seq_inc;
  wire [SEQ_W-1:0] next_seq_next;
  wire [SEQ_W-1:0] rel_seq_next;
  wire [SEQ_W-1:0] limit_next;
  wire [SEQ_W-1:0] credit_gap_next;
  wire [SEQ_W-1:0] listed_next;

  assign rel_fire = rel_valid_reg && rel_ready;

  // An entry read back uncorrectable names no trustworthy slot. It leaves
  // the list without a release, so at most that one slot leaks.
  assign release_skip = rp_rvalid && (flight_op_reg == OP_RELEASE) && rp_runcorr;
  assign replay_seq_inc = replay_seq_reg + 1'b1;

  assign next_seq_inc = next_seq_reg + 1'b1;
  assign next_seq_next = launch_new ? next_seq_inc : next_seq_reg;
  assign rel_seq_next = (rel_fire || release_skip) ? (rel_seq_reg + 1'b1) : rel_seq_reg;
  assign limit_next = lcw_take ? lcw_rx_limit : limit_reg;
  assign replay_seq_next = !running ? replay_seq_reg : rewind ? ack_new :
      launch_replay ? replay_seq_inc : replay_seq_reg;

  // Credit room and list room are computed on the next sequences and kept
  // in flops, because they reach the buffer read request. Each difference
  // is formed for both outcomes of the launch and of the LCW, and the
  // choice comes last, so the launch and the received limit do not pass
  // through a subtractor.
  reg              replay_active_upd;
  wire             credit_ok_next;
  wire             list_ok_next;
  wire [SEQ_W-1:0] gap_stay_old;
  wire [SEQ_W-1:0] gap_step_old;
  wire [SEQ_W-1:0] gap_stay_new;
  wire [SEQ_W-1:0] gap_step_new;
  wire [SEQ_W-1:0] listed_stay;
  wire [SEQ_W-1:0] listed_step;

  assign gap_stay_old = next_seq_reg - limit_reg;
  assign gap_step_old = next_seq_inc - limit_reg;
  assign gap_stay_new = next_seq_reg - lcw_rx_limit;
  assign gap_step_new = next_seq_inc - lcw_rx_limit;
  assign credit_gap_next = lcw_take ? (launch_new ? gap_step_new : gap_stay_new) :
      (launch_new ? gap_step_old : gap_stay_old);

  assign listed_stay = next_seq_reg - rel_seq_next;
  assign listed_step = next_seq_inc - rel_seq_next;
  assign listed_next = launch_new ? listed_step : listed_stay;

  always @(*) begin
    replay_active_upd = replay_active_reg;
    if (!running) begin
      replay_active_upd = 1'b0;
    end else if (rewind) begin
      replay_active_upd = (ack_new != next_seq_reg);
    end else if (launch_replay && (replay_seq_inc == next_seq_reg)) begin
      replay_active_upd = 1'b0;
    end
  end

  assign credit_ok_next = !state_idle && credit_gap_next[SEQ_W-1];
  assign list_ok_next   = state_idle || !listed_next[SEQ_W-1];

  // ----------------------------------------------------------------------------
  // Next state without the received LCW
  // ----------------------------------------------------------------------------
  // The transmitter's start wait is loaded from these, so that no received
  // LCW field reaches it. They equal the next state in every cycle that
  // takes no LCW, and the transmitter blocks the wait in the others. A
  // rewind here comes from the timer and stops any launch, so the cells
  // left to replay are then the unacknowledged ones.
  reg              replay_active_upd_quiet;
  wire [SEQ_W-1:0] left_stay;
  wire [SEQ_W-1:0] left_quiet;
  wire [SEQ_W-1:0] credit_gap_quiet;
  wire [SEQ_W-1:0] listed_quiet;

  assign rewind_quiet = running && timeout_rewind;
  assign left_stay = next_seq_reg - replay_seq_reg;
  assign left_quiet = rewind_quiet ? unacked : launch_replay_quiet ? (left_stay - 1'b1) :
      launch_new_quiet ? (left_stay + 1'b1) : left_stay;
  assign credit_gap_quiet = launch_new_quiet ? gap_step_old : gap_stay_old;
  assign listed_quiet = launch_new_quiet ? listed_step : listed_stay;

  always @(*) begin
    replay_active_upd_quiet = replay_active_reg;
    if (!running) begin
      replay_active_upd_quiet = 1'b0;
    end else if (rewind_quiet) begin
      replay_active_upd_quiet = (ack_seq_reg != next_seq_reg);
    end else if (launch_replay_quiet && (replay_seq_inc == next_seq_reg)) begin
      replay_active_upd_quiet = 1'b0;
    end
  end

  assign credit_ok_quiet     = !state_idle && credit_gap_quiet[SEQ_W-1];
  assign list_ok_quiet       = state_idle || !listed_quiet[SEQ_W-1];
  assign replay_left_quiet   = state_idle ? {SEQ_W{1'b0}} : left_quiet;
  assign replay_active_quiet = !state_idle && replay_active_upd_quiet;

  always @(posedge clk) begin
    if (!rst_n || state_idle) begin
      next_seq_reg      <= {SEQ_W{1'b0}};
      ack_seq_reg       <= {SEQ_W{1'b0}};
      rel_seq_reg       <= {SEQ_W{1'b0}};
      limit_reg         <= {SEQ_W{1'b0}};
      credit_ok_reg     <= 1'b0;
      list_ok_reg       <= 1'b1;
      replay_active_reg <= 1'b0;
      replay_seq_reg    <= {SEQ_W{1'b0}};
    end else begin
      next_seq_reg      <= next_seq_next;
      rel_seq_reg       <= rel_seq_next;
      ack_seq_reg       <= ack_new;
      limit_reg         <= limit_next;
      credit_ok_reg     <= credit_ok_next;
      list_ok_reg       <= list_ok_next;
      replay_active_reg <= replay_active_upd;
      replay_seq_reg    <= replay_seq_next;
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
  // Staged replay entry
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
  // Replay RAM port
  // ----------------------------------------------------------------------------
  // Entry writes go first, so a fetch or release of a cell never reads its
  // entry before it is written. A read stays in flight from its grant to its
  // data, two cycles later, and the next operation is granted after that.
  wire             need_fetch;
  wire [SEQ_W-1:0] rel_target;
  wire             need_release;

  assign need_fetch = running && replay_active_reg && !replay_valid_reg &&
      (flight_op_reg != OP_FETCH);
  assign rel_target = state_run ? ack_seq_reg : next_seq_reg;
  assign need_release = !state_idle && (rel_seq_reg != rel_target) && !rel_valid_reg &&
      (flight_op_reg != OP_RELEASE);

  always @(posedge clk) begin
    if (!rst_n) begin
      op_reg        <= OP_NONE;
      flight_op_reg <= OP_NONE;
    end else begin
      if (rp_gnt && (op_reg != OP_WRITE)) begin
        flight_op_reg <= op_reg;
      end else if (rp_rvalid) begin
        flight_op_reg <= OP_NONE;
      end
      if (op_reg != OP_NONE) begin
        if (rp_gnt) begin
          op_reg <= OP_NONE;
        end
      end else if (write_need) begin
        op_reg      <= OP_WRITE;
        op_addr_reg <= write_addr;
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
  // Outputs
  // ----------------------------------------------------------------------------
  assign write_fire = (op_reg == OP_WRITE) && rp_gnt;

  assign credit_ok = credit_ok_reg;
  assign list_ok = list_ok_reg;

  assign next_seq = next_seq_reg;
  assign ack_seq = ack_seq_reg;
  assign rel_seq = rel_seq_reg;
  assign launch_seq = replay_active_reg ? replay_seq_reg : next_seq_reg;
  assign replay_active = replay_active_reg;
  assign list_idle = (rel_seq_reg == next_seq_reg) && !rel_valid_reg && (op_reg == OP_NONE) &&
      (flight_op_reg == OP_NONE);

  assign replay_valid = replay_valid_reg;
  assign replay_entry = replay_entry_reg;

  assign rp_req = (op_reg != OP_NONE);
  assign rp_we = (op_reg == OP_WRITE);
  assign rp_addr = op_addr_reg;

  assign rel_valid = rel_valid_reg;
  assign rel_slot = rel_slot_reg;
  assign rel_ctrl = rel_ctrl_reg;

  assign replay_empty = (rel_seq_reg == next_seq_reg) && !rel_valid_reg;
  assign ev_replay = replay_event;
  assign ev_replay_limit = replay_event && (cfg_replay_limit != 8'd0) &&
      (replay_count_base + 8'd1 == cfg_replay_limit);
  assign ev_cell_lost = rel_fire && flushing && !rel_ctrl_reg && rel_unacked;

endmodule
