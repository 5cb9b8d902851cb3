// ============================================================================
// gsf_reasm_out.v
// Egress link RAM, output list, discards and packet output
// ============================================================================
`include "gsf_defs.vh"

module gsf_reasm_out #(
    parameter EBUF_CELLS = 1024,
    parameter FLOW_W     = 6,
    parameter CLASS_IW   = 2
) (
    input wire clk,
    input wire rst_n,
    input wire scrub_en,

    // Link RAM initialization, one slot a cycle
    input wire                   init_valid,
    input wire [`GSF_SLOT_W-1:0] init_slot,

    // Chain write from the update stage, always taken
    input wire                   chain_valid,
    input wire [`GSF_SLOT_W-1:0] chain_slot,
    input wire [`GSF_SLOT_W-1:0] chain_next,
    input wire [`GSF_BCNT_W-1:0] chain_obytes,
    input wire                   chain_eop,
    input wire [     FLOW_W-1:0] chain_flow,

    // Good packets onto the output list
    input  wire                   s_splice_valid,
    output wire                   s_splice_ready,
    input  wire [`GSF_SLOT_W-1:0] s_splice_head,
    input  wire [`GSF_SLOT_W-1:0] s_splice_tail,
    input  wire [            7:0] s_splice_cells,
    input  wire [`GSF_BCNT_W-1:0] s_splice_obytes,
    input  wire                   s_splice_eop,
    input  wire [     FLOW_W-1:0] s_splice_flow,

    // Chains to discard
    input  wire                   s_disc_valid,
    output wire                   s_disc_ready,
    input  wire [`GSF_SLOT_W-1:0] s_disc_head,
    input  wire [            7:0] s_disc_cells,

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

    // Freed slots
    output wire                   m_out_free_valid,
    input  wire                   m_out_free_ready,
    output wire [`GSF_SLOT_W-1:0] m_out_free_slot,
    output wire                   m_disc_free_valid,
    input  wire                   m_disc_free_ready,
    output wire [`GSF_SLOT_W-1:0] m_disc_free_slot,
    output wire [            1:0] space_cells,

    // Events and errors
    output wire ev_pkt_out,
    output wire ecc_corr,
    output wire ecc_uncorr,
    output wire ecc_repair
);

  localparam SW = `GSF_SLOT_W;
  localparam HW = `GSF_HALF_W;
  localparam BW = `GSF_BCNT_W;
  localparam ADDR_W = $clog2(EBUF_CELLS);
  localparam NODE_IW = FLOW_W - CLASS_IW;

  // Link entry {flow, end of packet, output bytes, next}
  localparam INFO_W = FLOW_W + 1 + BW;
  localparam LINK_W = INFO_W + SW;

  // Half buffer states
  localparam [1:0] HALF_FREE = 2'd0;
  localparam [1:0] HALF_WAIT = 2'd1;
  localparam [1:0] HALF_FULL = 2'd2;

  localparam [BW-1:0] HALF_BYTES = `GSF_HALF_BYTES;
  localparam [2:0] SHARED_BEAT = 3'd3;
  localparam [7:0] CELLS_ONE = 8'd1;

  // ----------------------------------------------------------------------------
  // Link RAM ports
  // ----------------------------------------------------------------------------
  reg walk_busy_reg;
  reg [ADDR_W:0] list_count_reg;
  reg [SW-1:0] list_head_reg;
  reg [SW-1:0] list_tail_reg;
  reg [INFO_W-1:0] list_tail_info_reg;
  reg disc_active_reg;
  reg disc_busy_reg;
  reg [SW-1:0] disc_slot_reg;
  reg [7:0] disc_left_reg;

  wire walk_direct;
  wire walk_read;
  wire walk_return;
  wire splice_write;
  wire splice_take;
  wire disc_read;

  // The small build addresses with the low slot bits only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SW-1:0] link_wr_slot = init_valid ? init_slot : chain_valid ? chain_slot : list_tail_reg;
  wire [SW-1:0] link_rd_slot = walk_read ? list_head_reg : disc_slot_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  wire link_wr_req = init_valid || chain_valid || splice_write;
  wire [LINK_W-1:0] link_wr_data = init_valid ? {LINK_W{1'b0}} :
                                   chain_valid ? {chain_flow, chain_eop, chain_obytes, chain_next} :
                                                 {list_tail_info_reg, s_splice_head};
  wire link_rd_req = walk_read || disc_read;
  /* verilator lint_off UNUSEDSIGNAL */
  wire link_rvalid;
  wire link_rd_corr;
  wire link_rd_uncorr;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [LINK_W-1:0] link_rdata;

  gsf_ram_mirror_2p #(
      .DEPTH (EBUF_CELLS),
      .DATA_W(LINK_W)
  ) u_link_ram (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd_req       (link_rd_req),
      .rd_addr      (link_rd_slot[ADDR_W-1:0]),
      .rvalid       (link_rvalid),
      .rdata        (link_rdata),
      .rd_err_corr  (link_rd_corr),
      .rd_err_uncorr(link_rd_uncorr),
      .wr_req       (link_wr_req),
      .wr_addr      (link_wr_slot[ADDR_W-1:0]),
      .wr_data      (link_wr_data),
      .scrub_en     (scrub_en),
      .err_corr     (ecc_corr),
      .err_uncorr   (ecc_uncorr),
      .err_repair   (ecc_repair)
  );

  wire [SW-1:0] link_next = link_rdata[SW-1:0];
  wire [INFO_W-1:0] link_info = link_rdata[LINK_W-1:SW];

  // ----------------------------------------------------------------------------
  // Cell queue toward output, two entries
  // ----------------------------------------------------------------------------
  // Entry {flow, end of packet, output bytes, slot} plus fetch flags
  reg [1:0] queue_valid_reg;
  reg [2*SW-1:0] queue_slot_reg;
  reg [2*INFO_W-1:0] queue_info_reg;
  reg [1:0] queue_lreq_reg;
  reg [1:0] queue_rreq_reg;
  wire queue_pop;
  wire queue_push = walk_direct || walk_return;
  wire [SW-1:0] queue_push_slot = list_head_reg;
  wire [INFO_W-1:0] queue_push_info = walk_direct ? list_tail_info_reg : link_info;

  wire [       1:0] queue_used = {1'b0, queue_valid_reg[0]} + {1'b0, queue_valid_reg[1]} +
                                {1'b0, walk_busy_reg};
  wire queue_room = queue_used < 2'd2;

  // ----------------------------------------------------------------------------
  // Output list
  // ----------------------------------------------------------------------------
  // Only the tail entry is unwritten, so the walk reads the head entry
  // while two or more cells are listed and takes a lone tail from registers.
  assign walk_direct = !walk_busy_reg && queue_room && (list_count_reg == 1);
  assign walk_read   = !walk_busy_reg && queue_room && (list_count_reg > 1);
  assign walk_return = walk_busy_reg;

  wire            list_take = walk_direct || walk_return;
  wire [ADDR_W:0] list_left = list_count_reg - {{ADDR_W{1'b0}}, list_take};
  assign splice_take = s_splice_valid && ((list_left == 0) || !chain_valid);
  assign splice_write = s_splice_valid && (list_left != 0) && !chain_valid;
  assign s_splice_ready = splice_take;

  always @(posedge clk) begin
    if (!rst_n) begin
      walk_busy_reg  <= 1'b0;
      list_count_reg <= {(ADDR_W + 1) {1'b0}};
    end else begin
      walk_busy_reg <= walk_read;
      list_count_reg <= list_left + (splice_take ? {{(ADDR_W - 7) {1'b0}}, s_splice_cells} :
                                                   {(ADDR_W + 1) {1'b0}});
    end
  end

  always @(posedge clk) begin
    if (splice_take && (list_left == 0)) begin
      list_head_reg <= s_splice_head;
    end else if (walk_return) begin
      list_head_reg <= link_next;
    end
    if (splice_take) begin
      list_tail_reg      <= s_splice_tail;
      list_tail_info_reg <= {s_splice_flow, s_splice_eop, s_splice_obytes};
    end
  end

  // ----------------------------------------------------------------------------
  // Discard walk
  // ----------------------------------------------------------------------------
  wire disc_free_full;
  wire disc_free_empty;
  wire disc_last = disc_active_reg && !disc_busy_reg && (disc_left_reg == CELLS_ONE);
  assign disc_read = disc_active_reg && !disc_busy_reg && (disc_left_reg != CELLS_ONE) &&
                     !walk_read && !disc_free_full;
  // A read in flight finds room, because disc_read waited for it
  wire disc_free_push = (disc_last && !disc_free_full) || disc_busy_reg;
  assign s_disc_ready = !disc_active_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      disc_active_reg <= 1'b0;
      disc_busy_reg   <= 1'b0;
    end else begin
      disc_busy_reg <= disc_read;
      if (s_disc_valid && s_disc_ready) begin
        disc_active_reg <= 1'b1;
      end else if (disc_last && !disc_free_full) begin
        disc_active_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (s_disc_valid && s_disc_ready) begin
      disc_slot_reg <= s_disc_head;
      disc_left_reg <= s_disc_cells;
    end else if (disc_busy_reg) begin
      disc_slot_reg <= link_next;
      disc_left_reg <= disc_left_reg - CELLS_ONE;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] disc_free_count;
  /* verilator lint_on UNUSEDSIGNAL */

  gsf_fifo #(
      .WIDTH(SW),
      .DEPTH(2)
  ) u_disc_free_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (disc_free_push),
      .push_data(disc_slot_reg),
      .full     (disc_free_full),
      .pop      (m_disc_free_valid && m_disc_free_ready),
      .pop_data (m_disc_free_slot),
      .empty    (disc_free_empty),
      .count    (disc_free_count)
  );

  assign m_disc_free_valid = !disc_free_empty;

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

  gsf_reasm_skid #(
      .WIDTH(BEAT_W)
  ) u_out_skid (
      .clk         (clk),
      .rst_n       (rst_n),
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

  // Space is reported a cycle after the slot leaves, from a flop
  reg [1:0] space_cells_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      space_cells_reg <= 2'd0;
    end else begin
      space_cells_reg <= {1'b0, queue_pop} + {1'b0, disc_free_push};
    end
  end

  assign space_cells = space_cells_reg;

endmodule
