// ============================================================================
// gsf_tx_sched.v
// Transmit scheduler: strict priority, DWRR, round-robin
// ============================================================================
`include "gsf_defs.vh"

module gsf_tx_sched #(
    parameter NODES   = 16,
    parameter CLASSES = 4,
    parameter VOQ_W   = $clog2(NODES * CLASSES)
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    cfg_enable,
    input  wire [  `GSF_CLASS_W:0] cfg_strict_level,
    input  wire [   CLASSES*8-1:0] cfg_quantum,
    input  wire                    ne_valid,
    input  wire [       VOQ_W-1:0] ne_voq,
    input  wire                    bal_valid,
    input  wire [       VOQ_W-1:0] bal_voq,
    input  wire                    bal_clr_valid,
    input  wire [       VOQ_W-1:0] bal_clr_voq,
    input  wire [       NODES-1:0] dest_blocked,
    output wire                    deq_valid,
    output wire [       VOQ_W-1:0] deq_voq,
    input  wire                    deq_cnt_valid,
    input  wire [       VOQ_W-1:0] deq_cnt_voq,
    input  wire                    deq_cnt_more,
    input  wire                    deq_rsp_valid,
    input  wire [ `GSF_SLOT_W-1:0] deq_rsp_slot,
    input  wire [  `GSF_POS_W-1:0] deq_rsp_pos,
    input  wire [ `GSF_BCNT_W-1:0] deq_rsp_bcnt,
    input  wire [`GSF_CRC16_W-1:0] deq_rsp_crc,
    output wire                    cdq_valid,
    output wire [       VOQ_W-1:0] cdq_voq,
    input  wire                    cdq_rsp_valid,
    input  wire [       VOQ_W-1:0] cdq_rsp_voq,
    input  wire [ `GSF_FSEQ_W-1:0] cdq_rsp_fseq,
    input  wire                    cdq_rsp_more,
    output wire                    m_desc_valid,
    input  wire                    m_desc_ready,
    output wire [`GSF_IDESC_W-1:0] m_desc
);

  localparam VOQS = NODES * CLASSES;
  localparam CLASS_IW = CLASSES > 1 ? $clog2(CLASSES) : 1;
  localparam NODE_IW = NODES > 1 ? $clog2(NODES) : 1;
  localparam OUT_DEPTH = 4;
  localparam OUT_CNT_W = $clog2(OUT_DEPTH + 1);
  localparam integer LAST_NODE = NODES - 1;

  // ----------------------------------------------------------------------------
  // Configuration
  // ----------------------------------------------------------------------------
  // Registered so that no input reaches deq_voq in the cycle it changes. The
  // strict level is kept as a mask of strict classes to take its compare off
  // the pick path.
  reg                     enable_reg;
  reg     [  CLASSES-1:0] strict_class_reg;
  reg     [CLASSES*8-1:0] quantum_reg;
  reg     [  CLASSES-1:0] strict_class_next;
  integer                 level_class;

  always @(*) begin
    for (level_class = 0; level_class < CLASSES; level_class = level_class + 1) begin
      strict_class_next[level_class] = (level_class >= cfg_strict_level);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      enable_reg       <= 1'b0;
      strict_class_reg <= {CLASSES{1'b1}};
      quantum_reg      <= {(CLASSES * 8) {1'b0}};
    end else begin
      enable_reg       <= cfg_enable;
      strict_class_reg <= strict_class_next;
      quantum_reg      <= cfg_quantum;
    end
  end

  // ----------------------------------------------------------------------------
  // Eligibility bitmaps
  // ----------------------------------------------------------------------------
  // A VOQ has cells from ne until deq_cnt reports none left, and balance
  // from bal until cdq_rsp reports none left or bal_clr takes it away.
  reg [VOQS-1:0] cells_reg;
  reg [VOQS-1:0] bal_reg;
  reg [VOQS-1:0] cells_next;
  reg [VOQS-1:0] bal_next;

  always @(*) begin
    cells_next = cells_reg;
    bal_next   = bal_reg;
    if (deq_cnt_valid && !deq_cnt_more) begin
      cells_next[deq_cnt_voq] = 1'b0;
    end
    if (ne_valid) begin
      cells_next[ne_voq] = 1'b1;
    end
    if (cdq_rsp_valid && !cdq_rsp_more) begin
      bal_next[cdq_rsp_voq] = 1'b0;
    end
    if (bal_clr_valid) begin
      bal_next[bal_clr_voq] = 1'b0;
    end
    if (bal_valid) begin
      bal_next[bal_voq] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      cells_reg <= {VOQS{1'b0}};
      bal_reg   <= {VOQS{1'b0}};
    end else begin
      cells_reg <= cells_next;
      bal_reg   <= bal_next;
    end
  end

  // ----------------------------------------------------------------------------
  // Picks in flight
  // ----------------------------------------------------------------------------
  // A pick at cycle p gets deq_cnt at p+2 and cdq_rsp at p+3, so it is kept
  // out of the candidates until a pick at p+4. The two older picks are masked
  // from registers. The pick of this cycle is never fed back into the search.
  // Its class takes the second candidate instead, found in parallel.
  wire             pick_valid;
  wire [VOQ_W-1:0] pick_voq;
  reg              pick1_valid_reg;
  reg  [VOQ_W-1:0] pick1_voq_reg;
  reg              pick2_valid_reg;
  reg  [VOQ_W-1:0] pick2_voq_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pick1_valid_reg <= 1'b0;
      pick2_valid_reg <= 1'b0;
    end else begin
      pick1_valid_reg <= pick_valid;
      pick2_valid_reg <= pick1_valid_reg;
    end
  end

  always @(posedge clk) begin
    pick1_voq_reg <= pick_voq;
    pick2_voq_reg <= pick1_voq_reg;
  end

  // ----------------------------------------------------------------------------
  // Candidate stage: round-robin over destinations per class
  // ----------------------------------------------------------------------------
  localparam NODE_SPAN = 1 << NODE_IW;

  // Lowest set bit as a balanced tree of pairs, returned as {found, index}
  function [NODE_IW:0] first_set;
    input [NODE_SPAN-1:0] bits;
    reg     [        NODE_SPAN-1:0] found;
    reg     [NODE_SPAN*NODE_IW-1:0] index;
    reg     [          NODE_IW-1:0] upper;
    integer                         level;
    integer                         pair;
    begin
      found = bits;
      index = {(NODE_SPAN * NODE_IW) {1'b0}};
      for (level = 0; level < NODE_IW; level = level + 1) begin
        upper = {NODE_IW{1'b0}};
        upper[level] = 1'b1;
        for (pair = 0; pair < (NODE_SPAN >> (level + 1)); pair = pair + 1) begin
          index[pair*NODE_IW+:NODE_IW] = found[2*pair] ? index[2*pair*NODE_IW+:NODE_IW] :
              (index[(2*pair+1)*NODE_IW+:NODE_IW] | upper);
          found[pair] = found[2*pair] || found[2*pair+1];
        end
      end
      first_set = {found[0], index[NODE_IW-1:0]};
    end
  endfunction

  // Eligible VOQs, and those of them with no pick in flight
  reg     [   VOQS-1:0] eligible;
  reg     [   VOQS-1:0] pickable;
  reg     [CLASSES-1:0] class_eligible;
  integer               v;

  always @(*) begin
    class_eligible = {CLASSES{1'b0}};
    for (v = 0; v < VOQS; v = v + 1) begin
      eligible[v] = cells_next[v] && bal_next[v] && !dest_blocked[v/CLASSES];
      if (eligible[v]) begin
        class_eligible[v%CLASSES] = 1'b1;
      end
    end
    pickable = eligible;
    if (pick1_valid_reg) begin
      pickable[pick1_voq_reg] = 1'b0;
    end
    if (pick2_valid_reg) begin
      pickable[pick2_voq_reg] = 1'b0;
    end
  end

  reg [CLASSES-1:0] class_eligible_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      class_eligible_reg <= {CLASSES{1'b0}};
    end else begin
      class_eligible_reg <= class_eligible;
    end
  end

  // Per class, the stay candidate is the first eligible destination at or
  // after the pointer, and the move candidate the first one after the
  // current candidate, which itself is left out.
  reg     [        CLASSES-1:0] cand_valid_reg;
  reg     [CLASSES*NODE_IW-1:0] cand_dest_reg;
  reg     [CLASSES*NODE_IW-1:0] rr_ptr_reg;
  reg     [        CLASSES-1:0] stay_valid;
  reg     [CLASSES*NODE_IW-1:0] stay_dest;
  reg     [        CLASSES-1:0] move_valid;
  reg     [CLASSES*NODE_IW-1:0] move_dest;
  reg     [      NODE_SPAN-1:0] class_vec;
  reg     [      NODE_SPAN-1:0] move_vec;
  reg     [      NODE_SPAN-1:0] at_ptr;
  reg     [      NODE_SPAN-1:0] cand_bit;
  reg     [      NODE_SPAN-1:0] after_cand;
  reg     [          NODE_IW:0] wrap_hit;
  reg     [          NODE_IW:0] high_hit;
  integer                       c;
  integer                       d;

  always @(*) begin
    stay_valid = {CLASSES{1'b0}};
    stay_dest  = {(CLASSES * NODE_IW) {1'b0}};
    move_valid = {CLASSES{1'b0}};
    move_dest  = {(CLASSES * NODE_IW) {1'b0}};
    for (c = 0; c < CLASSES; c = c + 1) begin
      class_vec = {NODE_SPAN{1'b0}};
      for (d = 0; d < NODES; d = d + 1) begin
        class_vec[d] = pickable[d*CLASSES+c];
      end
      at_ptr = {NODE_SPAN{1'b1}} << rr_ptr_reg[c*NODE_IW+:NODE_IW];
      cand_bit = {{(NODE_SPAN - 1) {1'b0}}, 1'b1} << cand_dest_reg[c*NODE_IW+:NODE_IW];
      after_cand = {{(NODE_SPAN - 1) {1'b1}}, 1'b0} << cand_dest_reg[c*NODE_IW+:NODE_IW];
      move_vec = class_vec & ~cand_bit;

      high_hit = first_set(class_vec & at_ptr);
      wrap_hit = first_set(class_vec);
      stay_valid[c] = wrap_hit[NODE_IW];
      stay_dest[c*NODE_IW+:NODE_IW] = high_hit[NODE_IW] ? high_hit[NODE_IW-1:0] :
          wrap_hit[NODE_IW-1:0];

      high_hit = first_set(class_vec & after_cand);
      wrap_hit = first_set(move_vec);
      move_valid[c] = wrap_hit[NODE_IW];
      move_dest[c*NODE_IW+:NODE_IW] = high_hit[NODE_IW] ? high_hit[NODE_IW-1:0] :
          wrap_hit[NODE_IW-1:0];
    end
  end

  // ----------------------------------------------------------------------------
  // Pick stage: strict priority, then DWRR over classes
  // ----------------------------------------------------------------------------
  localparam QUANTUM_W = 8;

  // First set bit after start, wrapping round to start itself
  function [CLASS_IW:0] first_after;
    input [CLASSES-1:0] bits;
    input [CLASS_IW-1:0] start;
    reg     [CLASS_IW-1:0] index;
    integer                step;
    begin
      first_after = {1'b0, start};
      for (step = CLASSES; step > 0; step = step - 1) begin
        index = start + step[CLASS_IW-1:0];
        if (bits[index]) begin
          first_after = {1'b1, index};
        end
      end
    end
  endfunction

  reg     [        OUT_CNT_W-1:0] alloc_reg;
  wire                            room = (alloc_reg < OUT_DEPTH);

  reg     [          CLASSES-1:0] live;
  reg     [          CLASSES-1:0] weighted;
  reg     [CLASSES*QUANTUM_W-1:0] quantum;
  reg     [          CLASSES-1:0] may_borrow_reg;
  reg     [CLASSES*QUANTUM_W-1:0] borrowed_reg;
  integer                         k;

  always @(*) begin
    live = cand_valid_reg & {CLASSES{enable_reg && room}};
    for (k = 0; k < CLASSES; k = k + 1) begin
      weighted[k] = !strict_class_reg[k];
      quantum[k*QUANTUM_W+:QUANTUM_W] = (quantum_reg[k*8+:8] == 8'd0) ? 8'd1 : quantum_reg[k*8+:8];
    end
  end

  reg     [         CLASS_IW-1:0] turn_reg;
  reg     [        QUANTUM_W-1:0] turn_left_reg;
  reg     [         CLASS_IW-1:0] turn_next;
  reg     [        QUANTUM_W-1:0] turn_left_next;
  reg     [CLASSES*QUANTUM_W-1:0] borrowed_next;
  reg                             chosen_valid;
  reg     [         CLASS_IW-1:0] chosen_class;
  reg                             strict_found;
  reg                             visit_on;
  reg                             visit_valid;
  reg                             visit_start;
  reg     [         CLASS_IW-1:0] visit_class;
  reg     [        QUANTUM_W-1:0] visit_left;
  reg     [           CLASS_IW:0] next_hit;
  reg     [        QUANTUM_W-1:0] next_quantum;
  reg     [        QUANTUM_W-1:0] next_borrowed;
  reg     [          CLASSES-1:0] lend_mask;
  reg     [           CLASS_IW:0] lend_hit;
  reg                             visit_valid_reg;
  reg     [         CLASS_IW-1:0] visit_class_reg;
  reg                             ahead_on;
  reg     [           CLASS_IW:0] ahead_hit;
  reg     [          CLASSES-1:0] may_borrow_ahead;
  reg     [        QUANTUM_W-1:0] quantum_ahead;
  integer                         j;

  always @(*) begin
    chosen_valid   = 1'b0;
    chosen_class   = {CLASS_IW{1'b0}};
    strict_found   = 1'b0;
    turn_next      = turn_reg;
    turn_left_next = {QUANTUM_W{1'b0}};
    borrowed_next  = borrowed_reg;

    // Strict classes, highest first
    for (j = 0; j < CLASSES; j = j + 1) begin
      if (strict_class_reg[j] && live[j]) begin
        strict_found = 1'b1;
        chosen_class = j[CLASS_IW-1:0];
      end
    end

    // Visit in progress, or a new one for the next eligible class in turn.
    // The visit stays while its class has an eligible VOQ, even one that
    // can't be picked until its earlier picks are back.
    visit_on = class_eligible_reg[turn_reg] && weighted[turn_reg]
        && (turn_left_reg != {QUANTUM_W{1'b0}});
    next_hit = first_after(class_eligible_reg & weighted, turn_reg);
    next_quantum = quantum[next_hit[CLASS_IW-1:0]*QUANTUM_W+:QUANTUM_W];
    next_borrowed = borrowed_reg[next_hit[CLASS_IW-1:0]*QUANTUM_W+:QUANTUM_W];
    visit_valid = visit_on || next_hit[CLASS_IW];
    visit_start = !visit_on && next_hit[CLASS_IW];
    visit_class = visit_on ? turn_reg : next_hit[CLASS_IW-1:0];
    visit_left = turn_left_reg;
    if (visit_start) begin
      visit_left = (next_quantum > next_borrowed) ? next_quantum - next_borrowed :
          {{(QUANTUM_W - 1) {1'b0}}, 1'b1};
    end

    if (visit_valid) begin
      turn_next      = visit_class;
      turn_left_next = visit_left;
    end
    if (visit_start) begin
      borrowed_next[visit_class*QUANTUM_W+:QUANTUM_W] = {QUANTUM_W{1'b0}};
    end

    // A cycle the visited class can't use is lent to the next class that
    // can, which pays it back out of its own next visit. The search starts
    // at the turn register rather than the visited class, to keep it off the
    // visit search. No class between the two is eligible, so the order is
    // the same.
    lend_mask = live & weighted & may_borrow_reg;
    lend_mask[visit_class_reg] = 1'b0;
    lend_hit = first_after(lend_mask, turn_reg);

    if (strict_found) begin
      chosen_valid = 1'b1;
    end else if (visit_valid_reg && live[visit_class_reg]) begin
      chosen_valid   = 1'b1;
      chosen_class   = visit_class_reg;
      turn_left_next = visit_left - 1'b1;
    end else if (lend_hit[CLASS_IW]) begin
      chosen_valid = 1'b1;
      chosen_class = lend_hit[CLASS_IW-1:0];
      borrowed_next[chosen_class*QUANTUM_W+:QUANTUM_W] =
          borrowed_reg[chosen_class*QUANTUM_W+:QUANTUM_W] + 1'b1;
    end

    // A class with no eligible VOQ owes nothing
    for (j = 0; j < CLASSES; j = j + 1) begin
      if (!class_eligible_reg[j]) begin
        borrowed_next[j*QUANTUM_W+:QUANTUM_W] = {QUANTUM_W{1'b0}};
      end
    end

    // The pick reads the visit from flops. The visit search runs a second
    // time here on the next turn and eligibility, so those flops always hold
    // what the search above finds on the turn registers in the same cycle.
    // It stays in this block because slang gives a function's variables one
    // driver per always block, and Yosys fails on a second one.
    ahead_on = class_eligible[turn_next] && !strict_class_next[turn_next]
        && (turn_left_next != {QUANTUM_W{1'b0}});
    ahead_hit = first_after(class_eligible & ~strict_class_next, turn_next);

    // Whether a class may borrow is kept in flops for the same reason
    for (j = 0; j < CLASSES; j = j + 1) begin
      quantum_ahead = (cfg_quantum[j*8+:8] == 8'd0) ? 8'd1 : cfg_quantum[j*8+:8];
      may_borrow_ahead[j] = borrowed_next[j*QUANTUM_W+:QUANTUM_W] < quantum_ahead - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      turn_reg      <= {CLASS_IW{1'b0}};
      turn_left_reg <= {QUANTUM_W{1'b0}};
      borrowed_reg  <= {(CLASSES * QUANTUM_W) {1'b0}};
    end else begin
      turn_reg      <= turn_next;
      turn_left_reg <= turn_left_next;
      borrowed_reg  <= borrowed_next;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      visit_valid_reg <= 1'b0;
      visit_class_reg <= {CLASS_IW{1'b0}};
      may_borrow_reg  <= {CLASSES{1'b0}};
    end else begin
      visit_valid_reg <= ahead_on || ahead_hit[CLASS_IW];
      visit_class_reg <= ahead_on ? turn_next : ahead_hit[CLASS_IW-1:0];
      may_borrow_reg  <= may_borrow_ahead;
    end
  end

  wire [NODE_IW-1:0] chosen_node = cand_dest_reg[chosen_class*NODE_IW+:NODE_IW];

  assign pick_valid = chosen_valid;
  assign pick_voq   = {chosen_node, chosen_class};
  assign deq_valid  = pick_valid;
  assign deq_voq    = pick_voq;
  assign cdq_valid  = pick_valid;
  assign cdq_voq    = pick_voq;

  // Round-robin pointers move past the destination served, and the served
  // class takes its move candidate
  integer r;

  always @(posedge clk) begin
    if (!rst_n) begin
      rr_ptr_reg     <= {(CLASSES * NODE_IW) {1'b0}};
      cand_valid_reg <= {CLASSES{1'b0}};
    end else begin
      cand_valid_reg <= stay_valid;
      for (r = 0; r < CLASSES; r = r + 1) begin
        if (chosen_valid && (chosen_class == r[CLASS_IW-1:0])) begin
          rr_ptr_reg[r*NODE_IW+:NODE_IW] <= (chosen_node == LAST_NODE[NODE_IW-1:0]) ?
              {NODE_IW{1'b0}} : chosen_node + 1'b1;
          cand_valid_reg[r] <= move_valid[r];
        end
      end
    end
  end

  always @(posedge clk) begin
    cand_dest_reg <= stay_dest;
    for (r = 0; r < CLASSES; r = r + 1) begin
      if (chosen_valid && (chosen_class == r[CLASS_IW-1:0])) begin
        cand_dest_reg[r*NODE_IW+:NODE_IW] <= move_dest[r*NODE_IW+:NODE_IW];
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Descriptor buffer
  // ----------------------------------------------------------------------------
  // Every pick owns the next entry. Both answers come back in pick order, so
  // cdq_rsp fills the first part and deq_rsp the second part of the entries
  // in turn, and an entry leaves once both parts are in.
  localparam OUT_PTR_W = $clog2(OUT_DEPTH);
  localparam A_W = VOQ_W + `GSF_FSEQ_W;
  localparam B_W = `GSF_SLOT_W + `GSF_POS_W + `GSF_BCNT_W + `GSF_CRC16_W;

  reg  [      A_W-1:0] part_a_mem [0:OUT_DEPTH-1];
  reg  [      B_W-1:0] part_b_mem [0:OUT_DEPTH-1];
  reg  [OUT_DEPTH-1:0] a_full_reg;
  reg  [OUT_DEPTH-1:0] b_full_reg;
  reg  [OUT_PTR_W-1:0] a_ptr_reg;
  reg  [OUT_PTR_W-1:0] b_ptr_reg;
  reg  [OUT_PTR_W-1:0] rd_ptr_reg;
  wire                 head_full;
  wire                 head_null;
  wire                 pop;

  always @(posedge clk) begin
    if (cdq_rsp_valid) begin
      part_a_mem[a_ptr_reg] <= {cdq_rsp_voq, cdq_rsp_fseq};
    end
    if (deq_rsp_valid) begin
      part_b_mem[b_ptr_reg] <= {deq_rsp_crc, deq_rsp_bcnt, deq_rsp_pos, deq_rsp_slot};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      a_full_reg <= {OUT_DEPTH{1'b0}};
      b_full_reg <= {OUT_DEPTH{1'b0}};
      a_ptr_reg  <= {OUT_PTR_W{1'b0}};
      b_ptr_reg  <= {OUT_PTR_W{1'b0}};
      rd_ptr_reg <= {OUT_PTR_W{1'b0}};
      alloc_reg  <= {OUT_CNT_W{1'b0}};
    end else begin
      if (pop) begin
        a_full_reg[rd_ptr_reg] <= 1'b0;
        b_full_reg[rd_ptr_reg] <= 1'b0;
        rd_ptr_reg             <= rd_ptr_reg + 1'b1;
      end
      if (cdq_rsp_valid) begin
        a_full_reg[a_ptr_reg] <= 1'b1;
        a_ptr_reg             <= a_ptr_reg + 1'b1;
      end
      if (deq_rsp_valid) begin
        b_full_reg[b_ptr_reg] <= 1'b1;
        b_ptr_reg             <= b_ptr_reg + 1'b1;
      end
      alloc_reg <= alloc_reg + {{(OUT_CNT_W - 1) {1'b0}}, pick_valid}
          - {{(OUT_CNT_W - 1) {1'b0}}, pop};
    end
  end

  wire [         A_W-1:0] head_a = part_a_mem[rd_ptr_reg];
  wire [         B_W-1:0] head_b = part_b_mem[rd_ptr_reg];
  wire [       VOQ_W-1:0] head_voq = head_a[`GSF_FSEQ_W+:VOQ_W];
  reg  [ `GSF_NODE_W-1:0] head_dest;
  reg  [`GSF_CLASS_W-1:0] head_class;

  always @(*) begin
    head_dest                = {`GSF_NODE_W{1'b0}};
    head_dest[NODE_IW-1:0]   = head_voq[VOQ_W-1:CLASS_IW];
    head_class               = {`GSF_CLASS_W{1'b0}};
    head_class[CLASS_IW-1:0] = head_voq[CLASS_IW-1:0];
  end

  // A dequeue that found its VOQ flushed answers with a null descriptor
  // (byte count zero), which is dropped here instead of reaching spray.
  assign head_full = a_full_reg[rd_ptr_reg] && b_full_reg[rd_ptr_reg];
  assign head_null = (head_b[`GSF_SLOT_W+`GSF_POS_W+:`GSF_BCNT_W] == {`GSF_BCNT_W{1'b0}});
  assign pop = head_full && (head_null || m_desc_ready);
  assign m_desc_valid = head_full && !head_null;
  assign m_desc[`GSF_ID_SLOT] = head_b[`GSF_SLOT_W-1:0];
  assign m_desc[`GSF_ID_DEST] = head_dest;
  assign m_desc[`GSF_ID_CLASS] = head_class;
  assign m_desc[`GSF_ID_FSEQ] = head_a[`GSF_FSEQ_W-1:0];
  assign m_desc[`GSF_ID_POS] = head_b[`GSF_SLOT_W+:`GSF_POS_W];
  assign m_desc[`GSF_ID_BCNT] = head_b[`GSF_SLOT_W+`GSF_POS_W+:`GSF_BCNT_W];
  assign m_desc[`GSF_ID_CRC] = head_b[B_W-1-:`GSF_CRC16_W];
  assign m_desc[`GSF_ID_CTRL] = 1'b0;

endmodule
