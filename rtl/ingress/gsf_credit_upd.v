// ============================================================================
// gsf_credit_upd.v
// Credit word update of the S2 stage
// ============================================================================
`include "gsf_defs.vh"

// Word layouts are defined here. The cursor word has at-end in bit 0, which
// is the only bit gsf_credit_tbl sets when it initializes the RAM.
module gsf_credit_upd #(
    parameter NODES   = 16,
    parameter CLASSES = 4,
    parameter VOQ_W   = $clog2(NODES * CLASSES),
    parameter CUR_W   = 4 + 3 * `GSF_SLOT_W + 8,
    parameter CNT_W   = 4 * `GSF_COUNT_W + `GSF_FSEQ_W + 16 + 5
) (
    input  wire [             3:0] op,
    input  wire [       VOQ_W-1:0] voq,
    input  wire [       CUR_W-1:0] cur_in,
    input  wire [       CNT_W-1:0] cnt_in,
    input  wire                    deq_real,
    input  wire [`GSF_COUNT_W-1:0] arg_count,
    input  wire [             7:0] arg_cells,
    input  wire [ `GSF_SLOT_W-1:0] arg_slot,
    input  wire [ `GSF_SLOT_W-1:0] arg_track,
    input  wire                    refresh,
    input  wire                    visit,
    input  wire                    ce_tok,
    input  wire                    cur_tok,
    input  wire                    read_room,
    input  wire [            15:0] now,
    input  wire [            15:0] cfg_age_time,
    output wire [       CUR_W-1:0] new_cur,
    output wire [       CNT_W-1:0] new_cnt,
    output wire [`GSF_COUNT_W-1:0] bal_now,
    output wire                    cdq_pulse,
    output wire [ `GSF_FSEQ_W-1:0] cdq_fseq,
    output wire                    cdq_more,
    output wire                    bal_pulse,
    output wire                    bal_clr_pulse,
    output wire                    ce_valid,
    output wire [ `GSF_CENT_W-1:0] ce_data,
    output wire                    cur_valid,
    output wire                    cur_is_write,
    output wire [ `GSF_SLOT_W-1:0] cur_addr,
    output wire [ `GSF_SLOT_W-1:0] cur_link,
    output wire                    thaw_pulse,
    output wire                    late_pulse,
    output wire                    retry
);

  localparam CLASS_IW = CLASSES > 1 ? $clog2(CLASSES) : 1;
  localparam NODE_IW = NODES > 1 ? $clog2(NODES) : 1;
  localparam SW = `GSF_SLOT_W;
  localparam CW = `GSF_COUNT_W;
  localparam FW = `GSF_FSEQ_W;
  localparam TW = 16;

  // ----------------------------------------------------------------------------
  // Word layouts
  // ----------------------------------------------------------------------------
  // Cursor word, mirrored
  localparam C_END = 0;
  localparam C_KNOWN = 1;
  localparam C_BUSY = 2;
  localparam C_NEXT_OK = 3;
  localparam C_SLOT = 4;
  localparam C_NEXT = C_SLOT + SW;
  localparam C_LAST = C_NEXT + SW;
  localparam C_CELLS = C_LAST + SW;

  // Count word
  localparam N_DEMAND = 0;
  localparam N_GRANTED = N_DEMAND + CW;
  localparam N_USED = N_GRANTED + CW;
  localparam N_RETURNED = N_USED + CW;
  localparam N_FSEQ = N_RETURNED + CW;
  localparam N_LAST_USE = N_FSEQ + FW;
  localparam N_FROZEN = N_LAST_USE + TW;
  localparam N_REQ_DUE = N_FROZEN + 1;
  localparam N_RET_DUE = N_REQ_DUE + 1;
  localparam N_AGING = N_RET_DUE + 1;
  localparam N_IN_PACKET = N_AGING + 1;

  // Operations
  localparam [3:0] OP_DEQ = 4'd0;
  localparam [3:0] OP_PKT = 4'd1;
  localparam [3:0] OP_FLUSH = 4'd2;
  localparam [3:0] OP_GRANT = 4'd3;
  localparam [3:0] OP_FREEZE = 4'd4;
  localparam [3:0] OP_DONE = 4'd5;
  localparam [3:0] OP_CURSOR = 4'd6;

  localparam [CW-1:0] HALF_RANGE = 15'h4000;
  localparam [CW-1:0] DEMAND_CAP = `GSF_DEMAND_CAP;
  localparam UNUSED_W = 9;
  localparam [CW-1:0] UNUSED_MAX = 15'd511;

  // ----------------------------------------------------------------------------
  // Count arithmetic
  // ----------------------------------------------------------------------------
  // Counts are cumulative and compared in 15-bit modular order
  function newer;
    input [CW-1:0] value;
    input [CW-1:0] reference;
    reg [CW-1:0] diff;
    begin
      diff  = value - reference;
      newer = (diff != {CW{1'b0}}) && (diff < HALF_RANGE);
    end
  endfunction

  function [CW-1:0] balance;
    input [CW-1:0] granted;
    input [CW-1:0] used;
    begin
      balance = newer(granted, used) ? granted - used : {CW{1'b0}};
    end
  endfunction

  // ----------------------------------------------------------------------------
  // Cover candidates
  // ----------------------------------------------------------------------------
  // An op leaves demand, granted and the cursor's cell count in one of five
  // ways. The demand after covering the packet at the cursor, and whether it
  // stays within the cap above granted, is formed for each of them from the
  // operands, in parallel with the op, which then only selects one. A
  // serial add after the op's own compares made this the longest path of S2.
  localparam [2:0] COVER_KEEP = 3'd0;
  localparam [2:0] COVER_CELLS = 3'd1;
  localparam [2:0] COVER_GRANT = 3'd2;
  localparam [2:0] COVER_DONE = 3'd3;
  localparam [2:0] COVER_USED = 3'd4;

  wire [CW-1:0] in_demand = cnt_in[N_DEMAND+:CW];
  wire [CW-1:0] in_granted = cnt_in[N_GRANTED+:CW];
  wire [CW-1:0] in_used = cnt_in[N_USED+:CW];
  wire [CW-1:0] in_cells = {{(CW - 8) {1'b0}}, cur_in[C_CELLS+:8]};
  wire [CW-1:0] arg_cells_w = {{(CW - 8) {1'b0}}, arg_cells};

  // A newer difference is never zero, so these two tests stand for a
  // nonzero covered count and balance. The covered cells and the cursor's
  // cells are added in one sum beside the test, not after it.
  wire in_outstanding = newer(in_demand, in_used);
  wire in_balance = newer(in_granted, in_used);
  wire [CW-1:0] outstanding_cells = in_demand - in_used + in_cells;

  wire [CW-1:0] demand_keep = in_demand + in_cells;
  wire [CW-1:0] demand_cells = in_demand + arg_cells_w;
  wire [CW-1:0] demand_done = in_outstanding ? outstanding_cells : in_cells;
  wire [CW-1:0] demand_used = in_granted + in_cells;
  wire [CW-1:0] gap_keep = in_demand + in_cells - in_granted;
  wire [CW-1:0] gap_cells = in_demand + arg_cells_w - in_granted;
  wire [CW-1:0] gap_grant = in_demand + in_cells - arg_count;

  wire fit_keep = (gap_keep <= DEMAND_CAP);
  wire fit_cells = (gap_cells <= DEMAND_CAP);
  wire fit_grant = (gap_grant <= DEMAND_CAP);
  wire fit_used = (in_cells <= DEMAND_CAP);
  wire fit_done = in_outstanding ? (outstanding_cells <= DEMAND_CAP) : fit_used;

  // Only a dequeue's answer carries the balance left, so it is formed from
  // the operands and the dequeue's own step
  wire [CW-1:0] used_after_deq = in_used + {{(CW - 1) {1'b0}}, deq_real};
  wire more_after_deq = newer(in_granted, used_after_deq);

  // ----------------------------------------------------------------------------
  // Update
  // ----------------------------------------------------------------------------
  reg at_end;
  reg known;
  reg busy;
  reg next_ok;
  reg [SW-1:0] cur_slot;
  reg [SW-1:0] cur_next;
  reg [SW-1:0] last_first;
  reg [7:0] cur_cells;
  reg [CW-1:0] demand;
  reg [CW-1:0] granted;
  reg [CW-1:0] used;
  reg [CW-1:0] returned;
  reg [FW-1:0] fseq;
  reg [TW-1:0] last_use;
  reg frozen;
  reg req_due;
  reg ret_due;
  reg aging;
  reg in_packet;

  reg [CW-1:0] bal_before;
  reg [CW-1:0] covered;
  reg [2:0] cover_sel;
  reg cover_fit;
  reg [CW-1:0] cover_demand;
  reg [FW-1:0] fseq_out;
  reg cdq_out;
  reg bal_out;
  reg bal_clr_out;



  reg want_request;
  reg want_return;
  reg refresh_return;
  reg want_state;
  reg ce_out_push;
  reg [2:0] ce_out_type;
  reg cur_out_push;
  reg cur_out_write;
  reg [SW-1:0] cur_out_slot;
  reg [SW-1:0] cur_out_next;
  reg thaw_out;
  reg late_out;
  reg defer_out;
  reg may_cover;
  reg may_read;
  reg aged;
  reg idle;
  reg [TW-1:0] idle_time;


  always @(*) begin
    at_end         = cur_in[C_END];
    known          = cur_in[C_KNOWN];
    busy           = cur_in[C_BUSY];
    next_ok        = cur_in[C_NEXT_OK];
    cur_slot       = cur_in[C_SLOT+:SW];
    cur_next       = cur_in[C_NEXT+:SW];
    last_first     = cur_in[C_LAST+:SW];
    cur_cells      = cur_in[C_CELLS+:8];
    demand         = cnt_in[N_DEMAND+:CW];
    granted        = cnt_in[N_GRANTED+:CW];
    used           = cnt_in[N_USED+:CW];
    returned       = cnt_in[N_RETURNED+:CW];
    fseq           = cnt_in[N_FSEQ+:FW];
    last_use       = cnt_in[N_LAST_USE+:TW];
    frozen         = cnt_in[N_FROZEN];
    req_due        = cnt_in[N_REQ_DUE];
    ret_due        = cnt_in[N_RET_DUE];
    aging          = cnt_in[N_AGING];
    in_packet      = cnt_in[N_IN_PACKET];

    bal_before     = balance(granted, used);
    covered        = newer(demand, used) ? demand - used : {CW{1'b0}};
    fseq_out       = fseq;
    cdq_out        = 1'b0;
    bal_out        = 1'b0;
    bal_clr_out    = 1'b0;
    want_request   = 1'b0;
    want_return    = 1'b0;
    refresh_return = 1'b0;
    want_state     = 1'b0;
    thaw_out       = 1'b0;
    late_out       = 1'b0;
    cur_out_push   = 1'b0;
    cur_out_write  = 1'b0;
    cur_out_slot   = cur_slot;
    cur_out_next   = {SW{1'b0}};
    may_cover      = 1'b0;
    may_read       = 1'b0;
    cover_sel      = COVER_KEEP;
    idle_time      = now - last_use;
    aged           = (cfg_age_time != {TW{1'b0}}) && (idle_time >= cfg_age_time);
    idle           = at_end && !in_outstanding;

    case (op)
      // One cell of balance and the next flow sequence. A dequeue that
      // found its cells flushed is answered but takes neither.
      OP_DEQ: begin
        cdq_out = 1'b1;
        if (deq_real) begin
          used     = used + 1'b1;
          fseq     = fseq + 1'b1;
          last_use = now;
        end
      end

      // Packet queued: link it behind the last packet or start the cursor
      OP_PKT: begin
        if (aging) begin
          aging   = 1'b0;
          bal_out = (bal_before != {CW{1'b0}});
        end
        if (at_end) begin
          at_end    = 1'b0;
          known     = 1'b1;
          busy      = 1'b0;
          next_ok   = 1'b0;
          cur_slot  = arg_slot;
          cur_cells = arg_cells;
          cover_sel = COVER_CELLS;
        end else begin
          cur_out_push  = 1'b1;
          cur_out_write = 1'b1;
          cur_out_slot  = last_first;
          cur_out_next  = arg_slot;
          if (cur_slot == last_first) begin
            cur_next = arg_slot;
            next_ok  = 1'b1;
          end
        end
        last_first = arg_slot;
        may_cover  = 1'b1;
      end

      // Flushed list: give back the covered cells and count them used and
      // granted, so that late grants add nothing. The balance bit was
      // already cleared by gsf_credit_tbl before the op issued.
      OP_FLUSH: begin
        want_return = (covered != {CW{1'b0}});
        returned    = returned + covered;
        used        = newer(demand, used) ? demand : used;
        if (newer(demand, granted)) begin
          granted = demand;
        end
        in_packet = 1'b0;
        aging     = 1'b0;
        at_end    = 1'b1;
        known     = 1'b0;
        busy      = 1'b0;
        next_ok   = 1'b0;
      end

      // Cumulative grant, kept if newer
      OP_GRANT: begin
        if (!frozen && newer(arg_count, granted)) begin
          granted   = arg_count;
          cover_sel = COVER_GRANT;
          last_use  = now;
          if (newer(granted, used) && (!in_balance || aging)) begin
            bal_out = 1'b1;
            aging   = 1'b0;
          end
        end else if (!frozen) begin
          // A grant at or below granted means an entry was lost: answer
          // with the current return and request
          want_request = 1'b1;
          want_return  = (returned != {CW{1'b0}});
          late_out     = (arg_count != granted);
        end
        may_cover = 1'b1;
        may_read  = 1'b1;
      end

      // Resync step 2: zero the balance and report the next sequence. A
      // repeat leaves a VOQ that has had its done entry running.
      OP_FREEZE: begin
        if (frozen || !refresh) begin
          bal_clr_out = (bal_before != {CW{1'b0}});
          granted     = used;
          frozen      = 1'b1;
          aging       = 1'b0;
        end
        want_state = 1'b1;
      end

      // Resync step 4: restart the counts, keep the covered cells requested
      OP_DONE: begin
        if (frozen) begin
          demand       = covered;
          granted      = {CW{1'b0}};
          used         = {CW{1'b0}};
          returned     = {CW{1'b0}};
          fseq         = arg_count[FW-1:0];
          last_use     = now;
          frozen       = 1'b0;
          aging        = 1'b0;
          ret_due      = 1'b0;
          req_due      = 1'b0;
          thaw_out     = 1'b1;
          want_request = (covered != {CW{1'b0}});
          cover_sel    = COVER_DONE;
        end
        may_cover = 1'b1;
        may_read  = 1'b1;
      end

      // Cursor read answered; stale answers are dropped
      OP_CURSOR: begin
        if (busy && !at_end && (cur_slot == arg_track)) begin
          busy      = 1'b0;
          known     = 1'b1;
          cur_cells = arg_cells;
          cover_sel = COVER_CELLS;
          if (!next_ok) begin
            cur_next = arg_slot;
            next_ok  = 1'b1;
          end
        end
        may_cover = 1'b1;
        may_read  = 1'b1;
      end

      // Scan visit: aging in two passes, refresh, deferred entries. The
      // first aging pass only takes the VOQ out of the scheduler, so that no
      // pick is in flight when the second pass returns the balance.
      default: begin
        if (visit && aging) begin
          aging = 1'b0;
          if (!frozen && idle && in_balance) begin
            returned    = returned + bal_before;
            used        = granted;
            want_return = 1'b1;
            if (newer(used, demand)) begin
              demand    = used;
              cover_sel = COVER_USED;
            end
          end else if (in_balance) begin
            bal_out = 1'b1;
          end
        end else if (visit && !frozen && aged && idle && in_balance) begin
          aging       = 1'b1;
          bal_clr_out = 1'b1;
        end
        refresh_return = refresh && (returned != {CW{1'b0}});
        want_return = want_return || (!frozen && (ret_due || refresh_return));
        if (!frozen && (req_due || (refresh && newer(demand, granted)))) begin
          want_request = 1'b1;
        end
        may_cover = 1'b1;
        may_read  = 1'b1;
      end
    endcase

    // A cover needs a known packet at the cursor and a fetch needs an
    // unknown one, so a fetch after a cover reads the next packet and any
    // other fetch reads the cursor. The address is set here from the known
    // bit, ahead of the cover arithmetic, and is used only with a push.
    if (may_read) begin
      cur_out_slot = known ? cur_next : cur_slot;
    end

    // Cover the packet at the cursor when it fits under the cap
    case (cover_sel)
      COVER_CELLS: begin
        cover_fit    = fit_cells;
        cover_demand = demand_cells;
      end
      COVER_GRANT: begin
        cover_fit    = fit_grant;
        cover_demand = demand_keep;
      end
      COVER_DONE: begin
        cover_fit    = fit_done;
        cover_demand = demand_done;
      end
      COVER_USED: begin
        cover_fit    = fit_used;
        cover_demand = demand_used;
      end
      default: begin
        cover_fit    = fit_keep;
        cover_demand = demand_keep;
      end
    endcase
    if (may_cover && !frozen && !at_end && known && cover_fit
        && (next_ok || (cur_slot == last_first))) begin
      demand       = cover_demand;
      want_request = 1'b1;
      known        = 1'b0;
      busy         = 1'b0;
      next_ok      = 1'b0;
      if (cur_slot == last_first) begin
        at_end = 1'b1;
      end else begin
        cur_slot = cur_next;
      end
    end

    // Fetch the packet at the cursor
    if (may_read && cur_tok && read_room && !at_end && !known && !busy) begin
      busy          = 1'b1;
      cur_out_push  = 1'b1;
      cur_out_write = 1'b0;
    end

    // One credit entry per op, the rest is deferred to the scan
    ce_out_push = 1'b0;
    ce_out_type = `GSF_ET_REQUEST;
    if (want_state) begin
      ce_out_push = ce_tok;
      ce_out_type = `GSF_ET_STATE;
    end else if (want_return && !frozen) begin
      ce_out_push = ce_tok;
      ce_out_type = `GSF_ET_RETURN;
      ret_due     = !ce_tok;
      if (want_request) begin
        req_due = 1'b1;
      end
    end else if (want_request) begin
      ce_out_push = ce_tok && !frozen;
      ce_out_type = `GSF_ET_REQUEST;
      req_due     = !(ce_tok && !frozen);
    end
    defer_out = (op != OP_DEQ) && !frozen && (ret_due || req_due);
  end

  // ----------------------------------------------------------------------------
  // Credit entry
  // ----------------------------------------------------------------------------
  // RETURN carries the used count and the low bits of the given-up count.
  // STATE carries the in_packet bit, the freeze stamp that a FREEZE op brings
  // in its count, and the demand not yet used, which can't pass 384 cells
  // but is clipped to its field all the same.
  wire [CW-1:0] unused_full = covered;
  wire [UNUSED_W-1:0] unused_field = (unused_full > UNUSED_MAX) ? {UNUSED_W{1'b1}} :
      unused_full[UNUSED_W-1:0];
  wire [CW-1:0] state_field = {in_packet, arg_count[CW-2-UNUSED_W:0], unused_field};
  wire [CW-1:0] ce_count_field = (ce_out_type == `GSF_ET_RETURN) ? used :
      (ce_out_type == `GSF_ET_STATE) ? state_field : demand;
  wire [NODE_IW-1:0] s2_peer = voq[VOQ_W-1:CLASS_IW];
  wire [CLASS_IW-1:0] s2_class = voq[CLASS_IW-1:0];
  reg [`GSF_NODE_W-1:0] ce_peer_out;
  reg [`GSF_CLASS_W-1:0] ce_class_out;

  always @(*) begin
    ce_peer_out                = {`GSF_NODE_W{1'b0}};
    ce_peer_out[NODE_IW-1:0]   = s2_peer;
    ce_class_out               = {`GSF_CLASS_W{1'b0}};
    ce_class_out[CLASS_IW-1:0] = s2_class;
  end

  assign ce_data[`GSF_CE_TYPE] = ce_out_type;
  assign ce_data[`GSF_CE_EPOCH] = {`GSF_EPOCH_W{1'b0}};
  assign ce_data[`GSF_CE_SEQ] = (ce_out_type == `GSF_ET_RETURN) ? returned[FW-1:0] : fseq;
  assign ce_data[`GSF_CE_COUNT] = ce_count_field;
  assign ce_data[`GSF_CE_CLASS] = ce_class_out;
  assign ce_data[`GSF_CE_PEER] = ce_peer_out;

  // ----------------------------------------------------------------------------
  // Results
  // ----------------------------------------------------------------------------
  assign new_cur = {cur_cells, last_first, cur_next, cur_slot, next_ok, busy, known, at_end};
  assign new_cnt = {
    in_packet, aging, ret_due, req_due, frozen, last_use, fseq, returned, used, granted, demand
  };
  assign bal_now = bal_before;
  assign cdq_pulse = cdq_out;
  assign cdq_fseq = fseq_out;
  assign cdq_more = more_after_deq;
  assign bal_pulse = bal_out;
  assign bal_clr_pulse = bal_clr_out;
  assign ce_valid = ce_out_push;
  assign cur_valid = cur_out_push;
  assign cur_is_write = cur_out_write;
  assign cur_addr = cur_out_slot;
  assign cur_link = cur_out_next;
  assign thaw_pulse = thaw_out;
  assign late_pulse = late_out;
  assign retry = defer_out;

endmodule
