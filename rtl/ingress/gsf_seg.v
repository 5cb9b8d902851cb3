// ============================================================================
// gsf_seg.v
// Ingress segmenter: packets to 56-byte cells
// ============================================================================
`include "gsf_defs.vh"

module gsf_seg #(
    parameter NODES      = 16,
    parameter CLASSES    = 4,
    parameter IBUF_CELLS = 1024,
    parameter VOQ_W      = $clog2(NODES * CLASSES)
) (
    input wire clk,
    input wire rst_n,

    // Configuration
    input wire cfg_enable_next,
    input wire init_done,

    // Packet port
    input  wire                    s_axis_tvalid,
    output wire                    s_axis_tready,
    input  wire [            63:0] s_axis_tdata,
    input  wire [             7:0] s_axis_tkeep,
    input  wire                    s_axis_tlast,
    input  wire [ `GSF_NODE_W-1:0] s_axis_tdest,
    input  wire [`GSF_CLASS_W-1:0] s_axis_tuser,

    // Admission check
    output wire             adm_req_valid,
    input  wire             adm_req_ready,
    output wire [VOQ_W-1:0] adm_req_voq,
    input  wire             adm_rsp_valid,
    input  wire             adm_rsp_accept,

    // Free data slots, the head and the entry behind it
    input  wire                   free_valid,
    input  wire [`GSF_SLOT_W-1:0] free_slot,
    input  wire                   free_second_valid,
    input  wire [`GSF_SLOT_W-1:0] free_second_slot,
    output wire                   free_pop,

    // Link RAM entry per cell
    output wire                    lnk_wr_valid,
    input  wire                    lnk_wr_ready,
    output wire [ `GSF_SLOT_W-1:0] lnk_wr_slot,
    output wire [ `GSF_SLOT_W-1:0] lnk_wr_next,
    output wire [  `GSF_POS_W-1:0] lnk_wr_pos,
    output wire [ `GSF_BCNT_W-1:0] lnk_wr_bcnt,
    output wire [`GSF_CRC16_W-1:0] lnk_wr_crc,

    // Cell buffer writes
    output wire                   buf_wr_valid,
    input  wire                   buf_wr_ready,
    output wire [`GSF_SLOT_W-1:0] buf_wr_slot,
    output wire                   buf_wr_half,
    output wire [`GSF_HALF_W-1:0] buf_wr_data,

    // Packet splice onto the VOQ
    output wire                   spl_valid,
    input  wire                   spl_ready,
    output wire [      VOQ_W-1:0] spl_voq,
    output wire [`GSF_SLOT_W-1:0] spl_head,
    output wire [`GSF_SLOT_W-1:0] spl_tail,
    output wire [            7:0] spl_cells,

    // Dropped packet chain back to the free FIFO
    output wire                   drop_valid,
    input  wire                   drop_ready,
    output wire [`GSF_SLOT_W-1:0] drop_head,
    output wire [`GSF_SLOT_W-1:0] drop_tail,
    output wire [            7:0] drop_cells,

    // Accepted packet not yet handed over, counted by the admission check
    output wire             held_valid,
    output wire [VOQ_W-1:0] held_voq,
    output wire [      7:0] held_cells,

    // Events
    output wire ev_pkt_in,
    output wire ev_drop_runt,
    output wire ev_drop_giant,
    output wire ev_drop_refused,
    output wire ev_drop_nobuf,
    output wire ev_drop_dest
);

  localparam SIW = $clog2(IBUF_CELLS);
  localparam PAD_W = `GSF_SLOT_W - SIW;
  localparam NODE_IW = $clog2(NODES);
  localparam CLASS_IW = $clog2(CLASSES);
  localparam HALF_W = `GSF_HALF_W;
  localparam HALF_BYTES = `GSF_HALF_BYTES;
  localparam EXT_W = 96;
  localparam WIDE_W = HALF_W + EXT_W;
  localparam SPARE_W = 64;
  localparam BEATS_W = 11;
  localparam CELLS_W = 8;
  localparam integer MIN_BEAT_COUNT = `GSF_PKT_MIN_BYTES / 8;
  localparam integer MAX_BEAT_COUNT = `GSF_PKT_MAX_BYTES / 8;
  localparam [BEATS_W-1:0] MIN_BEATS = MIN_BEAT_COUNT[BEATS_W-1:0];
  localparam [BEATS_W-1:0] MAX_BEATS = MAX_BEAT_COUNT[BEATS_W-1:0];
  localparam [5:0] HALF_FILL = HALF_BYTES;

  // Drop causes waiting to be counted
  localparam [1:0] CAUSE_NONE = 2'd0;
  localparam [1:0] CAUSE_GIANT = 2'd1;
  localparam [1:0] CAUSE_NOBUF = 2'd2;
  localparam [1:0] CAUSE_REFUSED = 2'd3;

  // ----------------------------------------------------------------------------
  // Input skid buffer
  // ----------------------------------------------------------------------------
  // s_axis_tready comes from a flop. Beats enter the main register, or the
  // skid register when the main one is held, and the segmenter works on the
  // main register a cycle later. The enable gate is applied here, at the
  // port, with the next value of CTRL.ENABLE, so the port sees the same
  // cycle as without the buffer. A beat is held with its byte count in place
  // of tkeep.
  localparam BEAT_W = 64 + 4 + 1 + `GSF_NODE_W + `GSF_CLASS_W;

  reg in_valid_reg;
  reg [BEAT_W-1:0] in_beat_reg;
  reg skid_valid_reg;
  reg [BEAT_W-1:0] skid_beat_reg;
  reg ready_reg;
  reg port_pkt_reg;

  reg [3:0] port_bytes;
  integer lane;

  always @(*) begin
    port_bytes = 4'd0;
    for (lane = 0; lane < 8; lane = lane + 1) begin
      port_bytes = port_bytes + {3'd0, s_axis_tkeep[lane]};
    end
  end

  wire [BEAT_W-1:0] port_beat = {
    s_axis_tdata, port_bytes, s_axis_tlast, s_axis_tdest, s_axis_tuser
  };
  wire port_fire = s_axis_tvalid && ready_reg;
  wire core_ready;
  wire main_free = !in_valid_reg || core_ready;
  wire skid_next = skid_valid_reg ? !main_free : (port_fire && !main_free);
  wire port_pkt_next = port_fire ? !s_axis_tlast : port_pkt_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid_reg   <= 1'b0;
      skid_valid_reg <= 1'b0;
      ready_reg      <= 1'b0;
      port_pkt_reg   <= 1'b0;
    end else begin
      if (main_free) begin
        in_valid_reg <= skid_valid_reg || port_fire;
      end
      skid_valid_reg <= skid_next;
      ready_reg      <= init_done && !skid_next && (cfg_enable_next || port_pkt_next);
      port_pkt_reg   <= port_pkt_next;
    end
  end

  always @(posedge clk) begin
    if (main_free) begin
      in_beat_reg <= skid_valid_reg ? skid_beat_reg : port_beat;
    end
    if (!skid_valid_reg && port_fire && !main_free) begin
      skid_beat_reg <= port_beat;
    end
  end

  wire [            63:0] in_data;
  wire [             3:0] keep_bytes;
  wire                    in_last;
  wire [ `GSF_NODE_W-1:0] in_dest;
  wire [`GSF_CLASS_W-1:0] in_user;

  assign {in_data, keep_bytes, in_last, in_dest, in_user} = in_beat_reg;
  assign s_axis_tready = ready_reg;

  // ----------------------------------------------------------------------------
  // Packet state
  // ----------------------------------------------------------------------------
  reg                in_pkt_reg;
  reg                drop_reg;
  reg  [        2:0] beat_pos_reg;
  reg  [BEATS_W-1:0] beats_reg;
  reg  [       31:0] crc32_reg;
  reg  [ HALF_W-1:0] asm_reg;
  reg  [    SIW-1:0] cur_slot_reg;
  reg  [    SIW-1:0] head_slot_reg;
  reg  [CELLS_W-1:0] cells_reg;
  reg  [  VOQ_W-1:0] voq_reg;

  reg                adm_req_valid_reg;
  reg                adm_req_stale_reg;
  reg                adm_req_next_reg;
  reg  [  VOQ_W-1:0] adm_voq_reg;
  reg  [        1:0] cause_pend_reg;
  reg                adm_wait_reg;
  reg  [        1:0] adm_stale_reg;
  reg                fin_pending_reg;
  reg                fin_drop_reg;
  reg                fin_adm_wait_reg;
  reg  [        2:0] fin_mask_reg;

  reg                spl_valid_reg;
  reg                drop_valid_reg;
  reg  [    SIW-1:0] out_head_reg;
  reg  [    SIW-1:0] out_tail_reg;
  reg  [CELLS_W-1:0] out_cells_reg;
  reg  [  VOQ_W-1:0] out_voq_reg;

  // ----------------------------------------------------------------------------
  // Beat decode
  // ----------------------------------------------------------------------------
  // Position, beat count, CRC and assembly register are put back to their
  // start values by every last beat, so no first-beat select sits in front
  // of the data path.
  wire               first_beat = !in_pkt_reg;
  wire [        2:0] pos = beat_pos_reg;
  wire               high_half = (pos >= 3'd4);
  wire [       31:0] crc_base = crc32_reg;

  // CRC-32 over 1 to 8 bytes of the beat
  wire [   32*9-1:0] crc_parts;
  assign crc_parts[31:0] = crc_base;

  genvar part;
  generate
    for (part = 1; part <= 8; part = part + 1) begin : gen_crc32
      gsf_crc32 #(
          .DATA_W(8 * part)
      ) u_crc32 (
          .crc_in (crc_base),
          .data   (in_data[8*part-1:0]),
          .crc_out(crc_parts[32*part+:32])
      );
    end
  endgenerate

  wire [31:0] crc_beat = crc_parts[32*8+:32];

  // Last beat with the packet CRC placed after its last byte, one word per
  // byte count so that a single select follows the CRC trees
  wire [EXT_W*9-1:0] last_words;

  generate
    for (part = 0; part <= 8; part = part + 1) begin : gen_last
      localparam [63:0] LANE_MASK = (part == 8) ? {64{1'b1}} : ((64'd1 << (8 * part)) - 64'd1);
      assign last_words[EXT_W*part+:EXT_W] = {32'd0, in_data & LANE_MASK} |
          ({64'd0, crc_parts[32*part+:32] ^ `GSF_CRC32_XOROUT} << (8 * part));
    end
  endgenerate

  wire [EXT_W-1:0] ext_data = in_last ? last_words[EXT_W*keep_bytes+:EXT_W] : {32'd0, in_data};
  wire [5:0] ext_bytes = in_last ? {2'd0, keep_bytes} + 6'd4 : 6'd8;

  // Every beat before the last is full, so the length is counted in beats.
  // The count stops at its top value and a long giant can't pass for a runt.
  wire long_now = (beats_reg >= MIN_BEATS) || ((beats_reg == MIN_BEATS - 1'b1) && keep_bytes[3]);
  wire over_max = (beats_reg > MAX_BEATS) || ((beats_reg == MAX_BEATS) && (keep_bytes != 4'd0));

  // Byte offset inside the current half
  reg [5:0] half_offset;

  always @(*) begin
    case (pos)
      3'd0:    half_offset = 6'd0;
      3'd1:    half_offset = 6'd8;
      3'd2:    half_offset = 6'd16;
      3'd3:    half_offset = 6'd24;
      3'd4:    half_offset = 6'd4;
      3'd5:    half_offset = 6'd12;
      default: half_offset = 6'd20;
    endcase
  end

  wire [WIDE_W-1:0] ext_shifted = {{HALF_W{1'b0}}, ext_data} << (8 * half_offset);
  wire [WIDE_W-1:0] wide = {{EXT_W{1'b0}}, asm_reg} | ext_shifted;
  wire [HALF_W-1:0] half_data = wide[HALF_W-1:0];
  wire [EXT_W-1:0] over_data = wide[WIDE_W-1:HALF_W];
  wire [5:0] fill = half_offset + ext_bytes;
  wire overflow = (fill > HALF_FILL);

  // ----------------------------------------------------------------------------
  // Resources a beat needs
  // ----------------------------------------------------------------------------
  wire full_free;
  wire spare_free;
  wire zero_free;
  wire [2:0] write_next;
  wire [2:0] write_fired;
  wire out_fin;
  wire [1:0] job_count;
  wire [1:0] lq_left;

  // The last beat of a runt stores nothing
  wire short_last = in_last && !long_now;
  wire spill = in_last && high_half && overflow;
  wire need_full = !short_last && ((pos == 3'd3) || (pos == 3'd6) || in_last);
  wire need_spare = !short_last && in_last && overflow;
  wire need_zero = !short_last && in_last && (high_half ? overflow : !overflow);
  wire [1:0] need_entries = short_last ? 2'd0 : spill ? 2'd2 :
      (in_last || (pos == 3'd6)) ? 2'd1 : 2'd0;

  wire room = (!need_full || full_free) && (!need_spare || spare_free) &&
      (!need_zero || zero_free) &&
      ({1'b0, lq_left} + {1'b0, job_count} + {1'b0, need_entries} <= 3'd2);

  // Answers are returned in order. Those still due to runts that have ended
  // are counted here and dropped as they arrive. A request shown for a runt
  // that ends first stays shown until taken, and the next packet's request
  // waits behind it, so a runt never holds the next packet.
  wire rsp_own = adm_rsp_valid && (adm_stale_reg == 2'd0);
  wire rsp_stale = adm_rsp_valid && (adm_stale_reg != 2'd0);
  wire adm_taken = adm_req_valid_reg && adm_req_ready;
  wire adm_own_pending = (adm_req_valid_reg && !adm_req_stale_reg) || adm_req_next_reg;

  // A packet ends only into a free hand-over register, and a new one starts
  // only once the previous admission answer is in. A dropped packet that
  // holds no slot, and a runt that holds one, need no hand-over. The runt
  // parks its slot for the next packet's first cell.
  wire fin_free = !fin_pending_reg && !spl_valid_reg && !drop_valid_reg;
  wire adm_settled = !adm_own_pending && (!adm_wait_reg || rsp_own);
  wire refused_cur;
  wire no_handover = (short_last && (cells_reg <= {{(CELLS_W - 1) {1'b0}}, 1'b1})) ||
      ((drop_reg || refused_cur) && (cells_reg == {CELLS_W{1'b0}}));
  wire room_all = room && (!in_last || first_beat || fin_free || no_handover);

  assign core_ready = room_all && (in_pkt_reg || adm_settled);

  wire beat = in_valid_reg && core_ready;

  // ----------------------------------------------------------------------------
  // Drop decisions in this beat
  // ----------------------------------------------------------------------------
  // The free FIFO is popped a cycle after its slot is taken, so a take in
  // that cycle uses the entry behind the head
  reg free_pop_reg;
  wire slot_valid = free_pop_reg ? free_second_valid : free_valid;
  wire [SIW-1:0] new_slot = free_pop_reg ? free_second_slot[SIW-1:0] : free_slot[SIW-1:0];

  // Parked slot of a runt, taken by the next first beat
  reg slot_parked_reg;
  wire park_take = first_beat && slot_parked_reg;
  wire slot_ready = park_take || slot_valid;
  wire [SIW-1:0] first_slot = slot_parked_reg ? head_slot_reg : new_slot;

  wire dest_bad = ({{(32 - `GSF_NODE_W) {1'b0}}, in_dest} >= NODES) ||
      ({{(32 - `GSF_CLASS_W) {1'b0}}, in_user} >= CLASSES);
  // An answer arriving after the last beat belongs to the finished packet
  assign refused_cur = rsp_own && !adm_rsp_accept && !fin_adm_wait_reg;

  wire dropping = first_beat ? dest_bad : (drop_reg || refused_cur);
  wire keep = beat && !dropping;
  wire giant_now = keep && over_max;
  wire runt_now = keep && !giant_now && in_last && !long_now;
  wire want_slot = keep && !giant_now && !runt_now &&
      (first_beat || ((pos == 3'd6) && !in_last) || spill);
  wire nobuf_now = want_slot && !slot_ready;
  wire take_slot = want_slot && slot_ready;
  wire store = keep && !giant_now && !runt_now && !(first_beat && !slot_ready);
  wire first_cell = (cells_reg == {{(CELLS_W - 1) {1'b0}}, 1'b1});
  wire last_beat = beat && in_last;

  // ----------------------------------------------------------------------------
  // Drop counters
  // ----------------------------------------------------------------------------
  // A runt is counted at its last beat whatever its answer, and its request
  // is dropped or its answer marked stale. A refusal or a missing slot is
  // held until the packet has passed 64 bytes, and a giant or a missing slot
  // until the answer is an accept. Inside a packet, a drop with no cause
  // held is a destination outside the build.
  reg adm_acc_reg;
  wire runt_end = last_beat && !long_now &&
      (first_beat ? !dest_bad : (!drop_reg || (cause_pend_reg != CAUSE_NONE)));
  wire adm_cancel = runt_end && !first_beat;
  wire stale_add = (adm_taken && adm_req_stale_reg) ||
      (adm_cancel && ((adm_taken && !adm_req_stale_reg) || (adm_wait_reg && !rsp_own)));

  // A cause held between packets is still waiting for its answer, so only
  // this cycle's answer is read there
  wire accepted = (in_pkt_reg && adm_acc_reg) || (rsp_own && adm_rsp_accept);
  wire pend_long = first_beat || (beat ? long_now : (beats_reg >= MIN_BEATS));
  wire [1:0] carried = (rsp_own && !adm_rsp_accept) ? CAUSE_REFUSED : cause_pend_reg;
  reg carried_due;

  always @(*) begin
    case (carried)
      CAUSE_REFUSED: carried_due = pend_long;
      CAUSE_GIANT:   carried_due = accepted;
      CAUSE_NOBUF:   carried_due = accepted && pend_long;
      default:       carried_due = 1'b0;
    endcase
  end

  wire [1:0] fresh = giant_now ? CAUSE_GIANT : nobuf_now ? CAUSE_NOBUF : CAUSE_NONE;
  wire fresh_due = accepted && (giant_now || (nobuf_now && long_now));

  // A cause found in this beat and one carried from earlier never meet, so
  // each counter ORs the two and the beat enters late on its path
  wire count_refused = (carried == CAUSE_REFUSED) && pend_long;
  wire count_giant = accepted && ((carried == CAUSE_GIANT) || giant_now);
  wire count_nobuf = accepted &&
      (((carried == CAUSE_NOBUF) && pend_long) || (nobuf_now && long_now));

  // Hand-over once the answer is in and every half of the packet is written
  wire fin_go = fin_pending_reg && !fin_adm_wait_reg && (fin_mask_reg == 3'd0) &&
      !out_fin && (job_count == 2'd0);

  wire load_full = store && ((pos == 3'd3) || (pos == 3'd6) || in_last);
  wire load_spare = store && in_last && overflow && (!spill || slot_valid);
  wire load_zero = store && in_last && (high_half ? (overflow && slot_valid) : !overflow);

  // ----------------------------------------------------------------------------
  // Packet control
  // ----------------------------------------------------------------------------
  reg ev_pkt_in_reg;
  reg ev_runt_reg;
  reg ev_giant_reg;
  reg ev_refused_reg;
  reg ev_nobuf_reg;
  reg ev_dest_reg;

  // A packet of one beat holds no cell and is counted at that beat, so it
  // takes no hand-over and never waits for the one before
  wire fin_beat = last_beat && !first_beat && !no_handover;
  wire park_now = last_beat && !first_beat && short_last &&
      (cells_reg == {{(CELLS_W - 1) {1'b0}}, 1'b1});

  // A parked slot goes back through the hand-over register once that is
  // free and the runt's writes have drained
  wire park_return = slot_parked_reg && !(beat && first_beat) && fin_free && !fin_beat &&
      !buf_wr_valid && (write_next == 3'd0);

  always @(posedge clk) begin
    if (!rst_n) begin
      in_pkt_reg        <= 1'b0;
      drop_reg          <= 1'b0;
      beat_pos_reg      <= 3'd0;
      adm_req_valid_reg <= 1'b0;
      adm_req_stale_reg <= 1'b0;
      adm_req_next_reg  <= 1'b0;
      adm_wait_reg      <= 1'b0;
      fin_pending_reg   <= 1'b0;
      fin_drop_reg      <= 1'b0;
      fin_adm_wait_reg  <= 1'b0;
      fin_mask_reg      <= 3'd0;
      cause_pend_reg    <= CAUSE_NONE;
      adm_stale_reg     <= 2'd0;
      adm_acc_reg       <= 1'b0;
      spl_valid_reg     <= 1'b0;
      drop_valid_reg    <= 1'b0;
      ev_pkt_in_reg     <= 1'b0;
      ev_runt_reg       <= 1'b0;
      ev_giant_reg      <= 1'b0;
      ev_refused_reg    <= 1'b0;
      ev_nobuf_reg      <= 1'b0;
      ev_dest_reg       <= 1'b0;
    end else begin
      ev_pkt_in_reg  <= 1'b0;
      ev_runt_reg    <= runt_end;
      ev_refused_reg <= count_refused;
      ev_giant_reg   <= count_giant;
      ev_nobuf_reg   <= count_nobuf;
      ev_dest_reg    <= beat && first_beat && dest_bad;

      // Held drop cause
      if (carried_due || adm_cancel) begin
        cause_pend_reg <= CAUSE_NONE;
      end else begin
        cause_pend_reg <= carried;
      end
      if ((fresh != CAUSE_NONE) && !fresh_due) begin
        cause_pend_reg <= fresh;
      end
      if (rsp_own) begin
        adm_acc_reg <= adm_rsp_accept;
      end
      adm_stale_reg <= adm_stale_reg + {1'b0, stale_add} - {1'b0, rsp_stale};

      // Admission request and answer
      if (adm_taken) begin
        adm_req_valid_reg <= adm_req_next_reg;
        adm_req_stale_reg <= 1'b0;
        adm_req_next_reg  <= 1'b0;
        if (!adm_req_stale_reg) begin
          adm_wait_reg <= 1'b1;
        end
      end
      if (rsp_own) begin
        adm_wait_reg <= 1'b0;
      end
      if (adm_cancel) begin
        adm_req_valid_reg <= adm_req_valid_reg && !adm_req_ready;
        adm_req_stale_reg <= adm_req_valid_reg && !adm_req_ready;
        adm_req_next_reg  <= 1'b0;
        adm_wait_reg      <= 1'b0;
      end
      if (refused_cur || giant_now || runt_now || nobuf_now) begin
        drop_reg <= 1'b1;
      end
      if (rsp_own && fin_adm_wait_reg) begin
        fin_adm_wait_reg <= 1'b0;
        if (!adm_rsp_accept) begin
          fin_drop_reg <= 1'b1;
        end
      end

      // Hand-over of the finished packet
      fin_mask_reg <= fin_mask_reg & ~write_fired;
      if (spl_valid_reg && spl_ready) begin
        spl_valid_reg <= 1'b0;
      end
      if (drop_valid_reg && drop_ready) begin
        drop_valid_reg <= 1'b0;
      end
      if (park_return) begin
        drop_valid_reg <= 1'b1;
      end
      if (fin_go) begin
        fin_pending_reg <= 1'b0;
        if (!fin_drop_reg) begin
          spl_valid_reg <= 1'b1;
          ev_pkt_in_reg <= 1'b1;
        end else if (out_cells_reg != {CELLS_W{1'b0}}) begin
          drop_valid_reg <= 1'b1;
        end
      end
      if (fin_beat) begin
        fin_pending_reg  <= 1'b1;
        fin_drop_reg     <= drop_reg || refused_cur || giant_now || runt_now || nobuf_now;
        fin_adm_wait_reg <= !adm_cancel && (adm_own_pending || adm_wait_reg) && !rsp_own;
        fin_mask_reg     <= write_next;
      end

      // Beat position and packet boundaries
      if (beat) begin
        in_pkt_reg   <= !in_last;
        beat_pos_reg <= (in_last || (pos == 3'd6)) ? 3'd0 : pos + 3'd1;
        if (first_beat) begin
          drop_reg    <= dest_bad || !slot_ready || runt_now;
          adm_acc_reg <= 1'b0;
          if (!dest_bad && !in_last) begin
            if (adm_req_valid_reg && !adm_req_ready) begin
              adm_req_next_reg <= 1'b1;
            end else begin
              adm_req_valid_reg <= 1'b1;
              adm_req_stale_reg <= 1'b0;
            end
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (park_return) begin
      out_head_reg  <= head_slot_reg;
      out_tail_reg  <= head_slot_reg;
      out_cells_reg <= {{(CELLS_W - 1) {1'b0}}, 1'b1};
    end
    if (fin_beat) begin
      out_head_reg  <= head_slot_reg;
      out_tail_reg  <= (spill && take_slot) ? new_slot : cur_slot_reg;
      out_cells_reg <= cells_reg + {{(CELLS_W - 1) {1'b0}}, take_slot};
      out_voq_reg   <= voq_reg;
    end
    if (!rst_n || (beat && in_last)) begin
      beats_reg <= {BEATS_W{1'b0}};
      crc32_reg <= `GSF_CRC32_INIT;
      asm_reg   <= {HALF_W{1'b0}};
    end else if (beat) begin
      beats_reg <= beats_reg + {{(BEATS_W - 1) {1'b0}}, (beats_reg != {BEATS_W{1'b1}})};
      crc32_reg <= crc_beat;
      asm_reg   <= ((pos == 3'd3) || (pos == 3'd6)) ? {{(HALF_W - EXT_W) {1'b0}}, over_data} :
          half_data;
    end
    if (adm_taken && adm_req_next_reg) begin
      adm_voq_reg <= voq_reg;
    end
    if (beat && first_beat) begin
      voq_reg <= {in_dest[NODE_IW-1:0], in_user[CLASS_IW-1:0]};
      if (!adm_req_valid_reg || adm_req_ready) begin
        adm_voq_reg <= {in_dest[NODE_IW-1:0], in_user[CLASS_IW-1:0]};
      end
    end
    if (take_slot) begin
      cur_slot_reg <= first_beat ? first_slot : new_slot;
      if (first_beat) begin
        head_slot_reg <= first_slot;
        cells_reg     <= {{(CELLS_W - 1) {1'b0}}, 1'b1};
      end else begin
        cells_reg <= cells_reg + 1'b1;
      end
    end else if (beat && first_beat) begin
      cells_reg <= {CELLS_W{1'b0}};
    end
  end

  assign adm_req_valid = adm_req_valid_reg;
  assign adm_req_voq   = adm_voq_reg;

  assign spl_valid     = spl_valid_reg;
  assign spl_voq       = out_voq_reg;
  assign spl_head      = {{PAD_W{1'b0}}, out_head_reg};
  assign spl_tail      = {{PAD_W{1'b0}}, out_tail_reg};
  assign spl_cells     = out_cells_reg;
  assign drop_valid    = drop_valid_reg;
  assign drop_head     = {{PAD_W{1'b0}}, out_head_reg};
  assign drop_tail     = {{PAD_W{1'b0}}, out_tail_reg};
  assign drop_cells    = out_cells_reg;

  // A finished packet counts as accepted until it is refused. The next
  // packet's check is issued only after that answer.
  assign held_valid    = spl_valid_reg || (fin_pending_reg && !fin_drop_reg);
  assign held_voq      = out_voq_reg;
  assign held_cells    = out_cells_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      free_pop_reg    <= 1'b0;
      slot_parked_reg <= 1'b0;
    end else begin
      free_pop_reg <= take_slot && !park_take;
      if (park_now) begin
        slot_parked_reg <= 1'b1;
      end else if ((take_slot && park_take) || park_return) begin
        slot_parked_reg <= 1'b0;
      end
    end
  end

  assign free_pop = free_pop_reg;

  // ----------------------------------------------------------------------------
  // Half writes and link entries
  // ----------------------------------------------------------------------------
  gsf_seg_write #(
      .IBUF_CELLS(IBUF_CELLS),
      .SPARE_W   (SPARE_W)
  ) u_write (
      .clk         (clk),
      .rst_n       (rst_n),
      .load_full   (load_full),
      .load_spare  (load_spare),
      .load_zero   (load_zero),
      .spill       (spill),
      .high_half   (high_half),
      .cur_slot    (cur_slot_reg),
      .new_slot    (new_slot),
      .half_data   (half_data),
      .spare_data  (over_data[SPARE_W-1:0]),
      .full_free   (full_free),
      .spare_free  (spare_free),
      .zero_free   (zero_free),
      .write_next  (write_next),
      .write_fired (write_fired),
      .last_beat   (fin_beat),
      .fin_pending (fin_pending_reg),
      .fin_mask    (fin_mask_reg),
      .out_fin     (out_fin),
      .crc_save    (beat && (pos == 3'd3)),
      .overflow    (overflow),
      .store       (store),
      .in_last     (in_last),
      .pos         (pos),
      .slot_valid  (slot_valid),
      .first_cell  (first_cell),
      .fill        (fill),
      .job_count   (job_count),
      .lq_left     (lq_left),
      .lnk_wr_valid(lnk_wr_valid),
      .lnk_wr_ready(lnk_wr_ready),
      .lnk_wr_slot (lnk_wr_slot),
      .lnk_wr_next (lnk_wr_next),
      .lnk_wr_pos  (lnk_wr_pos),
      .lnk_wr_bcnt (lnk_wr_bcnt),
      .lnk_wr_crc  (lnk_wr_crc),
      .buf_wr_valid(buf_wr_valid),
      .buf_wr_ready(buf_wr_ready),
      .buf_wr_slot (buf_wr_slot),
      .buf_wr_half (buf_wr_half),
      .buf_wr_data (buf_wr_data)
  );


  generate
    if (PAD_W > 0) begin : gen_pad
      wire unused_slot_bits = ^{free_slot[`GSF_SLOT_W-1:SIW], free_second_slot[`GSF_SLOT_W-1:SIW]};
    end
  endgenerate

  // ----------------------------------------------------------------------------
  // Events
  // ----------------------------------------------------------------------------
  assign ev_pkt_in       = ev_pkt_in_reg;
  assign ev_drop_runt    = ev_runt_reg;
  assign ev_drop_giant   = ev_giant_reg;
  assign ev_drop_refused = ev_refused_reg;
  assign ev_drop_nobuf   = ev_nobuf_reg;
  assign ev_drop_dest    = ev_dest_reg;

endmodule
