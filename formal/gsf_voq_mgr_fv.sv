// ============================================================================
// gsf_voq_mgr_fv.sv
// VOQ list proof harness with slot ownership shadow
// ============================================================================
`include "gsf_defs.vh"

module gsf_voq_mgr_fv #(
    parameter NODES      = 4,
    parameter CLASSES    = 2,
    parameter LINKS      = 2,
    parameter CTRL_SLOTS = 4,
    parameter IBUF_CELLS = 20,
    parameter VOQ_W      = $clog2(NODES * CLASSES),
    parameter SIW        = $clog2(IBUF_CELLS)
) (
    input wire clk,
    input wire rst_n,

    // Free choices of the environment
    input wire                 env_pop,
    input wire                 env_two_cells,
    input wire                 env_drop,
    input wire [    VOQ_W-1:0] env_voq,
    input wire                 env_adm,
    input wire                 env_deq,
    input wire [    VOQ_W-1:0] env_deq_voq,
    input wire                 env_flush,
    input wire [    VOQ_W-1:0] env_flush_voq,
    input wire [    LINKS-1:0] env_rel,
    input wire [LINKS*SIW-1:0] env_rel_slot,
    input wire                 env_cpool_pop,
    input wire                 env_scrub
);

  // ----------------------------------------------------------------------------
  // Sizes and owners
  // ----------------------------------------------------------------------------
  localparam VOQS = NODES * CLASSES;
  localparam SW = `GSF_SLOT_W;
  localparam DATA_SLOTS = IBUF_CELLS - CTRL_SLOTS;
  localparam QW = $clog2(DATA_SLOTS);
  localparam CNT_W = SIW + 1;
  localparam SUM_W = SIW + 2;

  // VOQ state word fields, as in gsf_voq_mgr
  localparam HEAD_LSB = 0;
  localparam TAIL_LSB = SIW;
  localparam CNT_LSB = 2 * SIW;

  localparam [2:0] OWN_FREE = 3'd0;
  localparam [2:0] OWN_CHAIN = 3'd1;
  localparam [2:0] OWN_QUEUED = 3'd2;
  localparam [2:0] OWN_SENT = 3'd3;
  localparam [2:0] OWN_POOL = 3'd4;
  localparam [2:0] OWN_CONTROL = 3'd5;

  // ----------------------------------------------------------------------------
  // Load phase
  // ----------------------------------------------------------------------------
  // With FV_LOAD the first LOAD_SLOTS slots after initialization go into
  // two-cell packets on VOQs 0, 1, 2, 0, 5, 1, 7 and 0 in turn, with no other
  // traffic. A load of every data slot also flushes VOQ 1 at its fifteenth
  // slot, so that the flushed chain comes back to an empty free list. The
  // load is fixed, so the solver gets it as constants and its free steps
  // start with most slots queued.
`ifdef FV_LOAD
  localparam LOAD_SLOTS = `FV_LOAD;
