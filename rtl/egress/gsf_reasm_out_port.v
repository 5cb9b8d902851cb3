// ============================================================================
// gsf_reasm_out_port.v
// Egress cell queue, half fetch and packet port
// ============================================================================
`include "gsf_defs.vh"

module gsf_reasm_out_port #(
    parameter FLOW_W   = 6,
    parameter CLASS_IW = 2
) (
    input wire clk,
    input wire rst_n,
    input wire port_rst_n,

    // Cells from the output list
    input  wire                            walk_busy,
    output wire                            queue_room,
    input  wire                            queue_push,
    input  wire [         `GSF_SLOT_W-1:0] queue_push_slot,
    input  wire [FLOW_W+1+`GSF_BCNT_W-1:0] queue_push_info,
    output wire                            queue_pop,

    // Buffer reads
    output wire                   out_rd_valid,
    input  wire                   out_rd_ready,
    output wire [`GSF_SLOT_W-1:0] out_rd_slot,
    output wire                   out_rd_half,
    input  wire                   out_rsp_valid,
    input  wire                   out_rsp_uncorr,
    input  wire [`GSF_HALF_W-1:0] out_rsp_data,

    // Packet port
    output wire                    m_axis_tvalid,
    input  wire                    m_axis_tready,
    output wire [            63:0] m_axis_tdata,
    output wire [             7:0] m_axis_tkeep,
    output wire                    m_axis_tlast,
    output wire [ `GSF_NODE_W-1:0] m_axis_tid,
    output wire [`GSF_CLASS_W-1:0] m_axis_tuser,

    // Slots leaving the output
    output wire                   m_out_free_valid,
    input  wire                   m_out_free_ready,
    output wire [`GSF_SLOT_W-1:0] m_out_free_slot,

    output wire ev_pkt_out
);

  localparam SW = `GSF_SLOT_W;
  localparam HW = `GSF_HALF_W;
  localparam BW = `GSF_BCNT_W;
  localparam NODE_IW = FLOW_W - CLASS_IW;
  localparam INFO_W = FLOW_W + 1 + BW;

  // Half buffer states
  localparam [1:0] HALF_FREE = 2'd0;
  localparam [1:0] HALF_WAIT = 2'd1;
  localparam [1:0] HALF_FULL = 2'd2;

  localparam [BW-1:0] HALF_BYTES = `GSF_HALF_BYTES;
  localparam [2:0] SHARED_BEAT = 3'd3;

  // ----------------------------------------------------------------------------
  // Cell queue toward output, two entries
  // ----------------------------------------------------------------------------
  // Entry {flow, end of packet, output bytes, slot} plus fetch flags
  reg [1:0] queue_valid_reg;
  reg [2*SW-1:0] queue_slot_reg;
  reg [2*INFO_W-1:0] queue_info_reg;
  reg [1:0] queue_lreq_reg;
  reg [1:0] queue_rreq_reg;

  wire [1:0] queue_used = {1'b0, queue_valid_reg[0]} + {1'b0, queue_valid_reg[1]} +
                          {1'b0, walk_busy};
  assign queue_room = queue_used < 2'd2;

  // ----------------------------------------------------------------------------
  // Half fetch
  // ----------------------------------------------------------------------------
  reg  [         1:0] left_state_reg;
  reg  [         1:0] right_state_reg;
  reg  [      HW-1:0] left_data_reg;
  reg  [      HW-1:0] right_data_reg;
  reg                 req_valid_reg;
  reg  [      SW-1:0] req_slot_reg;
  reg                 req_half_reg;
  reg                 req_entry_reg;
  reg  [         1:0] order_count_reg;
  reg  [         1:0] order_half_reg;

  wire [      BW-1:0] q0_bytes = queue_info_reg[BW-1:0];
  wire                left_done;
  wire                right_done;

  // Next cycle's cell queue, half states and beat
  reg  [         1:0] queue_valid_next;
  reg  [         1:0] queue_lreq_next;
  reg  [         1:0] queue_rreq_next;
  reg  [    2*SW-1:0] queue_slot_next;
  reg  [2*INFO_W-1:0] queue_info_next;
  reg  [         1:0] left_state_next;
  reg  [         1:0] right_state_next;
  wire [         2:0] beat_next;
  wire                beat_ready_next;
  wire                out_free_full_next;
  wire                head_fresh;
  wire [      BW-1:0] head_bytes_next;
  wire [         2:0] beat_count_next;
  wire                beat_last_next;
  wire                need_left_next;
  wire                need_right_next;
  wire                halves_ready_next;
  wire                beat_go_next;
  wire                left_done_next;
  wire                right_done_next;
  wire                left_free_next;
  wire                right_free_next;

  // The request leaves from flops. It is chosen a cycle ahead from the next
  // cycle's state, including the last beat of a half buffer in that cycle, so
  // a half buffer still asks for its next cell in the cycle of its last beat.
  // A cell that enters the head of an empty queue has no data yet and gives
  // no beat, so its info is left out to keep the link RAM read data off this
  // path.
  assign head_bytes_next = queue_pop ? queue_info_reg[INFO_W+:BW] : queue_info_reg[BW-1:0];
  assign beat_count_next = head_bytes_next[BW-1:3] + {2'b00, head_bytes_next[2:0] != 3'd0};
  assign beat_last_next = (beat_next == beat_count_next - 3'd1);
  assign need_left_next = (beat_next <= SHARED_BEAT);
  assign need_right_next = (beat_next >= SHARED_BEAT) && (head_bytes_next > HALF_BYTES);
  assign halves_ready_next = (!need_left_next || (left_state_next == HALF_FULL)) &&
                             (!need_right_next || (right_state_next == HALF_FULL));
  assign beat_go_next = queue_valid_next[0] && !head_fresh &&
                        (head_bytes_next != {BW{1'b0}}) && halves_ready_next &&
                        (!beat_last_next || !out_free_full_next) && beat_ready_next;
  assign left_done_next = beat_go_next && need_left_next &&
                          ((beat_next == SHARED_BEAT) || beat_last_next);
  assign right_done_next = beat_go_next && beat_last_next && (head_bytes_next > HALF_BYTES);
  assign left_free_next = (left_state_next == HALF_FREE) || left_done_next;
  assign right_free_next = (right_state_next == HALF_FREE) || right_done_next;

  // The second cell fetches a half only after the first has asked for it,
  // so each half buffer serves the cells in order.
  reg pick_valid;
  reg pick_half;
  reg pick_entry;

  always @(*) begin
    pick_valid = 1'b1;
    pick_half  = 1'b0;
    pick_entry = 1'b0;
    if (queue_valid_next[0] && !queue_lreq_next[0] && left_free_next) begin
      pick_half = 1'b0;
    end else if (queue_valid_next[0] && !queue_rreq_next[0] && right_free_next) begin
      pick_half = 1'b1;
    end else if (queue_valid_next[1] && !queue_lreq_next[1] && queue_lreq_next[0] &&
                 left_free_next) begin
      pick_entry = 1'b1;
    end else if (queue_valid_next[1] && !queue_rreq_next[1] && queue_rreq_next[0] &&
                 right_free_next) begin
      pick_half  = 1'b1;
      pick_entry = 1'b1;
    end else begin
      pick_valid = 1'b0;
    end
  end

  wire req_hold = req_valid_reg && !out_rd_ready;
  wire req_go = req_valid_reg && out_rd_ready;
  wire req_half = req_half_reg;
  wire req_entry = req_entry_reg;

  assign out_rd_valid = req_valid_reg;
  assign out_rd_slot  = req_slot_reg;
  assign out_rd_half  = req_half_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      req_valid_reg <= 1'b0;
    end else if (!req_hold) begin
      req_valid_reg <= pick_valid;
    end
  end

  // A held request for the second cell follows it when the first leaves
  always @(posedge clk) begin
    if (!req_hold) begin
      req_slot_reg  <= queue_slot_next[pick_entry*SW+:SW];
      req_half_reg  <= pick_half;
      req_entry_reg <= pick_entry;
    end else if (queue_pop) begin
      req_entry_reg <= 1'b0;
    end
  end

  // Answers return in request order, at least two cycles after the request.
  // The halves asked for and not yet answered wait in a two-entry queue, one
  // entry per half buffer.
  wire rsp_half = order_half_reg[0];
  wire rsp_left = out_rsp_valid && !rsp_half;
  wire rsp_right = out_rsp_valid && rsp_half;
  wire [1:0] order_kept = order_count_reg - {1'b0, out_rsp_valid};
  wire [1:0] order_shifted = out_rsp_valid ? {1'b0, order_half_reg[1]} : order_half_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      order_count_reg <= 2'd0;
    end else begin
      order_count_reg <= order_kept + {1'b0, req_go};
    end
  end

  always @(posedge clk) begin
    order_half_reg <= order_shifted;
    if (req_go) begin
      order_half_reg[order_kept[0]] <= req_half;
    end
  end

  // ----------------------------------------------------------------------------
  // Beats
  // ----------------------------------------------------------------------------
  reg [2:0] beat_reg;
  wire [2:0] beat_count = (q0_bytes[BW-1:3] + {2'b00, q0_bytes[2:0] != 3'd0});
  wire beat_last = (beat_reg == beat_count - 3'd1);
  wire need_left = (beat_reg <= SHARED_BEAT);
  wire need_right = (beat_reg >= SHARED_BEAT) && (q0_bytes > HALF_BYTES);
  wire       halves_ready = (!need_left || (left_state_reg == HALF_FULL)) &&
                            (!need_right || (right_state_reg == HALF_FULL));
  wire out_free_full;
  wire out_free_empty;
  wire q0_empty_cell = queue_valid_reg[0] && (q0_bytes == {BW{1'b0}});
  wire       beat_valid = queue_valid_reg[0] && !q0_empty_cell && halves_ready &&
                          (!beat_last || !out_free_full);
  wire beat_ready;
  wire beat_go = beat_valid && beat_ready;
  assign left_done  = beat_go && need_left && ((beat_reg == SHARED_BEAT) || beat_last);
  assign right_done = beat_go && beat_last && (q0_bytes > HALF_BYTES);
  assign queue_pop  = (beat_go && beat_last) || (q0_empty_cell && !out_free_full);

  wire    [2*HW-1:0] cell_data = {right_data_reg, left_data_reg};
  wire    [    63:0] beat_raw = cell_data[beat_reg*64+:64];
  reg     [     7:0] beat_keep;
  reg     [    63:0] beat_data;
  integer            byte_index;
  always @(*) begin
    for (byte_index = 0; byte_index < 8; byte_index = byte_index + 1) begin
      beat_keep[byte_index] = ({beat_reg, 3'b000} + byte_index[BW-1:0]) < q0_bytes;
      beat_data[byte_index*8+:8] = beat_raw[byte_index*8+:8] & {8{beat_keep[byte_index]}};
    end
  end

  wire [  FLOW_W-1:0] q0_flow = queue_info_reg[BW+1+:FLOW_W];
  wire [ NODE_IW-1:0] q0_node = q0_flow[FLOW_W-1:CLASS_IW];
  wire [CLASS_IW-1:0] q0_class = q0_flow[CLASS_IW-1:0];

  // ----------------------------------------------------------------------------
  // Output register
  // ----------------------------------------------------------------------------
  localparam BEAT_W = 64 + 8 + 1 + `GSF_NODE_W + `GSF_CLASS_W;

  wire [BEAT_W-1:0] beat_word = {
    beat_data,
    beat_keep,
    beat_last && queue_info_reg[BW],
    {{(`GSF_NODE_W - NODE_IW) {1'b0}}, q0_node},
    {{(`GSF_CLASS_W - CLASS_IW) {1'b0}}, q0_class}
  };
  wire [BEAT_W-1:0] axis_word;

  // The skid also takes rst_n itself, a cycle ahead of this unit's reset, so
  // m_axis_tvalid is low at the end of a reset of one cycle.
  gsf_reasm_skid #(
      .WIDTH(BEAT_W)
  ) u_out_skid (
      .clk         (clk),
      .rst_n       (rst_n && port_rst_n),
      .s_valid     (beat_valid),
      .s_ready     (beat_ready),
      .s_ready_next(beat_ready_next),
      .s_data      (beat_word),
      .m_valid     (m_axis_tvalid),
      .m_ready     (m_axis_tready),
      .m_data      (axis_word)
  );

  assign {m_axis_tdata, m_axis_tkeep, m_axis_tlast, m_axis_tid, m_axis_tuser} = axis_word;

  // The packet event is registered, so m_axis_tready reaches no output
  reg pkt_out_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pkt_out_reg <= 1'b0;
    end else begin
      pkt_out_reg <= m_axis_tvalid && m_axis_tready && m_axis_tlast;
    end
  end

  assign ev_pkt_out = pkt_out_reg;

  assign beat_next  = queue_pop ? 3'd0 : beat_go ? beat_reg + 3'd1 : beat_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_reg <= 3'd0;
    end else begin
      beat_reg <= beat_next;
    end
  end

  // ----------------------------------------------------------------------------
  // Half buffers
  // ----------------------------------------------------------------------------
  // Payload errors found here are past the CRC check and only counted
  /* verilator lint_off UNUSEDSIGNAL */
  wire rsp_uncorr_unused = out_rsp_uncorr;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(*) begin
    left_state_next = left_state_reg;
    if (req_go && !req_half) begin
      left_state_next = HALF_WAIT;
    end else if (rsp_left) begin
      left_state_next = HALF_FULL;
    end else if (left_done) begin
      left_state_next = HALF_FREE;
    end
    right_state_next = right_state_reg;
    if (req_go && req_half) begin
      right_state_next = HALF_WAIT;
    end else if (rsp_right) begin
      right_state_next = HALF_FULL;
    end else if (right_done) begin
      right_state_next = HALF_FREE;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      left_state_reg  <= HALF_FREE;
      right_state_reg <= HALF_FREE;
    end else begin
      left_state_reg  <= left_state_next;
      right_state_reg <= right_state_next;
    end
  end

  always @(posedge clk) begin
    if (rsp_left) begin
      left_data_reg <= out_rsp_data;
    end
    if (rsp_right) begin
      right_data_reg <= out_rsp_data;
    end
  end

  // ----------------------------------------------------------------------------
  // Cell queue update
  // ----------------------------------------------------------------------------
  reg [1:0] lreq_marked;
  reg [1:0] rreq_marked;

  always @(*) begin
    lreq_marked = queue_lreq_reg;
    rreq_marked = queue_rreq_reg;
    if (req_go && !req_half) begin
      lreq_marked[req_entry] = 1'b1;
    end
    if (req_go && req_half) begin
      rreq_marked[req_entry] = 1'b1;
    end
  end

  wire [BW-1:0] push_bytes = queue_push_info[BW-1:0];
  wire          push_lreq = (push_bytes == {BW{1'b0}});
  wire          push_rreq = (push_bytes <= HALF_BYTES);
  wire          push_to_second = queue_pop ? queue_valid_reg[1] : queue_valid_reg[0];
  assign head_fresh = queue_push && !push_to_second;

  always @(*) begin
    queue_valid_next = queue_valid_reg;
    queue_lreq_next  = lreq_marked;
    queue_rreq_next  = rreq_marked;
    queue_slot_next  = queue_slot_reg;
    queue_info_next  = queue_info_reg;
    if (queue_pop) begin
      queue_valid_next            = {1'b0, queue_valid_reg[1]};
      queue_lreq_next[0]          = lreq_marked[1];
      queue_rreq_next[0]          = rreq_marked[1];
      queue_slot_next[SW-1:0]     = queue_slot_reg[2*SW-1:SW];
      queue_info_next[INFO_W-1:0] = queue_info_reg[2*INFO_W-1:INFO_W];
    end
    if (queue_push) begin
      if (push_to_second) begin
        queue_valid_next[1]                = 1'b1;
        queue_lreq_next[1]                 = push_lreq;
        queue_rreq_next[1]                 = push_rreq;
        queue_slot_next[2*SW-1:SW]         = queue_push_slot;
        queue_info_next[2*INFO_W-1:INFO_W] = queue_push_info;
      end else begin
        queue_valid_next[0]         = 1'b1;
        queue_lreq_next[0]          = push_lreq;
        queue_rreq_next[0]          = push_rreq;
        queue_slot_next[SW-1:0]     = queue_push_slot;
        queue_info_next[INFO_W-1:0] = queue_push_info;
      end
    end
  end

  // Request flags are reset to keep the half pick known behind an empty
  // entry in a netlist that starts from unknown state
  always @(posedge clk) begin
    if (!rst_n) begin
      queue_valid_reg <= 2'b00;
      queue_lreq_reg  <= 2'b00;
      queue_rreq_reg  <= 2'b00;
    end else begin
      queue_valid_reg <= queue_valid_next;
      queue_lreq_reg  <= queue_lreq_next;
      queue_rreq_reg  <= queue_rreq_next;
    end
  end

  always @(posedge clk) begin
    queue_slot_reg <= queue_slot_next;
    queue_info_reg <= queue_info_next;
  end

  // ----------------------------------------------------------------------------
  // Slots leaving the output
  // ----------------------------------------------------------------------------
  wire [1:0] out_free_count;
  wire       out_free_take = m_out_free_valid && m_out_free_ready;

  gsf_fifo #(
      .WIDTH(SW),
      .DEPTH(2)
  ) u_out_free_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (queue_pop),
      .push_data(queue_slot_reg[SW-1:0]),
      .full     (out_free_full),
      .pop      (out_free_take),
      .pop_data (m_out_free_slot),
      .empty    (out_free_empty),
      .count    (out_free_count)
  );

  assign m_out_free_valid = !out_free_empty;

  // A cell leaves the queue only while this FIFO has room, so every push lands
  wire [1:0] out_free_count_next = out_free_count + {1'b0, queue_pop} - {1'b0, out_free_take};
  assign out_free_full_next = (out_free_count_next == 2'd2);

endmodule
