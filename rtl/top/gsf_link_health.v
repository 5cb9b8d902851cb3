// ============================================================================
// gsf_link_health.v
// Link state machine, training and failure detection
// ============================================================================
`include "gsf_defs.vh"

module gsf_link_health (
    input wire clk,
    input wire rst_n,

    // Control
    input wire init_done,
    input wire enable,

    // PCS
    input wire       lane_up,
    input wire       rx_valid,
    input wire       rx_ctl,
    input wire [7:0] rx_code,
    input wire       tx_ready,

    // Receiver and transmitter status
    input wire [`GSF_IDLE_STATE_W-1:0] peer_train_state,
    input wire                         rx_activity,
    input wire                         replay_empty,
    input wire                         mask_acked,
    input wire                         ev_replay_limit,
    input wire                         ev_crc_err,
    input wire                         ev_lcw_err,

    // Thresholds and timers
    input wire [15:0] cfg_rx_timeout,
    input wire [ 7:0] cfg_replay_limit,
    input wire [15:0] cfg_crc_window,
    input wire [ 7:0] cfg_crc_threshold,
    input wire [15:0] cfg_loss_timeout,

    // State
    output wire [                  2:0] state,
    output wire                         state_up,
    output wire [`GSF_IDLE_STATE_W-1:0] train,
    output wire [                  2:0] cause,
    output wire                         enter_down
);

  localparam TW = `GSF_IDLE_STATE_W;

  // Failure causes
  localparam [2:0] CAUSE_NONE = 3'd0;
  localparam [2:0] CAUSE_LANE = 3'd1;
  localparam [2:0] CAUSE_RX_TIMEOUT = 3'd2;
  localparam [2:0] CAUSE_REPLAY = 3'd3;
  localparam [2:0] CAUSE_CRC = 3'd4;
  localparam [2:0] CAUSE_FAR_END = 3'd5;

  localparam [2:0] IDLE_RUN = 3'd4;
  localparam [15:0] DOWN_HOLD = 16'd64;

  // The first take after entering ready only loads the transmitter's output
  // register with a ready idle word, so nine takes cover eight words sent.
  localparam [3:0] READY_TAKES = 4'd9;

  // ----------------------------------------------------------------------------
  // Registers
  // ----------------------------------------------------------------------------
  reg [2:0] state_reg;
  reg [2:0] state_next;
  reg up_reg;
  reg [2:0] cause_reg;
  reg [2:0] fail_cause;
  reg enter_down_reg;

  reg [TW-1:0] local_reg;
  reg [2:0] idle_run_reg;
  reg [3:0] takes_reg;
  reg rx_word_reg;
  reg rx_idle_reg;

  reg [15:0] rx_left_reg;
  reg rx_check_reg;
  reg [15:0] window_left_reg;
  reg [7:0] crc_count_reg;
  reg [15:0] hold_left_reg;

  // ----------------------------------------------------------------------------
  // State decode
  // ----------------------------------------------------------------------------
  wire training = (state_reg == `GSF_LINK_TRAINING);
  wire running = (state_reg == `GSF_LINK_UP) || (state_reg == `GSF_LINK_DRAINING);
  wire draining = (state_reg == `GSF_LINK_DRAINING);
  wire entering_up = (state_next == `GSF_LINK_UP) && (state_reg != `GSF_LINK_UP);
  wire entering_train = (state_next == `GSF_LINK_TRAINING) && !training;
  wire entering_down = (state_next == `GSF_LINK_DOWN) && (state_reg != `GSF_LINK_DOWN);

  wire peer_ready = (peer_train_state == `GSF_TRAIN_READY);
  wire peer_locked = (peer_train_state == `GSF_TRAIN_LOCKED) || peer_ready;

  // ----------------------------------------------------------------------------
  // Received words
  // ----------------------------------------------------------------------------
  // Registered once, so the count sees a word in the same cycle as the
  // receiver's far-end state does.
  always @(posedge clk) begin
    if (!rst_n) begin
      rx_word_reg <= 1'b0;
      rx_idle_reg <= 1'b0;
    end else begin
      rx_word_reg <= rx_valid;
      rx_idle_reg <= rx_valid && rx_ctl && (rx_code == `GSF_K_IDLE);
    end
  end

  // ----------------------------------------------------------------------------
  // Local training state
  // ----------------------------------------------------------------------------
  wire [2:0] idle_run_inc = idle_run_reg + 3'd1;

  always @(posedge clk) begin
    if (!rst_n || entering_train) begin
      local_reg    <= `GSF_TRAIN_RESET;
      idle_run_reg <= 3'd0;
      takes_reg    <= 4'd0;
    end else if (training) begin
      case (local_reg)
        `GSF_TRAIN_RESET: begin
          if (rx_word_reg) begin
            if (!rx_idle_reg) begin
              idle_run_reg <= 3'd0;
            end else if (idle_run_inc == IDLE_RUN) begin
              local_reg <= `GSF_TRAIN_LOCKED;
            end else begin
              idle_run_reg <= idle_run_inc;
            end
          end
        end
        `GSF_TRAIN_LOCKED: begin
          if (peer_locked) begin
            local_reg <= `GSF_TRAIN_READY;
          end
        end
        default: begin
          if (tx_ready && (takes_reg != 4'hF)) begin
            takes_reg <= takes_reg + 4'd1;
          end
        end
      endcase
    end
  end

  wire local_ready = (local_reg == `GSF_TRAIN_READY);
  wire trained = training && local_ready && peer_ready && (takes_reg >= READY_TAKES);

  // ----------------------------------------------------------------------------
  // Receive timeout
  // ----------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      rx_left_reg  <= 16'd0;
      rx_check_reg <= 1'b0;
    end else if (entering_up || (running && rx_activity)) begin
      rx_left_reg  <= cfg_rx_timeout;
      rx_check_reg <= (cfg_rx_timeout != 16'd0);
    end else if (running && (rx_left_reg != 16'd0)) begin
      rx_left_reg <= rx_left_reg - 16'd1;
    end
  end

  wire fail_rx_timeout = rx_check_reg && (rx_left_reg == 16'd0) && !rx_activity;

  // ----------------------------------------------------------------------------
  // CRC error window
  // ----------------------------------------------------------------------------
  wire [1:0] crc_errors = {1'b0, ev_crc_err} + {1'b0, ev_lcw_err};
  wire [8:0] crc_sum = {1'b0, crc_count_reg} + {7'd0, crc_errors};
  wire window_last = (window_left_reg <= 16'd1);
  wire fail_crc = (cfg_crc_threshold != 8'd0) && (crc_sum >= {1'b0, cfg_crc_threshold});

  always @(posedge clk) begin
    if (!rst_n) begin
      window_left_reg <= 16'd0;
      crc_count_reg   <= 8'd0;
    end else if (entering_up || (running && window_last)) begin
      window_left_reg <= cfg_crc_window;
      crc_count_reg   <= 8'd0;
    end else if (running) begin
      window_left_reg <= window_left_reg - 16'd1;
      crc_count_reg   <= crc_sum[8] ? 8'hFF : crc_sum[7:0];
    end
  end

  // ----------------------------------------------------------------------------
  // Drain and down hold
  // ----------------------------------------------------------------------------
  wire drained = replay_empty && mask_acked;

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_left_reg <= 16'd0;
    end else if (entering_down) begin
      hold_left_reg <= DOWN_HOLD;
    end else if ((state_reg == `GSF_LINK_DOWN) || (draining && drained)) begin
      if (hold_left_reg != 16'd0) begin
        hold_left_reg <= hold_left_reg - 16'd1;
      end
    end else begin
      hold_left_reg <= cfg_loss_timeout;
    end
  end

  wire drain_done = draining && drained && (hold_left_reg == 16'd0);

  // ----------------------------------------------------------------------------
  // Failure causes, lowest code first
  // ----------------------------------------------------------------------------
  wire fail_replay = ev_replay_limit && (cfg_replay_limit != 8'd0);
  wire fail_far_end = !peer_ready;

  always @(*) begin
    if (!lane_up) begin
      fail_cause = CAUSE_LANE;
    end else if (fail_rx_timeout) begin
      fail_cause = CAUSE_RX_TIMEOUT;
    end else if (fail_replay) begin
      fail_cause = CAUSE_REPLAY;
    end else if (fail_crc) begin
      fail_cause = CAUSE_CRC;
    end else if (fail_far_end) begin
      fail_cause = CAUSE_FAR_END;
    end else begin
      fail_cause = CAUSE_NONE;
    end
  end

  // ----------------------------------------------------------------------------
  // Link state
  // ----------------------------------------------------------------------------
  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      `GSF_LINK_DISABLED: begin
        if (enable && lane_up && init_done) begin
          state_next = `GSF_LINK_TRAINING;
        end
      end
      `GSF_LINK_TRAINING: begin
        if (!lane_up) begin
          state_next = `GSF_LINK_DOWN;
        end else if (!enable) begin
          state_next = `GSF_LINK_DISABLED;
        end else if (trained) begin
          state_next = `GSF_LINK_UP;
        end
      end
      `GSF_LINK_UP: begin
        if (fail_cause != CAUSE_NONE) begin
          state_next = `GSF_LINK_DOWN;
        end else if (!enable) begin
          state_next = `GSF_LINK_DRAINING;
        end
      end
      `GSF_LINK_DRAINING: begin
        if (fail_cause != CAUSE_NONE) begin
          state_next = `GSF_LINK_DOWN;
        end else if (drain_done) begin
          state_next = `GSF_LINK_DISABLED;
        end
      end
      `GSF_LINK_DOWN: begin
        if (!enable) begin
          state_next = `GSF_LINK_DISABLED;
        end else if (lane_up && (hold_left_reg == 16'd0)) begin
          state_next = `GSF_LINK_TRAINING;
        end
      end
      default: state_next = `GSF_LINK_DISABLED;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg      <= `GSF_LINK_DISABLED;
      up_reg         <= 1'b0;
      cause_reg      <= CAUSE_NONE;
      enter_down_reg <= 1'b0;
    end else begin
      state_reg      <= state_next;
      up_reg         <= (state_next == `GSF_LINK_UP);
      enter_down_reg <= entering_down;
      if (entering_down) begin
        cause_reg <= fail_cause;
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Outputs
  // ----------------------------------------------------------------------------
  assign state = state_reg;
  assign state_up = up_reg;
  assign train = training ? local_reg : running ? `GSF_TRAIN_READY : `GSF_TRAIN_RESET;
  assign cause = cause_reg;
  assign enter_down = enter_down_reg;

endmodule