`else
  localparam LOAD_SLOTS = 0;
`endif

  reg  [      SIW:0] load_count_reg;
  wire               init_done;
  wire               free_pop;
  wire               loading = (load_count_reg < LOAD_SLOTS);

  always @(posedge clk) begin
    if (!rst_n) begin
      load_count_reg <= {(SIW + 1) {1'b0}};
    end else if (free_pop && loading) begin
      load_count_reg <= load_count_reg + 1'b1;
    end
  end

  wire                 want_pop = loading || env_pop;
  wire                 want_two_cells = loading || env_two_cells;
  wire                 want_drop = !loading && env_drop;
  reg  [    VOQ_W-1:0] load_voq;
  wire [    VOQ_W-1:0] want_voq = loading ? load_voq : env_voq;
  wire                 want_adm = !loading && env_adm;
  wire                 want_deq = !loading && env_deq;
  wire [    VOQ_W-1:0] want_deq_voq = env_deq_voq;
  wire                 load_flush = (LOAD_SLOTS == DATA_SLOTS) && free_pop &&
                                  (load_count_reg == LOAD_SLOTS - 2);
  wire                 want_flush = loading ? load_flush : env_flush;
  wire [    VOQ_W-1:0] want_flush_voq = loading ? 1 : env_flush_voq;
  wire [    LINKS-1:0] want_rel = loading ? {LINKS{1'b0}} : env_rel;
  wire [LINKS*SIW-1:0] want_rel_slot = env_rel_slot;
  wire                 want_cpool_pop = !loading && env_cpool_pop;
  wire                 want_scrub = !loading && env_scrub;

  always @(*) begin
    case (load_count_reg[3:1])
      3'd1:    load_voq = 1;
      3'd2:    load_voq = 2;
      3'd4:    load_voq = 5;
      3'd5:    load_voq = 1;
      3'd6:    load_voq = 7;
      default: load_voq = 0;
    endcase
  end

  // ----------------------------------------------------------------------------
  // Device under test
  // ----------------------------------------------------------------------------
  wire                    adm_req_ready;
  wire                    adm_rsp_valid;
  wire                    adm_rsp_accept;
  wire                    free_valid;
  wire [          SW-1:0] free_slot;
  wire                    free_second_valid;
  wire [          SW-1:0] free_second_slot;
  wire                    lnk_wr_valid;
  wire                    lnk_wr_ready;
  wire [          SW-1:0] lnk_wr_slot;
  wire [          SW-1:0] lnk_wr_next;
  wire                    spl_valid;
  wire                    spl_ready;
  wire [          SW-1:0] spl_head;
  wire [          SW-1:0] spl_tail;
  wire [             7:0] spl_cells;
  wire                    drop_valid;
  wire                    drop_ready;
  wire                    pkt_valid;
  wire [       VOQ_W-1:0] pkt_voq;
  wire [          SW-1:0] pkt_first;
  wire [             7:0] pkt_cells;
  wire                    cur_req_ready;
  wire                    cur_rsp_valid;
  wire [             7:0] cur_rsp_cells;
  wire [          SW-1:0] cur_rsp_next;
  wire                    deq_valid;
  wire                    deq_cnt_valid;
  wire [       VOQ_W-1:0] deq_cnt_voq;
  wire                    deq_cnt_more;
  wire                    deq_real;
  wire                    deq_last_cell;
  wire [             1:0] lnk_wr_pos;
  wire                    deq_rsp_valid;
  wire [          SW-1:0] deq_rsp_slot;
  wire [  `GSF_POS_W-1:0] deq_rsp_pos;
  wire [ `GSF_BCNT_W-1:0] deq_rsp_bcnt;
  wire [`GSF_CRC16_W-1:0] deq_rsp_crc;
  wire                    deq_rsp_uncorr;
  wire                    ne_valid;
  wire [       VOQ_W-1:0] ne_voq;
  wire                    flush_valid;
  wire                    flush_ready;
  wire                    flush_done_valid;
  wire [       VOQ_W-1:0] flush_done_voq;
  wire [            15:0] flush_done_cells;
  wire [       LINKS-1:0] rel_valid;
  wire [       LINKS-1:0] rel_ready;
  wire [    LINKS*SW-1:0] rel_slot;
  wire [       LINKS-1:0] rel_ctrl;
  wire                    cpool_valid;
  wire [          SW-1:0] cpool_slot;
  wire                    cpool_pop;
  wire                    ind_req_ready;
  wire                    ind_rsp_valid;
  wire [            15:0] ind_rsp_threshold;
  wire [            15:0] ind_rsp_occupancy;
  wire [            SW:0] free_count;
  wire                    ecc_corr;
  wire                    ecc_uncorr;
  wire                    ecc_repair;

  reg                     open_reg;
  reg  [         SIW-1:0] open_head_reg;
  reg                     open_drop_reg;
  reg  [       VOQ_W-1:0] open_voq_reg;
  reg                     entry_valid_reg;
  reg  [         SIW-1:0] entry_slot_reg;
  reg  [         SIW-1:0] entry_next_reg;
  reg  [  `GSF_POS_W-1:0] entry_pos_reg;
  reg                     end_valid_reg;
  reg  [         SIW-1:0] end_head_reg;
  reg  [         SIW-1:0] end_tail_reg;
  reg                     end_two_reg;
  reg                     end_drop_reg;
  reg  [       VOQ_W-1:0] end_voq_reg;

  reg                     adm_hold_reg;
  reg  [       VOQ_W-1:0] adm_voq_reg;
  reg                     flush_hold_reg;
  reg  [       VOQ_W-1:0] flush_voq_reg;
  reg                     deq_last_reg;
  reg  [       VOQ_W-1:0] deq_last_voq_reg;

  // Requests held until taken
  wire                    adm_valid = adm_hold_reg || (want_adm && init_done);
  wire [       VOQ_W-1:0] adm_voq = adm_hold_reg ? adm_voq_reg : want_voq;
  wire [       VOQ_W-1:0] flush_voq = flush_hold_reg ? flush_voq_reg : want_flush_voq;

  gsf_voq_mgr #(
      .NODES     (NODES),
      .CLASSES   (CLASSES),
      .LINKS     (LINKS),
      .IBUF_CELLS(IBUF_CELLS),
      .CTRL_SLOTS(CTRL_SLOTS)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .init_done        (init_done),
      .scrub_en         (want_scrub),
      .adm_req_valid    (adm_valid),
      .adm_req_ready    (adm_req_ready),
      .adm_req_voq      (adm_voq),
      .adm_rsp_valid    (adm_rsp_valid),
      .adm_rsp_accept   (adm_rsp_accept),
      .free_valid       (free_valid),
      .free_slot        (free_slot),
      .free_second_valid(free_second_valid),
      .free_second_slot (free_second_slot),
      .free_pop         (free_pop),
      .lnk_wr_valid     (lnk_wr_valid),
      .lnk_wr_ready     (lnk_wr_ready),
      .lnk_wr_slot      (lnk_wr_slot),
      .lnk_wr_next      (lnk_wr_next),
      .lnk_wr_pos       (lnk_wr_pos),
      .lnk_wr_bcnt      (6'd56),
      .lnk_wr_crc       (16'd0),
      .spl_valid        (spl_valid),
      .spl_ready        (spl_ready),
      .spl_voq          (end_voq_reg),
      .spl_head         (spl_head),
      .spl_tail         (spl_tail),
      .spl_cells        (spl_cells),
      .drop_valid       (drop_valid),
      .drop_ready       (drop_ready),
      .drop_head        (spl_head),
      .drop_tail        (spl_tail),
      .drop_cells       (spl_cells),
      .held_valid       (1'b0),
      .held_voq         ({VOQ_W{1'b0}}),
      .held_cells       (8'd0),
      .pkt_valid        (pkt_valid),
      .pkt_voq          (pkt_voq),
      .pkt_first        (pkt_first),
      .pkt_cells        (pkt_cells),
      .cur_req_valid    (1'b0),
      .cur_req_ready    (cur_req_ready),
      .cur_req_write    (1'b0),
      .cur_req_slot     ({SW{1'b0}}),
      .cur_req_next     ({SW{1'b0}}),
      .cur_rsp_valid    (cur_rsp_valid),
      .cur_rsp_cells    (cur_rsp_cells),
      .cur_rsp_next     (cur_rsp_next),
      .deq_valid        (deq_valid),
      .deq_voq          (want_deq_voq),
      .deq_cnt_valid    (deq_cnt_valid),
      .deq_cnt_voq      (deq_cnt_voq),
      .deq_cnt_more     (deq_cnt_more),
      .deq_real         (deq_real),
      .deq_last         (deq_last_cell),
      .deq_rsp_valid    (deq_rsp_valid),
      .deq_rsp_slot     (deq_rsp_slot),
      .deq_rsp_pos      (deq_rsp_pos),
      .deq_rsp_bcnt     (deq_rsp_bcnt),
      .deq_rsp_crc      (deq_rsp_crc),
      .deq_rsp_uncorr   (deq_rsp_uncorr),
      .ne_valid         (ne_valid),
      .ne_voq           (ne_voq),
      .flush_valid      (flush_valid),
      .flush_ready      (flush_ready),
      .flush_voq        (flush_voq),
      .flush_done_valid (flush_done_valid),
      .flush_done_voq   (flush_done_voq),
      .flush_done_cells (flush_done_cells),
      .rel_valid        (rel_valid),
      .rel_ready        (rel_ready),
      .rel_slot         (rel_slot),
      .rel_ctrl         (rel_ctrl),
      .cpool_valid      (cpool_valid),
      .cpool_slot       (cpool_slot),
      .cpool_pop        (cpool_pop),
      .ind_req_valid    (1'b0),
      .ind_req_ready    (ind_req_ready),
      .ind_req_write    (1'b0),
      .ind_req_voq      ({VOQ_W{1'b0}}),
      .ind_req_wdata    (16'd0),
      .ind_rsp_valid    (ind_rsp_valid),
      .ind_rsp_threshold(ind_rsp_threshold),
      .ind_rsp_occupancy(ind_rsp_occupancy),
      .free_count       (free_count),
      .ecc_corr         (ecc_corr),
      .ecc_uncorr       (ecc_uncorr),
      .ecc_repair       (ecc_repair)
  );

  // ----------------------------------------------------------------------------
  // Shadow ownership
  // ----------------------------------------------------------------------------
  // Every slot has one owner. Each VOQ keeps its slots in list order.
  reg  [    2:0] owner_reg                         [0:IBUF_CELLS-1];
  reg  [SIW-1:0] queue_reg                         [      0:VOQS-1] [0:DATA_SLOTS-1];
  reg  [ QW-1:0] queue_head_reg                    [      0:VOQS-1];
  reg  [   QW:0] queue_count_reg                   [      0:VOQS-1];
  reg            last_cell_reg                     [0:IBUF_CELLS-1];
  reg  [ VOQS-1:0] mid_reg;
  reg  [ VOQS-1:0] pend_reg;

  // Slots in the free FIFO, its RAM, read in flight or prefetched
  reg  [IBUF_CELLS-1:0] listed_reg;
  wire                  list_push = u_dut.u_free.push_go;
  wire [       SIW-1:0] list_push_slot = u_dut.u_free.push_slot;

  // ----------------------------------------------------------------------------
  // Segmenter: packets of one or two cells, spliced or dropped
  // ----------------------------------------------------------------------------
  // One slot is taken per cycle. Its link entry is offered in the next cycle
  // and names the slot behind it in the free FIFO when the packet goes on.
  // The finished packet waits in the end register for its splice or drop.
  wire [SIW-1:0] free_index = free_slot[SIW-1:0];
  wire [SIW-1:0] free_second_index = free_second_slot[SIW-1:0];
  wire [SIW-1:0] cpool_index = cpool_slot[SIW-1:0];

  wire end_taken = (spl_valid && spl_ready) || (drop_valid && drop_ready);
  wire end_room = !end_valid_reg || end_taken;
  wire entry_room = !entry_valid_reg || lnk_wr_ready;
  wire cell_last = open_reg || !want_two_cells;
  assign free_pop = want_pop && init_done && free_valid && entry_room &&
                    (cell_last ? end_room : free_second_valid);

  assign lnk_wr_valid = entry_valid_reg;
  assign lnk_wr_slot = {{(SW - SIW) {1'b0}}, entry_slot_reg};
  assign lnk_wr_next = {{(SW - SIW) {1'b0}}, entry_next_reg};
  assign lnk_wr_pos = entry_pos_reg;
  assign spl_valid = end_valid_reg && !end_drop_reg;
  assign drop_valid = end_valid_reg && end_drop_reg;
  assign spl_head = {{(SW - SIW) {1'b0}}, end_head_reg};
  assign spl_tail = {{(SW - SIW) {1'b0}}, end_tail_reg};
  assign spl_cells = end_two_reg ? 8'd2 : 8'd1;

  always @(posedge clk) begin
    if (!rst_n) begin
      open_reg        <= 1'b0;
      entry_valid_reg <= 1'b0;
      end_valid_reg   <= 1'b0;
    end else begin
      if (free_pop) begin
        open_reg <= !cell_last;
      end

      if (free_pop) begin
        entry_valid_reg <= 1'b1;
      end else if (lnk_wr_ready) begin
        entry_valid_reg <= 1'b0;
      end

      if (free_pop && cell_last) begin
        end_valid_reg <= 1'b1;
      end else if (end_taken) begin
        end_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (free_pop) begin
      entry_slot_reg <= free_index;
      entry_next_reg <= cell_last ? {SIW{1'b0}} : free_second_index;
      entry_pos_reg  <= {cell_last, !open_reg};
    end

    if (free_pop && !open_reg) begin
      open_head_reg <= free_index;
      open_drop_reg <= want_drop;
      open_voq_reg  <= want_voq;
    end

    if (free_pop && cell_last) begin
      end_head_reg <= open_reg ? open_head_reg : free_index;
      end_tail_reg <= free_index;
      end_two_reg  <= open_reg;
      end_drop_reg <= open_reg ? open_drop_reg : want_drop;
      end_voq_reg  <= open_reg ? open_voq_reg : want_voq;
    end
  end

  // ----------------------------------------------------------------------------
  // Scheduler, flush, link transmitters and peer controller
  // ----------------------------------------------------------------------------
  // The scheduler never picks one VOQ in two consecutive cycles
  assign deq_valid   = want_deq && init_done && !(deq_last_reg && (deq_last_voq_reg == want_deq_voq));
  assign flush_valid = flush_hold_reg || (want_flush && init_done);
  assign cpool_pop   = want_cpool_pop && cpool_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      adm_hold_reg     <= 1'b0;
      adm_voq_reg      <= {VOQ_W{1'b0}};
      flush_hold_reg   <= 1'b0;
      flush_voq_reg    <= {VOQ_W{1'b0}};
      deq_last_reg     <= 1'b0;
      deq_last_voq_reg <= {VOQ_W{1'b0}};
    end else begin
      adm_hold_reg     <= adm_valid && !adm_req_ready;
      adm_voq_reg      <= adm_voq;
      flush_hold_reg   <= flush_valid && !flush_ready;
      flush_voq_reg    <= flush_voq;
      deq_last_reg     <= deq_valid;
      deq_last_voq_reg <= want_deq_voq;
    end
  end

  // A link transmitter releases a slot it holds: a sent data slot or a
  // control slot taken from the pool
  reg [LINKS-1:0] rel_hold_reg;
  reg [  SIW-1:0] rel_hold_slot_reg[0:LINKS-1];

  genvar link;
  generate
    for (link = 0; link < LINKS; link = link + 1) begin : g_rel
      wire [SIW-1:0] offer = want_rel_slot[link*SIW+:SIW];
      wire [SIW-1:0] slot = rel_hold_reg[link] ? rel_hold_slot_reg[link] : offer;
      wire held = (offer < IBUF_CELLS) &&
                  ((owner_reg[offer] == OWN_SENT) || (owner_reg[offer] == OWN_CONTROL));
      // A slot already offered by another link is not offered again
      reg other;
      integer peer;
      always @(*) begin
        other = 1'b0;
        for (peer = 0; peer < LINKS; peer = peer + 1) begin
          if ((peer != link) && rel_hold_reg[peer] && (rel_hold_slot_reg[peer] == offer)) begin
            other = 1'b1;
          end
          if ((peer < link) && !rel_hold_reg[peer] && want_rel[peer] &&
              (want_rel_slot[peer*SIW+:SIW] == offer)) begin
            other = 1'b1;
          end
        end
      end
      assign rel_valid[link] = rel_hold_reg[link] || (want_rel[link] && init_done && held && !other);
      assign rel_slot[link*SW+:SW] = {{(SW - SIW) {1'b0}}, slot};
      assign rel_ctrl[link] = (slot < CTRL_SLOTS);

      always @(posedge clk) begin
        if (!rst_n) begin
          rel_hold_reg[link] <= 1'b0;
          rel_hold_slot_reg[link] <= {SIW{1'b0}};
        end else begin
          rel_hold_reg[link] <= rel_valid[link] && !rel_ready[link];
          rel_hold_slot_reg[link] <= slot;
        end
      end
    end
  endgenerate

  // ----------------------------------------------------------------------------
  // Operations entering the state pipeline, in the manager's own order
  // ----------------------------------------------------------------------------
  // Splices and flushes wait in the manager's request buffers, so they are
  // taken here when the manager issues them, with the buffered chain
  wire op_deq = deq_valid;
  wire op_spl = u_dut.s0_spl;
  wire op_flush = u_dut.s0_flush;
  wire [SIW-1:0] op_chain_first = u_dut.spl_q_head;
  wire [SIW-1:0] op_chain_last = u_dut.spl_q_tail;
  wire op_chain_two = (u_dut.spl_q_cells == 8'd2);
  wire [VOQ_W-1:0] op_voq = op_deq ? want_deq_voq : op_spl ? u_dut.spl_q_voq : u_dut.flush_voq_held;
  wire op_deq_real = op_deq && (queue_count_reg[op_voq] != 0);
  wire op_writes = op_deq_real || op_spl || op_flush;
  wire op_mid = mid_reg[op_voq];
  wire op_pend = pend_reg[op_voq];

  wire [QW:0] op_count = queue_count_reg[op_voq];
  wire [QW-1:0] op_head = queue_head_reg[op_voq];
  wire [SIW-1:0] op_head_slot = queue_reg[op_voq][op_head];
  wire [SIW-1:0] op_second_slot = queue_reg[op_voq][op_head+1'b1];
  wire [QW-1:0] op_last = op_head + op_count[QW-1:0] - 1'b1;

  // Expected state after the operation: count, head and tail. A flush inside
  // a packet is held until a dequeue sends the packet's last cell, and that
  // dequeue removes the rest of the list.
  reg [QW:0] after_count;
  reg [SIW-1:0] after_head;
  reg [SIW-1:0] after_tail;
  reg after_more;
  reg op_ends;
  reg op_remove;

  always @(*) begin
    after_count = op_count;
    after_head  = op_head_slot;
    after_tail  = queue_reg[op_voq][op_last];
    after_more  = 1'b0;
    op_ends     = last_cell_reg[op_head_slot] || (op_count == 1);
    op_remove   = 1'b0;
    if (op_deq) begin
      if (op_count != 0) begin
        after_count = op_count - 1'b1;
        after_head  = op_second_slot;
        after_more  = (op_count != 1) && !op_pend;
        if (op_pend && op_ends) begin
          after_count = {(QW + 1) {1'b0}};
          op_remove   = 1'b1;
        end
      end
    end else if (op_spl) begin
      after_count = op_count + (op_chain_two ? 2'd2 : 2'd1);
      after_tail  = op_chain_last;
      if (op_count == 0) begin
        after_head = op_chain_first;
      end
    end else if (op_flush) begin
      if (!op_mid || (op_count == 0)) begin
        after_count = {(QW + 1) {1'b0}};
        op_remove   = 1'b1;
      end
    end
  end

  // Followed to the state write three cycles later and to the dequeue
  // response four cycles later
  reg [3:0] follow_valid_reg;
  reg [3:0] follow_real_reg;
  reg [3:0] follow_more_reg;
  reg [VOQ_W-1:0] follow_voq_reg[0:3];
  reg [QW:0] follow_count_reg[0:3];
  reg [SIW-1:0] follow_head_reg[0:3];
  reg [SIW-1:0] follow_tail_reg[0:3];
  reg [SIW-1:0] follow_slot_reg[0:3];

  integer stage;
  always @(posedge clk) begin
    if (!rst_n) begin
      follow_valid_reg <= 4'd0;
      follow_real_reg  <= 4'd0;
      follow_more_reg  <= 4'd0;
    end else begin
      follow_valid_reg <= {follow_valid_reg[2:0], op_writes};
      follow_real_reg  <= {follow_real_reg[2:0], op_deq_real};
      follow_more_reg  <= {follow_more_reg[2:0], after_more};
    end
    follow_voq_reg[0]   <= op_voq;
    follow_count_reg[0] <= after_count;
    follow_head_reg[0]  <= after_head;
    follow_tail_reg[0]  <= after_tail;
    follow_slot_reg[0]  <= op_head_slot;
    for (stage = 1; stage < 4; stage = stage + 1) begin
      follow_voq_reg[stage]   <= follow_voq_reg[stage-1];
      follow_count_reg[stage] <= follow_count_reg[stage-1];
      follow_head_reg[stage]  <= follow_head_reg[stage-1];
      follow_tail_reg[stage]  <= follow_tail_reg[stage-1];
      follow_slot_reg[stage]  <= follow_slot_reg[stage-1];
    end
  end

  // ----------------------------------------------------------------------------
  // Shadow update
  // ----------------------------------------------------------------------------
  integer index;
  integer voq;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (index = 0; index < IBUF_CELLS; index = index + 1) begin
        owner_reg[index] <= (index < CTRL_SLOTS) ? OWN_POOL : OWN_FREE;
      end
      for (voq = 0; voq < VOQS; voq = voq + 1) begin
        queue_head_reg[voq]  <= {QW{1'b0}};
        queue_count_reg[voq] <= {(QW + 1) {1'b0}};
      end
      mid_reg  <= {VOQS{1'b0}};
      pend_reg <= {VOQS{1'b0}};
      for (index = 0; index < IBUF_CELLS; index = index + 1) begin
        listed_reg[index] <= (index >= CTRL_SLOTS);
      end
    end else begin
      if (list_push) begin
        listed_reg[list_push_slot] <= 1'b1;
      end
      if (free_pop) begin
        listed_reg[free_index] <= 1'b0;
      end
      if (lnk_wr_valid && lnk_wr_ready) begin
        last_cell_reg[lnk_wr_slot[SIW-1:0]] <= lnk_wr_pos[1];
      end
      if (free_pop) begin
        owner_reg[free_index] <= OWN_CHAIN;
      end
      if (cpool_pop) begin
        owner_reg[cpool_index] <= OWN_CONTROL;
      end
      for (index = 0; index < LINKS; index = index + 1) begin
        if (rel_valid[index] && rel_ready[index]) begin
          owner_reg[rel_slot[index*SW+:SIW]] <= rel_ctrl[index] ? OWN_POOL : OWN_FREE;
        end
      end
      if (drop_valid && drop_ready) begin
        owner_reg[end_head_reg] <= OWN_FREE;
        owner_reg[end_tail_reg] <= OWN_FREE;
      end
      if (op_spl) begin
        owner_reg[op_chain_first] <= OWN_QUEUED;
        queue_reg[op_voq][op_head+op_count[QW-1:0]] <= op_chain_first;
        if (op_chain_two) begin
          owner_reg[op_chain_last] <= OWN_QUEUED;
          queue_reg[op_voq][op_head+op_count[QW-1:0]+1'b1] <= op_chain_last;
        end
        queue_count_reg[op_voq] <= after_count;
        if (op_count == 0) begin
          mid_reg[op_voq] <= 1'b0;
        end
      end
      if (op_deq && (op_count != 0)) begin
        owner_reg[op_head_slot] <= OWN_SENT;
        queue_head_reg[op_voq]  <= op_head + 1'b1;
        queue_count_reg[op_voq] <= after_count;
        mid_reg[op_voq]         <= !op_ends;
        if (op_remove) begin
          for (index = 1; index < DATA_SLOTS; index = index + 1) begin
            if (index < op_count) begin
              owner_reg[queue_reg[op_voq][op_head+index[QW-1:0]]] <= OWN_FREE;
            end
          end
          mid_reg[op_voq]  <= 1'b0;
          pend_reg[op_voq] <= 1'b0;
        end
      end
      if (op_flush) begin
        if (op_remove) begin
          for (index = 0; index < DATA_SLOTS; index = index + 1) begin
            if (index < op_count) begin
              owner_reg[queue_reg[op_voq][op_head+index[QW-1:0]]] <= OWN_FREE;
            end
          end
        end else begin
          pend_reg[op_voq] <= 1'b1;
        end
        queue_count_reg[op_voq] <= after_count;
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Properties
  // ----------------------------------------------------------------------------
  // Free data slots come from the free FIFO, control slots from the pool
  wire prop_free_pop = !free_pop ||
                       (((free_slot >> SIW) == 0) && (free_index >= CTRL_SLOTS) &&
                        (free_index < IBUF_CELLS) && (owner_reg[free_index] == OWN_FREE));
  wire prop_pool_pop = !cpool_pop ||
                       (((cpool_slot >> SIW) == 0) && (cpool_index < CTRL_SLOTS) &&
                        (owner_reg[cpool_index] == OWN_POOL));

  // A dequeue returns the head of its VOQ, and only a non-empty VOQ
  // reports one
  wire prop_deq_head = !(deq_rsp_valid && follow_real_reg[3]) ||
                       (deq_rsp_slot == {{(SW - SIW) {1'b0}}, follow_slot_reg[3]});
  wire prop_deq_count = !deq_cnt_valid || (deq_cnt_more == follow_more_reg[1]);

  // Head, tail and count written back agree with the list
  wire st_write = u_dut.st_wr_req && init_done;
  wire [SIW-1:0] st_head = u_dut.st_wr_word[HEAD_LSB+:SIW];
  wire [SIW-1:0] st_tail = u_dut.st_wr_word[TAIL_LSB+:SIW];
  wire [CNT_W-1:0] st_count = u_dut.st_wr_word[CNT_LSB+:CNT_W];
  wire prop_state_write = (st_write == follow_valid_reg[2]) &&
                          (!st_write ||
                           ((u_dut.st_wr_addr == follow_voq_reg[2]) &&
                            (st_count == {{(CNT_W - QW - 1) {1'b0}}, follow_count_reg[2]}) &&
                            ((follow_count_reg[2] == 0) ||
                             ((st_head == follow_head_reg[2]) && (st_tail == follow_tail_reg[2])))));

  // The free count never counts a slot that is elsewhere
  reg [SUM_W-1:0] owned_free;
  reg [SUM_W-1:0] listed_free;
  always @(*) begin
    owned_free  = {SUM_W{1'b0}};
    listed_free = {SUM_W{1'b0}};
    for (index = 0; index < IBUF_CELLS; index = index + 1) begin
      if (owner_reg[index] == OWN_FREE) begin
        owned_free = owned_free + 1'b1;
      end
      if (listed_reg[index]) begin
        listed_free = listed_free + 1'b1;
      end
    end
  end
  wire [SUM_W-1:0] free_count_wide = {{(SUM_W - SIW - 1) {1'b0}}, free_count[SIW:0]};
  wire prop_free_count = free_count_wide <= owned_free;

  // A slot enters the free list only when free and not already listed, and
  // the list holds exactly the slots that entered it and were not popped
  wire prop_free_push = !list_push ||
                        ((list_push_slot < IBUF_CELLS) && (owner_reg[list_push_slot] == OWN_FREE) &&
                         !listed_reg[list_push_slot]);
  wire prop_free_listed = (free_count_wide == listed_free) &&
                          (!free_pop || listed_reg[free_index]);

  // With no release held, no walk running, no drop buffered and no
  // operation in the state pipeline, every free slot is in the free list
  wire quiet = (u_dut.u_free.hold_valid_reg == {LINKS{1'b0}}) &&
               !u_dut.u_link.u_drop_walk.active_reg && !u_dut.u_link.u_flush_walk.active_reg &&
               u_dut.drop_empty && !u_dut.s1_valid_reg && !u_dut.s2_valid_reg &&
               !u_dut.s3_valid_reg;
  wire prop_free_whole = !quiet || (free_count_wide == owned_free);

`ifdef FORMAL

  // ----------------------------------------------------------------------------
  // Formal environment and assertions
  // ----------------------------------------------------------------------------
  reg started_reg = 1'b0;

  always @(posedge clk) begin
    started_reg <= 1'b1;
  end

  always @(*) begin
    assume (rst_n == started_reg);
  end

  // Reach goals, each run as its own task that must fail
  reg emptied_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      emptied_reg <= 1'b0;
    end else if (init_done && (free_count == 0)) begin
      emptied_reg <= 1'b1;
    end
  end

  wire [8:0] goal = {
    u_dut.deq_remove,
    emptied_reg && free_pop,
    emptied_reg && list_push && (u_dut.u_free.push_grant_idx == LINKS + 1),
    emptied_reg && list_push,
    list_push,
    free_count == 0,
    rel_valid[0] && rel_ready[0] && !rel_ctrl[0],
    flush_done_valid && (flush_done_cells != 0),
    deq_rsp_valid && follow_real_reg[3]
  };

`ifdef FV_REACH

  always @(*) begin
    if (rst_n && init_done) begin
      assert (!goal[`FV_REACH]);
    end
  end

`else

  // A bounded run stops at the first failing step, so the properties may be
  // taken as given in every step before it. This keeps the deeper steps
  // tractable for the solver.
  wire props_ok = prop_free_pop && prop_pool_pop && prop_deq_head && prop_deq_count &&
                  prop_state_write && prop_free_count && prop_free_push &&
                  prop_free_listed && prop_free_whole;
  reg  held_reg = 1'b1;

  always @(posedge clk) begin
    held_reg <= held_reg && (!rst_n || !init_done || props_ok);
  end

  always @(*) begin
    assume (held_reg);
  end

  // The assertions are not clocked. A clocked assertion is checked one step
  // late, where the assumption above already covers its step and hides
  // every failure.
  always @(*) begin
    if (rst_n && init_done) begin
      assert (prop_free_pop);
      assert (prop_pool_pop);
      assert (prop_deq_head);
      assert (prop_deq_count);
      assert (prop_state_write);
      assert (prop_free_count);
      assert (prop_free_push);
      assert (prop_free_listed);
      assert (prop_free_whole);
    end
  end

`endif

`else

  // ----------------------------------------------------------------------------
  // Concurrent assertions for simulation
  // ----------------------------------------------------------------------------
  free_pop_owned :
  assert property (@(posedge clk) disable iff (!rst_n || !init_done) prop_free_pop)
  else $error("gsf_voq_mgr_fv: free FIFO gave a slot that is not free");

  pool_pop_owned :
  assert property (@(posedge clk) disable iff (!rst_n || !init_done) prop_pool_pop)
  else $error("gsf_voq_mgr_fv: control pool gave a slot that is not in it");

  deq_head :
  assert property (@(posedge clk) disable iff (!rst_n || !init_done) prop_deq_head)
  else $error("gsf_voq_mgr_fv: dequeue returned a slot not at the head");

  deq_count :
  assert property (@(posedge clk) disable iff (!rst_n || !init_done) prop_deq_count)
  else $error("gsf_voq_mgr_fv: dequeue reported the wrong remainder");

  state_write :
  assert property (@(posedge clk) disable iff (!rst_n || !init_done) prop_state_write)
  else $error("gsf_voq_mgr_fv: head, tail or count written back wrong");

  free_count_owned :
  assert property (@(posedge clk) disable iff (!rst_n || !init_done) prop_free_count)
  else $error("gsf_voq_mgr_fv: free count above the free slots");

  free_push_owned :
  assert property (@(posedge clk) disable iff (!rst_n || !init_done) prop_free_push)
  else $error("gsf_voq_mgr_fv: slot returned to the free list twice or while in use");

  free_listed :
  assert property (@(posedge clk) disable iff (!rst_n || !init_done) prop_free_listed)
  else $error("gsf_voq_mgr_fv: free list count differs from the slots returned to it");

  free_whole :
  assert property (@(posedge clk) disable iff (!rst_n || !init_done) prop_free_whole)
  else $error("gsf_voq_mgr_fv: free slot missing from an idle free list");

`endif

endmodule
