// ============================================================================
// gsf_link_rx_lcw.v
// ACK, NAK and keep-alive requests of the link receiver
// ============================================================================
`include "gsf_defs.vh"

module gsf_link_rx_lcw (
    input wire clk,
    input wire rst_n,

    input wire [15:0] cfg_ack_timer,
    input wire        running,
    input wire        nak_start,
    input wire        take_expected,

    output wire lcw_tx_req,
    output wire lcw_tx_nak,
    input  wire lcw_tx_done
);

  localparam [2:0] ACK_CELLS = 3'd4;

  // Keep-alive LCW after this many cycles without one
  localparam [7:0] ALIVE_LAST = 8'hFF;

  // ----------------------------------------------------------------------------
  // Link control requests
  // ----------------------------------------------------------------------------
  reg         lcw_req_reg;
  reg  [15:0] ack_timer_reg;
  reg  [ 7:0] alive_timer_reg;
  reg  [ 2:0] ack_cells_reg;
  reg         nak_pending_reg;
  reg         running_reg;
  reg         raise_prev_reg;
  reg         nak_prev_reg;
  reg         take_prev_reg;

  wire        timer_due;
  wire        alive_due;
  wire        lcw_raise;
  wire        lcw_due;

  // lcw_tx_done reports the word sent in the cycle before, which carried the
  // ACK and NAK of that cycle. A NAK, an entry to up or a cell accepted in
  // that cycle is therefore kept for the next word, so a second request
  // stands while the first is still being reported. The cell count and the
  // timers restart with lcw_tx_done and raise no request in that cycle.
  assign timer_due = (ack_cells_reg != 3'd0) && (ack_timer_reg >= cfg_ack_timer);
  assign alive_due = (alive_timer_reg == ALIVE_LAST);
  assign lcw_raise = (running && !running_reg) || nak_start;
  assign lcw_due = lcw_raise ||
      (!lcw_tx_done && ((ack_cells_reg >= ACK_CELLS) || timer_due || alive_due));

  always @(posedge clk) begin
    if (!rst_n) begin
      running_reg <= 1'b0;
    end else begin
      running_reg <= running;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || !running) begin
      raise_prev_reg <= 1'b0;
      nak_prev_reg   <= 1'b0;
      take_prev_reg  <= 1'b0;
    end else begin
      raise_prev_reg <= lcw_raise;
      nak_prev_reg   <= nak_start;
      take_prev_reg  <= take_expected;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || !running) begin
      lcw_req_reg     <= 1'b0;
      nak_pending_reg <= 1'b0;
      ack_timer_reg   <= 16'd0;
      alive_timer_reg <= 8'd0;
      ack_cells_reg   <= 3'd0;
    end else begin
      if (lcw_due) begin
        lcw_req_reg <= 1'b1;
      end else if (lcw_tx_done && !raise_prev_reg) begin
        lcw_req_reg <= 1'b0;
      end

      if (nak_start) begin
        nak_pending_reg <= 1'b1;
      end else if (lcw_tx_done && !nak_prev_reg) begin
        nak_pending_reg <= 1'b0;
      end

      // Both timers restart one cycle after the word went out, so they
      // start from the count they would have reached by then
      if (lcw_tx_done) begin
        ack_timer_reg   <= {15'd0, take_prev_reg};
        alive_timer_reg <= 8'd1;
        ack_cells_reg   <= {2'b00, take_expected} + {2'b00, take_prev_reg};
      end else begin
        if ((ack_cells_reg != 3'd0) && (ack_timer_reg != 16'hFFFF)) begin
          ack_timer_reg <= ack_timer_reg + 16'd1;
        end
        if (alive_timer_reg != ALIVE_LAST) begin
          alive_timer_reg <= alive_timer_reg + 8'd1;
        end
        if (take_expected && (ack_cells_reg != 3'd7)) begin
          ack_cells_reg <= ack_cells_reg + 3'd1;
        end
      end
    end
  end

  assign lcw_tx_req = lcw_req_reg;
  assign lcw_tx_nak = nak_pending_reg;

endmodule
