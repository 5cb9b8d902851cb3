// ============================================================================
// gsf_credit_cover.v
// Credit word cover, fetch and entry of the S3 stage
// ============================================================================
`include "gsf_defs.vh"

module gsf_credit_cover #(
    parameter NODES   = 16,
    parameter CLASSES = 4,
    parameter VOQ_W   = $clog2(NODES * CLASSES),
    parameter CUR_W   = 4 + 3 * `GSF_SLOT_W + 8,
    parameter CNT_W   = 4 * `GSF_COUNT_W + `GSF_FSEQ_W + 16 + 5
) (
    input  wire                    is_deq,
    input  wire                    deq_real,
    input  wire                    deq_last,
    input  wire [       VOQ_W-1:0] voq,
    input  wire [       CUR_W-1:0] cur_in,
    input  wire [       CNT_W-1:0] cnt_in,
    input  wire                    chain,
    input  wire [       CUR_W-1:0] chain_cur,
    input  wire [       CNT_W-1:0] chain_cnt,
    input  wire                    want_request,
    input  wire                    want_return,
    input  wire                    want_state,
    input  wire                    may_cover,
    input  wire                    may_read,
    input  wire [`GSF_COUNT_W-1:0] state_count,
    input  wire                    link_valid,
    input  wire [ `GSF_SLOT_W-1:0] link_addr,
    input  wire [ `GSF_SLOT_W-1:0] link_next,
    input  wire                    ce_tok,
    input  wire                    cur_tok,
    input  wire                    read_room,
    output wire [       CUR_W-1:0] new_cur,
    output wire [       CNT_W-1:0] new_cnt,
    output wire                    ce_valid,
    output wire [ `GSF_CENT_W-1:0] ce_data,
    output wire                    cur_valid,
    output wire                    cur_is_write,
    output wire [ `GSF_SLOT_W-1:0] cur_addr,
    output wire [ `GSF_SLOT_W-1:0] cur_link,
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
  // Cursor word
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

  localparam [CW-1:0] DEMAND_CAP = `GSF_DEMAND_CAP;

  // ----------------------------------------------------------------------------
  // Operand
  // ----------------------------------------------------------------------------
  // A dequeue right behind an op on the same VOQ took that op's S2 word. Only
  // the fields a dequeue counts are kept, the rest come from the finished
  // word of the op ahead.
  reg [CUR_W-1:0] word_cur;
  reg [CNT_W-1:0] word_cnt;

  always @(*) begin
    word_cur = cur_in;
    word_cnt = cnt_in;
    if (chain) begin
      word_cur = chain_cur;
      word_cnt = chain_cnt;
      word_cnt[N_USED+:CW] = cnt_in[N_USED+:CW];
      word_cnt[N_FSEQ+:FW] = cnt_in[N_FSEQ+:FW];
      word_cnt[N_LAST_USE+:TW] = cnt_in[N_LAST_USE+:TW];
    end
  end

  // ----------------------------------------------------------------------------
  // Cover, fetch and entry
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
  reg frozen;
  reg req_due;
  reg ret_due;
  reg in_packet;

  reg [CW-1:0] gap;
  reg request;
  reg ce_out_push;
  reg [2:0] ce_out_type;
  reg cur_out_push;
  reg cur_out_write;
  reg [SW-1:0] cur_out_slot;
  reg [SW-1:0] cur_out_next;
  reg defer_out;

  always @(*) begin
    at_end        = word_cur[C_END];
    known         = word_cur[C_KNOWN];
    busy          = word_cur[C_BUSY];
    next_ok       = word_cur[C_NEXT_OK];
    cur_slot      = word_cur[C_SLOT+:SW];
    cur_next      = word_cur[C_NEXT+:SW];
    last_first    = word_cur[C_LAST+:SW];
    cur_cells     = word_cur[C_CELLS+:8];
    demand        = word_cnt[N_DEMAND+:CW];
    granted       = word_cnt[N_GRANTED+:CW];
    frozen        = word_cnt[N_FROZEN];
    req_due       = word_cnt[N_REQ_DUE];
    ret_due       = word_cnt[N_RET_DUE];
    in_packet     = word_cnt[N_IN_PACKET];

    request       = want_request;
    cur_out_push  = link_valid;
    cur_out_write = link_valid;
    cur_out_slot  = link_valid ? link_addr : cur_slot;
    cur_out_next  = link_valid ? link_next : {SW{1'b0}};

    // The VOQ manager reports the dequeued cell's position with the dequeue
    // response, so the inside bit is set here rather than in S2
    if (deq_real) begin
      in_packet = !deq_last;
    end

    // Cover the packet at the cursor when it fits under the cap
    gap = demand + {{(CW - 8) {1'b0}}, cur_cells} - granted;
    if (may_cover && !frozen && !at_end && known && (gap <= DEMAND_CAP)
        && (next_ok || (cur_slot == last_first))) begin
      demand  = demand + {{(CW - 8) {1'b0}}, cur_cells};
      request = 1'b1;
      known   = 1'b0;
      busy    = 1'b0;
      next_ok = 1'b0;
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
      cur_out_slot  = cur_slot;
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
      if (request) begin
        req_due = 1'b1;
      end
    end else if (request) begin
      ce_out_push = ce_tok && !frozen;
      ce_out_type = `GSF_ET_REQUEST;
      req_due     = !(ce_tok && !frozen);
    end
    defer_out = !is_deq && !frozen && (ret_due || req_due);
  end

  // ----------------------------------------------------------------------------
  // Credit entry
  // ----------------------------------------------------------------------------
  // RETURN carries the used count and the low bits of the given-up count
  wire [CW-1:0] used = word_cnt[N_USED+:CW];
  wire [CW-1:0] returned = word_cnt[N_RETURNED+:CW];
  wire [FW-1:0] fseq = word_cnt[N_FSEQ+:FW];
  wire [CW-1:0] ce_count_field = (ce_out_type == `GSF_ET_RETURN) ? used :
      (ce_out_type == `GSF_ET_STATE) ? state_count : demand;
  wire [NODE_IW-1:0] peer = voq[VOQ_W-1:CLASS_IW];
  wire [CLASS_IW-1:0] class_index = voq[CLASS_IW-1:0];
  reg [`GSF_NODE_W-1:0] ce_peer_out;
  reg [`GSF_CLASS_W-1:0] ce_class_out;

  always @(*) begin
    ce_peer_out                = {`GSF_NODE_W{1'b0}};
    ce_peer_out[NODE_IW-1:0]   = peer;
    ce_class_out               = {`GSF_CLASS_W{1'b0}};
    ce_class_out[CLASS_IW-1:0] = class_index;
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
    in_packet,
    word_cnt[N_AGING],
    ret_due,
    req_due,
    frozen,
    word_cnt[N_LAST_USE+:TW],
    fseq,
    returned,
    used,
    granted,
    demand
  };
  assign ce_valid = ce_out_push;
  assign cur_valid = cur_out_push;
  assign cur_is_write = cur_out_write;
  assign cur_addr = cur_out_slot;
  assign cur_link = cur_out_next;
  assign retry = defer_out;

endmodule
