// ============================================================================
// gsf_tb_fe_port.sv
// Link layer of one fabric-element port
// ============================================================================
`include "gsf_defs.vh"

module gsf_tb_fe_port #(
    parameter logic [ 2:0] PLANE          = 3'd0,
    parameter logic [ 5:0] OWN_NODE       = 6'h3F,
    parameter int          INIT_OPEN      = 0,
    parameter int          ACK_TIMER      = 32,
    parameter int          ACK_CELLS      = 4,
    parameter int          REPLAY_TIMEOUT = 256,
    parameter int          LOCK_IDLES     = 4,
    parameter int          READY_IDLES    = 8,
    parameter int          KEEPALIVE      = 256,
    parameter logic [31:0] SEED           = 32'h0000_0001
) (
    input  logic                        clk,
    input  logic                        enable,
    input  logic                        rx_valid,
    input  logic                        rx_ctl,
    input  logic [                31:0] rx_data,
    input  logic                        tx_ready,
    output logic                        tx_valid,
    output logic                        tx_ctl,
    output logic [                31:0] tx_data,
    output logic                        link_up,
    output logic                        cell_out_valid,
    output logic [               511:0] cell_out,
    input  logic                        cell_in_avail,
    input  logic [               511:0] cell_in,
    output logic                        cell_in_pop,
    input  logic                        corrupt_rx_pulse,
    input  logic                        corrupt_tx_pulse,
    input  logic                        corrupt_lcw_pulse,
    input  logic [                15:0] corrupt_rx_permille,
    input  logic [                15:0] corrupt_tx_permille,
    input  logic                        lose_nak_tx_pulse,
    input  logic                        lose_nak_rx_pulse,
    input  logic                        limit_hold,
    input  logic [                31:0] ctrl_match,
    input  logic                        ctrl_discard,
    output logic                        ctrl_seen,
    output logic                        ctrl_discarded,
    output logic [gsf_tb_pkg::FC_W-1:0] counters
);

  import gsf_tb_pkg::*;

  localparam logic [5:0] WINDOW = 6'd32;

  // ----------------------------------------------------------------------------
  // Training state
  // ----------------------------------------------------------------------------
  logic [  1:0] train;
  logic [  1:0] peer_train;
  logic [  5:0] peer_node;
  logic [  2:0] peer_plane;
  logic         up;
  int           good_idles;
  int           ready_sent;

  // ----------------------------------------------------------------------------
  // Receive state
  // ----------------------------------------------------------------------------
  logic [511:0] rx_cell;
  int           rx_index;
  logic [  5:0] rx_expected;
  logic         nak_state;
  logic         nak_pending;
  int           accepted_since_ack;
  int           ack_age;
  logic [  5:0] limit_sent;
  logic [  5:0] limit_held;
  logic         lcw_first;
  int           since_lcw;

  // ----------------------------------------------------------------------------
  // Transmit state
  // ----------------------------------------------------------------------------
  logic [511:0] replay_buffer      [      32];
  logic [  5:0] tx_una;
  logic [  5:0] tx_nxt;
  logic [  5:0] tx_top;
  logic [  5:0] tx_limit;
  logic [511:0] tx_cell;
  int           tx_index;
  int           replay_timer;

  // ----------------------------------------------------------------------------
  // Hooks
  // ----------------------------------------------------------------------------
  int           corrupt_rx_left;
  int           corrupt_tx_left;
  int           corrupt_lcw_left;
  int           lose_nak_tx_left;
  int           lose_nak_rx_left;
  logic [ 31:0] rng;
  logic [ 31:0] count              [FC_COUNT];

  initial begin
    rng = SEED;
    for (int index = 0; index < FC_COUNT; index++) count[index] = 32'd0;
    corrupt_rx_left = 0;
    corrupt_tx_left = 0;
    corrupt_lcw_left = 0;
    lose_nak_tx_left = 0;
    lose_nak_rx_left = 0;
    tx_valid = 1'b0;
    tx_ctl = 1'b0;
    tx_data = 32'd0;
    cell_out_valid = 1'b0;
    cell_out = '0;
    cell_in_pop = 1'b0;
    ctrl_seen = 1'b0;
    ctrl_discarded = 1'b0;
    link_up = 1'b0;
    reset_link();
  end

  for (genvar index = 0; index < FC_COUNT; index++) begin : g_count
    assign counters[32*index+:32] = count[index];
  end

  function automatic logic in_range(input logic [5:0] value, input logic [5:0] low,
                                    input logic [5:0] high);
    return 6'(value - low) <= 6'(high - low);
  endfunction

  function automatic logic chance(input logic [15:0] permille);
    rng = rand_next(rng);
    return (rng % 1000) < permille;
  endfunction

  task automatic reset_link();
    train = `GSF_TRAIN_RESET;
    peer_train = `GSF_TRAIN_RESET;
    peer_node = 6'd0;
    peer_plane = 3'd0;
    up = 1'b0;
    good_idles = 0;
    ready_sent = 0;
    rx_index = 0;
    rx_expected = 6'd0;
    nak_state = 1'b0;
    nak_pending = 1'b0;
    accepted_since_ack = 0;
    ack_age = 0;
    limit_sent = 6'd0;
    limit_held = WINDOW;
    lcw_first = 1'b0;
    since_lcw = 0;
    tx_una = 6'd0;
    tx_nxt = 6'd0;
    tx_top = 6'd0;
    tx_limit = INIT_OPEN ? WINDOW : 6'd0;
    tx_index = 0;
    replay_timer = 0;
  endtask

  task automatic bump(input int index);
    if (count[index] != 32'hFFFF_FFFF) count[index] = count[index] + 32'd1;
  endtask

  // ----------------------------------------------------------------------------
  // Control cell match
  // ----------------------------------------------------------------------------
  function automatic logic ctrl_match_hit(input logic [511:0] frame);
    logic [31:0] entry;
    if (!ctrl_match[CM_ENABLE] || frame[7:0] != `GSF_K_CTRL) return 1'b0;
    if (frame[`GSF_HDR_DEST] != ctrl_match[CM_DEST+:6]) return 1'b0;
    for (int index = 1; index <= 13; index++) begin
      entry = frame[32*(2+index)+:32];
      if (index <= int'(frame[`GSF_HDR_BCNT]) && entry[31:29] == ctrl_match[CM_TYPE+:3] &&
          entry[28:26] == ctrl_match[CM_CLASS+:3] && entry[25:11] == ctrl_match[CM_COUNT+:15])
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // ----------------------------------------------------------------------------
  // Receive side
  // ----------------------------------------------------------------------------
  task automatic receive_error();
    if (!nak_state) begin
      nak_state   = 1'b1;
      nak_pending = 1'b1;
    end
  endtask

  task automatic receive_cell(output logic deliver);
    logic [511:0] frame;
    logic         inject;
    deliver = 1'b0;
    frame   = rx_cell;
    inject  = 1'b0;
    if (corrupt_rx_left > 0) begin
      corrupt_rx_left--;
      inject = 1'b1;
    end else if (corrupt_rx_permille != 0 && chance(corrupt_rx_permille)) inject = 1'b1;
    if (inject) begin
      frame[200] = ~frame[200];
      bump(FC_INJ_RX);
    end

    if (!cell_crc_ok(frame)) begin
      bump(FC_RX_CRC);
      receive_error();
    end else if (frame[`GSF_HDR_LSEQ] != rx_expected) begin
      bump(FC_RX_SEQ);
      receive_error();
    end else begin
      rx_expected = rx_expected + 6'd1;
      nak_state   = 1'b0;
      accepted_since_ack++;
      bump(FC_RX_CELL);
      if (frame[7:0] == `GSF_K_CTRL) bump(FC_RX_CTRL);
      if (ctrl_match_hit(frame)) begin
        ctrl_seen <= 1'b1;

        // A reserved opcode makes the destination node discard the cell whole
        // after the link layer has accepted it, so no replay brings it back.
        if (ctrl_discard) begin
          frame[`GSF_HDR_CLASS] = CTRL_OPCODE_RESERVED;
          ctrl_discarded <= 1'b1;
        end
      end
      cell_out <= frame;
      deliver = 1'b1;
    end
  endtask

  task automatic receive_lcw(input logic [31:0] word);
    logic [5:0] ack;
    logic       nak;
    logic [5:0] limit;
    if (lcw_crc8(word[23:0]) != word[31:24]) begin
      bump(FC_RX_LCW_ERR);
      return;
    end
    ack   = word[`GSF_LCW_ACK_LSB+:6];
    nak   = word[`GSF_LCW_NAK_BIT];
    limit = word[`GSF_LCW_LIMIT_LSB+:6];
    if (nak && lose_nak_rx_left > 0) begin
      lose_nak_rx_left--;
      bump(FC_NAK_LOST);
      return;
    end
    tx_limit = limit;
    if (in_range(ack, tx_una, tx_top)) begin
      if (ack != tx_una) begin
        if (!in_range(tx_nxt, ack, tx_top)) tx_nxt = ack;
        tx_una = ack;
        replay_timer = 0;
      end
      if (nak) begin
        bump(FC_NAK_RX);
        if (tx_nxt != ack) bump(FC_TX_REPLAY);
        tx_nxt = ack;
        replay_timer = 0;
      end
    end
  endtask

  task automatic receive_word(output logic deliver);
    deliver = 1'b0;
    if (!rx_valid) return;
    if (rx_ctl) begin
      if (rx_index != 0) begin
        bump(FC_FRAMING);
        if (up) begin
          bump(FC_RX_CRC);
          receive_error();
        end
        rx_index = 0;
      end
      if (rx_data[7:0] != `GSF_K_IDLE) good_idles = 0;
      case (rx_data[7:0])
        `GSF_K_IDLE: begin
          peer_train = rx_data[`GSF_IDLE_STATE_LSB+:2];
          if (peer_train == 2'd3) peer_train = `GSF_TRAIN_RESET;
          peer_node  = rx_data[`GSF_IDLE_NODE_LSB+:6];
          peer_plane = rx_data[`GSF_IDLE_PLANE_LSB+:3];
          if (good_idles < LOCK_IDLES) good_idles++;
        end
        `GSF_K_LCW: if (up) receive_lcw(rx_data);
        `GSF_K_DATA, `GSF_K_CTRL: begin
          rx_cell[31:0] = rx_data;
          rx_index = 1;
        end
        default: bump(FC_FRAMING);
      endcase
    end else if (rx_index != 0) begin
      rx_cell[32*rx_index+:32] = rx_data;
      rx_index++;
      if (rx_index == `GSF_CELL_WORDS) begin
        rx_index = 0;
        if (up) receive_cell(deliver);
      end
    end else begin
      good_idles = 0;
    end
  endtask

  // ----------------------------------------------------------------------------
  // Training
  // ----------------------------------------------------------------------------
  task automatic train_step();
    if (up) begin
      if (peer_train != `GSF_TRAIN_READY) begin
        reset_link();
      end
      return;
    end
    case (train)
      `GSF_TRAIN_RESET: if (good_idles >= LOCK_IDLES) train = `GSF_TRAIN_LOCKED;
      `GSF_TRAIN_LOCKED:
      if (peer_train == `GSF_TRAIN_LOCKED || peer_train == `GSF_TRAIN_READY)
        train = `GSF_TRAIN_READY;
      default: begin
        if (peer_train == `GSF_TRAIN_READY && ready_sent >= READY_IDLES) begin
          up = 1'b1;
          lcw_first = 1'b1;
          bump(FC_LINK_UP);
        end else if (peer_train == `GSF_TRAIN_RESET) begin
          train = `GSF_TRAIN_RESET;
          good_idles = 0;
        end
      end
    endcase
  endtask

  // ----------------------------------------------------------------------------
  // Transmit side
  // ----------------------------------------------------------------------------
  function automatic logic [5:0] limit_now();
    return limit_hold ? limit_held : 6'(rx_expected + WINDOW);
  endfunction

  task automatic start_cell(input logic [511:0] frame, input logic resend);
    logic inject;
    tx_cell = frame;
    inject  = 1'b0;
    if (corrupt_tx_left > 0) begin
      corrupt_tx_left--;
      inject = 1'b1;
    end else if (corrupt_tx_permille != 0 && chance(corrupt_tx_permille)) inject = 1'b1;
    if (inject) begin
      tx_cell[300] = ~tx_cell[300];
      bump(FC_INJ_TX);
    end
    bump(resend ? FC_TX_RESENT : FC_TX_NEW);
    tx_valid <= 1'b1;
    tx_ctl   <= 1'b1;
    tx_data  <= tx_cell[31:0];
    tx_index = 1;
  endtask

  task automatic transmit_word();
    logic [511:0] frame;
    logic [  5:0] limit;
    logic         lcw_due;
    cell_in_pop <= 1'b0;
    if (!tx_ready) return;

    if (tx_index != 0) begin
      tx_valid <= 1'b1;
      tx_ctl   <= 1'b0;
      tx_data  <= tx_cell[32*tx_index+:32];
      tx_index = (tx_index == `GSF_CELL_WORDS - 1) ? 0 : tx_index + 1;
      return;
    end

    if (!up) begin
      if (train == `GSF_TRAIN_READY && ready_sent < READY_IDLES) ready_sent++;
      tx_valid <= 1'b1;
      tx_ctl   <= 1'b1;
      tx_data  <= idle_build(train, OWN_NODE, PLANE);
      return;
    end

    limit = limit_now();
    lcw_due = nak_pending || lcw_first || accepted_since_ack >= ACK_CELLS ||
        (accepted_since_ack > 0 && ack_age >= ACK_TIMER) ||
        (limit != limit_sent && !limit_hold && since_lcw >= ACK_TIMER) || since_lcw >= KEEPALIVE;
    if (nak_pending && lose_nak_tx_left > 0) begin
      lose_nak_tx_left--;
      nak_pending = 1'b0;
      bump(FC_NAK_LOST);
    end
    if (lcw_due) begin
      if (nak_pending) bump(FC_NAK_TX);
      tx_valid <= 1'b1;
      tx_ctl   <= 1'b1;
      if (corrupt_lcw_left > 0) begin
        corrupt_lcw_left--;
        bump(FC_INJ_LCW);
        tx_data <= lcw_build(rx_expected, nak_pending, limit) ^ 32'h0100_0000;
      end else begin
        tx_data <= lcw_build(rx_expected, nak_pending, limit);
      end
      limit_sent = limit;
      nak_pending = 1'b0;
      lcw_first = 1'b0;
      accepted_since_ack = 0;
      ack_age = 0;
      since_lcw = 0;
      return;
    end

    if (tx_nxt != tx_top) begin
      start_cell(replay_buffer[tx_nxt[4:0]], 1'b1);
      tx_nxt = tx_nxt + 6'd1;
      return;
    end

    if (cell_in_avail && 6'(tx_top - tx_una) < WINDOW &&
        6'(tx_limit - tx_top) != 6'd0 && 6'(tx_limit - tx_top) <= WINDOW) begin
      frame = cell_in;
      frame[`GSF_HDR_LSEQ] = tx_top;
      frame = cell_seal(frame);
      replay_buffer[tx_top[4:0]] = frame;
      cell_in_pop <= 1'b1;
      start_cell(frame, 1'b0);
      tx_top = tx_top + 6'd1;
      tx_nxt = tx_top;
      return;
    end

    tx_valid <= 1'b1;
    tx_ctl   <= 1'b1;
    tx_data  <= idle_build(train, OWN_NODE, PLANE);
  endtask

  // ----------------------------------------------------------------------------
  // Cycle
  // ----------------------------------------------------------------------------
  always @(posedge clk) begin
    logic deliver;
    if (corrupt_rx_pulse) corrupt_rx_left++;
    if (corrupt_tx_pulse) corrupt_tx_left++;
    if (corrupt_lcw_pulse) corrupt_lcw_left++;
    if (lose_nak_tx_pulse) lose_nak_tx_left++;
    if (lose_nak_rx_pulse) lose_nak_rx_left++;
    cell_out_valid <= 1'b0;
    ctrl_seen <= 1'b0;
    ctrl_discarded <= 1'b0;

    if (!enable) begin
      if (up || train != `GSF_TRAIN_RESET || good_idles != 0) reset_link();
      link_up <= 1'b0;
      tx_valid <= 1'b0;
      tx_ctl <= 1'b0;
      tx_data <= 32'd0;
      cell_in_pop <= 1'b0;
    end else begin
      receive_word(deliver);
      if (deliver) cell_out_valid <= 1'b1;
      train_step();
      if (!limit_hold) limit_held = limit_now();
      if (accepted_since_ack > 0) ack_age++;
      since_lcw++;
      if (6'(tx_top - tx_una) != 6'd0) begin
        replay_timer++;
        if (replay_timer >= REPLAY_TIMEOUT) begin
          replay_timer = 0;
          tx_nxt = tx_una;
          bump(FC_TX_REPLAY);
        end
      end else begin
        replay_timer = 0;
      end
      transmit_word();
      link_up <= up;
    end
  end

endmodule
