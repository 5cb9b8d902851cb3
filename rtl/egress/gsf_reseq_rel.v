// ============================================================================
// gsf_reseq_rel.v
// Resequencer window banks and release runs
// ============================================================================
`include "gsf_defs.vh"

module gsf_reseq_rel #(
    parameter NODES        = 16,
    parameter CLASSES      = 4,
    parameter FLOW_W       = $clog2(NODES * CLASSES),
    parameter LEN_W        = 10,
    parameter WINDOW_CLEAR = 1
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              scrub_en,
    output wire              init_done,
    output wire [FLOW_W-1:0] init_flow,

    // Runs from the update stage {lossy, length, first sequence, flow}
    input wire                              run_push,
    input wire [FLOW_W+`GSF_FSEQ_W+LEN_W:0] run_push_data,
    input wire                              run_repair,
    input wire                              mask_load,
    input wire [           `GSF_WINDOW-1:0] mask_data,

    // Release still owed to a flow
    input  wire [FLOW_W-1:0] probe_flow,
    output wire              probe_queued,

    // Oldest sequence owed to the flow of an arrival
    input  wire                   start_read,
    input  wire [     FLOW_W-1:0] start_flow,
    input  wire                   owed_check,
    input  wire [     FLOW_W-1:0] owed_flow,
    input  wire [`GSF_FSEQ_W-1:0] owed_seq,
    output wire                   owed_hit,
    output wire                   owed_far,

    // Flow to queue again after a lost queue word or run end
    output wire              repair_soon,
    output wire              repair_valid,
    input  wire              repair_taken,
    output wire [FLOW_W-1:0] repair_flow,

    // Window writes from the update stage
    input wire                                          win_we,
    input wire [                            FLOW_W-1:0] win_flow,
    input wire [               $clog2(`GSF_WINDOW)-1:0] win_index,
    input wire [`GSF_SLOT_W+`GSF_POS_W+`GSF_BCNT_W-1:0] win_ent,
    input wire                                          hold_lost,

    // In-order release
    output wire                    m_rel_valid,
    input  wire                    m_rel_ready,
    output wire [`GSF_RDESC_W-1:0] m_rel_desc,

    // Cells leaving the window
    output wire              leave_valid,
    output wire [FLOW_W-1:0] leave_flow,
    input  wire              leave_ready,
    output wire              declared,
    output wire              lossy_done,

    // Errors
    output wire ecc_corr,
    output wire ecc_uncorr,
    output wire ecc_repair
);

  localparam FLOWS = NODES * CLASSES;
  localparam NODE_IW = $clog2(NODES);
  localparam CLASS_IW = $clog2(CLASSES);
  localparam SEQ_W = `GSF_FSEQ_W;
  localparam SW = `GSF_SLOT_W;
  localparam RDW = `GSF_RDESC_W;

  // Banks picked by the low sequence bits. The large build takes eight so
  // that clearing them fits the initialization time.
  localparam WIN_W = 6;
  localparam BANK_W = (FLOWS > 64) ? 3 : 2;
  localparam BANKS = 1 << BANK_W;
  localparam ROW_W = WIN_W - BANK_W;
  localparam BANK_DEPTH = FLOWS << ROW_W;
  localparam ENT_W = SW + `GSF_POS_W + `GSF_BCNT_W;

  // Ready queue entry {start, flow} and staged run {end, start, flow}
  localparam RUN_W = FLOW_W + SEQ_W + LEN_W + 1;
  localparam READY_W = FLOW_W + SEQ_W;
  localparam STAGED_W = FLOW_W + 2 * SEQ_W;
  localparam STAGE_DEPTH = 3;
  localparam STAGE_CW = $clog2(STAGE_DEPTH + 1);
  localparam QUEUE_W = STAGE_DEPTH * STAGED_W;
  localparam CLAIM_W = STAGE_CW + 1;
  localparam OUT_DEPTH = 4;
  localparam OUT_CW = $clog2(OUT_DEPTH + 1);

  localparam [SEQ_W-1:0] SEQ_ONE = 1;
  localparam [SEQ_W-1:0] WINDOW_SPAN = `GSF_WINDOW;
  localparam [LEN_W-1:0] LEN_ONE = 1;
  localparam [CLAIM_W-1:0] STAGE_LIMIT = STAGE_DEPTH;
  localparam INIT_W = FLOW_W + ROW_W;
  localparam [INIT_W-1:0] INIT_LAST = (WINDOW_CLEAR != 0) ? BANK_DEPTH - 1 : FLOWS - 1;

  // Lowest set bit. The increment maps to a log-depth carry tree.
  function [FLOWS-1:0] lowest_set;
    input [FLOWS-1:0] bits;
    begin
      lowest_set = bits & (~bits + 1'b1);
    end
  endfunction

  // Flows whose index has the given bit set
  function [FLOWS-1:0] index_mask;
    input integer index_bit;
    integer index;
    begin
      for (index = 0; index < FLOWS; index = index + 1) begin
        index_mask[index] = ((index >> index_bit) & 1) != 0;
      end
    end
  endfunction

  // A sequence 64 or more past a start, so its window entry may still be owed
  function far_from;
    input [SEQ_W-1:0] seq;
    input [SEQ_W-1:0] start;
    begin
      far_from = (seq - start) >= WINDOW_SPAN;
    end
  endfunction

  // ----------------------------------------------------------------------------
  // Initialization
  // ----------------------------------------------------------------------------
  // Every word of every RAM here is written with consistent ECC. The
  // flow-indexed RAMs take each word again on every pass of the low bits,
  // which does no harm.
  // init_done_reg leaves the unit and init_busy_reg steers the RAMs here,
  // so each carries about half the load. The keep attribute stops synthesis
  // from merging the two.
  reg  [INIT_W-1:0] init_index_reg;
  reg               init_done_reg;
  reg               init_busy_reg;
  wire              init_busy = init_busy_reg;
  wire              scrub_on = scrub_en && !init_busy_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      init_index_reg <= {INIT_W{1'b0}};
      init_done_reg  <= 1'b0;
    end else if (!init_done_reg) begin
      init_index_reg <= init_index_reg + 1'b1;
      init_done_reg  <= (init_index_reg == INIT_LAST);
    end
  end

  (* keep *)
  always @(posedge clk) begin
    if (!rst_n) begin
      init_busy_reg <= 1'b1;
    end else if (init_busy_reg) begin
      init_busy_reg <= (init_index_reg != INIT_LAST);
    end
  end

  assign init_done = init_done_reg;
  assign init_flow = init_index_reg[FLOW_W-1:0];

  // ----------------------------------------------------------------------------
  // Run fields
  // ----------------------------------------------------------------------------
  wire [FLOW_W-1:0] push_flow = run_push_data[FLOW_W-1:0];
  wire [ SEQ_W-1:0] push_first = run_push_data[FLOW_W+:SEQ_W];
  wire [ LEN_W-1:0] push_len = run_push_data[FLOW_W+SEQ_W+:LEN_W];
  wire              push_lossy = run_push_data[RUN_W-1];
  wire [ SEQ_W-1:0] push_end = push_first + {{(SEQ_W - LEN_W) {1'b0}}, push_len};

  // ----------------------------------------------------------------------------
  // Queued flags
  // ----------------------------------------------------------------------------
  // A flow sits in the ready queue at most once. A run for a queued flow
  // only moves the flow's end, so the queue never needs more than one entry
  // per flow and an arrival never waits for room in it. A flow whose entry
  // or end was lost is marked again until a repair run queues it.
  reg  [ FLOWS-1:0] queued_reg;
  reg               pick_valid_reg;
  wire [FLOW_W-1:0] pick_flow;
  reg               load_valid_reg;
  reg  [FLOW_W-1:0] load_flow_reg;
  reg  [FLOW_W-1:0] repair_flow_reg;
  reg  [ SEQ_W-1:0] repair_start_reg;
  wire              load_lost;
  wire              repair_drop;
  wire              push_queued = queued_reg[push_flow];
  wire              enqueue = run_push && (!push_queued || run_repair);
  wire [ SEQ_W-1:0] enqueue_start = run_repair ? repair_start_reg : push_first;

  always @(posedge clk) begin
    if (!rst_n) begin
      queued_reg <= {FLOWS{1'b0}};
    end else begin
      if (enqueue) begin
        queued_reg[push_flow] <= 1'b1;
      end
      if (pick_valid_reg) begin
        queued_reg[pick_flow] <= 1'b0;
      end
      if (load_lost) begin
        queued_reg[load_flow_reg] <= 1'b1;
      end
      if (repair_drop) begin
        queued_reg[repair_flow_reg] <= 1'b0;
      end
    end
  end

  assign probe_queued = queued_reg[probe_flow];

  // ----------------------------------------------------------------------------
  // Ready queue, run starts and run ends
  // ----------------------------------------------------------------------------
  reg  [ FLOW_W-1:0] ready_wr_reg;
  reg  [ FLOW_W-1:0] ready_rd_reg;
  reg  [   FLOW_W:0] ready_count_reg;
  reg                repair_read_reg;
  wire               ready_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  wire               ready_rvalid;
  wire               ready_rd_corr;
  wire               end_rvalid;
  wire               end_rd_corr;
  wire               start_rd_corr;
  /* verilator lint_on UNUSEDSIGNAL */
  wire               ready_rd_uncorr;
  wire               end_rd_uncorr;
  wire               start_rvalid;
  wire               start_rd_uncorr;
  wire [READY_W-1:0] ready_rdata;
  wire [  SEQ_W-1:0] end_rdata;
  wire [  SEQ_W-1:0] start_rdata;
  wire               ready_err_corr;
  wire               ready_err_uncorr;
  wire               ready_err_repair;
  wire               end_err_corr;
  wire               end_err_uncorr;
  wire               end_err_repair;
  wire               start_err_corr;
  wire               start_err_uncorr;
  wire               start_err_repair;

  gsf_ram_mirror_2p #(
      .DEPTH (FLOWS),
      .DATA_W(READY_W)
  ) u_ready_ram (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd_req       (ready_pop),
      .rd_addr      (ready_rd_reg),
      .rvalid       (ready_rvalid),
      .rdata        (ready_rdata),
      .rd_err_corr  (ready_rd_corr),
      .rd_err_uncorr(ready_rd_uncorr),
      .wr_req       (init_busy || enqueue),
      .wr_addr      (init_busy ? init_flow : ready_wr_reg),
      .wr_data      (init_busy ? {READY_W{1'b0}} : {enqueue_start, push_flow}),
      .scrub_en     (scrub_on),
      .err_corr     (ready_err_corr),
      .err_uncorr   (ready_err_uncorr),
      .err_repair   (ready_err_repair)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      ready_wr_reg    <= {FLOW_W{1'b0}};
      ready_rd_reg    <= {FLOW_W{1'b0}};
      ready_count_reg <= {(FLOW_W + 1) {1'b0}};
    end else begin
      if (enqueue) begin
        ready_wr_reg <= ready_wr_reg + 1'b1;
      end
      if (ready_pop) begin
        ready_rd_reg <= ready_rd_reg + 1'b1;
      end
      if (enqueue && !ready_pop) begin
        ready_count_reg <= ready_count_reg + 1'b1;
      end else if (ready_pop && !enqueue) begin
        ready_count_reg <= ready_count_reg - 1'b1;
      end
    end
  end

  // The start of every entry is also kept by flow, to queue the flow again
  // when its entry is lost and to measure arrivals from it. A repair run
  // queues the start it read from here, so it leaves the word as it is and
  // never meets an arrival's read of the same word.
  gsf_ram_mirror_2p #(
      .DEPTH (FLOWS),
      .DATA_W(SEQ_W)
  ) u_start_ram (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd_req       (repair_read_reg || start_read),
      .rd_addr      (repair_read_reg ? repair_flow_reg : start_flow),
      .rvalid       (start_rvalid),
      .rdata        (start_rdata),
      .rd_err_corr  (start_rd_corr),
      .rd_err_uncorr(start_rd_uncorr),
      .wr_req       (init_busy || (enqueue && !run_repair)),
      .wr_addr      (init_busy ? init_flow : push_flow),
      .wr_data      (init_busy ? {SEQ_W{1'b0}} : push_first),
      .scrub_en     (scrub_on),
      .err_corr     (start_err_corr),
      .err_uncorr   (start_err_uncorr),
      .err_repair   (start_err_repair)
  );

  // Every run writes its flow's end, whether it queued the flow or not
  gsf_ram_mirror_2p #(
      .DEPTH (FLOWS),
      .DATA_W(SEQ_W)
  ) u_end_ram (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd_req       (pick_valid_reg),
      .rd_addr      (pick_flow),
      .rvalid       (end_rvalid),
      .rdata        (end_rdata),
      .rd_err_corr  (end_rd_corr),
      .rd_err_uncorr(end_rd_uncorr),
      .wr_req       (init_busy || run_push),
      .wr_addr      (init_busy ? init_flow : push_flow),
      .wr_data      (init_busy ? {SEQ_W{1'b0}} : push_end),
      .scrub_en     (scrub_on),
      .err_corr     (end_err_corr),
      .err_uncorr   (end_err_uncorr),
      .err_repair   (end_err_repair)
  );

  // ----------------------------------------------------------------------------
  // Pick and load
  // ----------------------------------------------------------------------------
  // The queue word is registered before it addresses the end RAM. The pick
  // clears the flow's flag and reads its end. A run pushed for the flow in
  // that cycle meets the read, so its end is forwarded. Later runs queue the
  // flow again with their own start.
  //
  // A queue word or end that fails in both copies is never used, because a
  // wrong flow or end would release cells of another flow or window entries
  // already freed. A lost end is known when a run of the flow is pushed in
  // the load cycle, as that run starts where the lost one ends. Otherwise
  // the flow is marked again, so that later runs merge rather than overtake
  // it, and is queued again by a repair run.
  reg [ SEQ_W-1:0] load_start_reg;
  reg              load_hit_reg;
  reg [ SEQ_W-1:0] load_hit_end_reg;
  reg              fetch_valid_reg;
  reg [FLOW_W-1:0] pick_flow_reg;
  reg [ SEQ_W-1:0] pick_start_reg;

  assign pick_flow = pick_flow_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      fetch_valid_reg <= 1'b0;
      pick_valid_reg  <= 1'b0;
      load_valid_reg  <= 1'b0;
    end else begin
      fetch_valid_reg <= ready_pop;
      pick_valid_reg  <= fetch_valid_reg && !ready_rd_uncorr;
      load_valid_reg  <= pick_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (fetch_valid_reg) begin
      pick_flow_reg  <= ready_rdata[FLOW_W-1:0];
      pick_start_reg <= ready_rdata[FLOW_W+:SEQ_W];
    end
    if (pick_valid_reg) begin
      load_flow_reg    <= pick_flow_reg;
      load_start_reg   <= pick_start_reg;
      load_hit_reg     <= run_push && (push_flow == pick_flow_reg);
      load_hit_end_reg <= push_end;
    end
  end

  wire load_push_hit = run_push && (push_flow == load_flow_reg);
  wire load_bad = end_rd_uncorr && !load_hit_reg;
  wire load_keep = load_valid_reg && !(load_bad && !load_push_hit);
  wire [SEQ_W-1:0] load_end = load_hit_reg ? load_hit_end_reg : load_bad ? push_first : end_rdata;
  wire [STAGED_W-1:0] load_run = {load_end, load_start_reg, load_flow_reg};

  assign load_lost = load_valid_reg && load_bad && !load_push_hit;

  // ----------------------------------------------------------------------------
  // Repair of lost entries
  // ----------------------------------------------------------------------------
  // A queue word that fails in both copies leaves its flow marked as queued
  // with no entry. Every flow then marked becomes a candidate, and a
  // candidate that is loaded had an entry after all. Once every entry queued
  // before the error has been loaded, the candidates left are the flows that
  // lost theirs. A lost run end that no run of its flow revealed makes the
  // flow a candidate at once. Each candidate in turn has its start read and
  // is passed to the update pipeline, whose repair run queues it again up to
  // its next expected sequence.
  reg  [ FLOWS-1:0] orphan_reg;
  reg  [  FLOW_W:0] older_reg;
  reg  [       2:0] older_tail_reg;
  reg               repair_busy_reg;
  reg               repair_valid_reg;
  reg  [ FLOWS-1:0] orphan_next;
  wire [FLOW_W-1:0] orphan_index;

  wire              ready_bad = fetch_valid_reg && ready_rd_uncorr;
  wire              older_pop = ready_pop && (older_reg != {(FLOW_W + 1) {1'b0}});
  wire              settled = (older_reg == {(FLOW_W + 1) {1'b0}}) && (older_tail_reg == 3'd0);
  wire [ FLOWS-1:0] orphan_first = lowest_set(orphan_reg);
  wire              repair_pick = settled && !repair_busy_reg && (orphan_reg != {FLOWS{1'b0}});
  wire              repair_push = run_push && run_repair;
  wire              repair_data = start_rvalid && !owed_check;
  wire              start_good = repair_data && !start_rd_uncorr;

  // A start lost as well leaves nothing to release from, so the flow is
  // let go and its owed cells stay in the window
  assign repair_drop = repair_data && start_rd_uncorr;

  genvar index_bit;
  generate
    for (index_bit = 0; index_bit < FLOW_W; index_bit = index_bit + 1) begin : g_orphan_index
      assign orphan_index[index_bit] = |(orphan_first & index_mask(index_bit));
    end
  endgenerate

  always @(*) begin
    orphan_next = orphan_reg;
    if (ready_bad) begin
      orphan_next = orphan_next | queued_reg;
    end
    if (load_valid_reg) begin
      orphan_next[load_flow_reg] = load_lost;
    end
    if (repair_pick) begin
      orphan_next = orphan_next & ~orphan_first;
    end
    if (repair_push) begin
      orphan_next[push_flow] = 1'b0;
    end
    if (repair_drop) begin
      orphan_next[repair_flow_reg] = 1'b0;
    end
  end

  // Entries older than the last lost queue word, counted until loaded
  always @(posedge clk) begin
    if (!rst_n) begin
      orphan_reg     <= {FLOWS{1'b0}};
      older_reg      <= {(FLOW_W + 1) {1'b0}};
      older_tail_reg <= 3'd0;
    end else begin
      orphan_reg <= orphan_next;
      if (ready_bad) begin
        older_reg      <= ready_count_reg - {{FLOW_W{1'b0}}, ready_pop};
        older_tail_reg <= 3'b111;
      end else begin
        if (older_pop) begin
          older_reg <= older_reg - 1'b1;
        end
        older_tail_reg <= {older_tail_reg[1:0], older_pop};
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      repair_busy_reg  <= 1'b0;
      repair_read_reg  <= 1'b0;
      repair_valid_reg <= 1'b0;
    end else begin
      repair_read_reg <= repair_pick;
      if (repair_pick) begin
        repair_busy_reg <= 1'b1;
      end else if (repair_push || repair_drop) begin
        repair_busy_reg <= 1'b0;
      end
      if (start_good) begin
        repair_valid_reg <= 1'b1;
      end else if (repair_taken) begin
        repair_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (repair_pick) begin
      repair_flow_reg <= orphan_index;
    end
    if (start_good) begin
      repair_start_reg <= start_rdata;
    end
  end

  // The start RAM read of a repair takes the arrivals' port in the cycle
  // after its pick, so no link is given that cycle
  assign repair_soon  = repair_pick;
  assign repair_valid = repair_valid_reg;
  assign repair_flow  = repair_flow_reg;

  // ----------------------------------------------------------------------------
  // Staged runs
  // ----------------------------------------------------------------------------
  reg                 run_valid_reg;
  reg  [  FLOW_W-1:0] run_flow_reg;
  reg  [   SEQ_W-1:0] run_seq_reg;
  reg  [   SEQ_W-1:0] run_end_reg;
  wire                run_last;
  wire                stage_empty;
  wire [STAGED_W-1:0] stage_head;
  wire [STAGE_CW-1:0] stage_count;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                stage_full;
  wire                out_full;
  /* verilator lint_on UNUSEDSIGNAL */

  wire                run_take = (!run_valid_reg || run_last) && (!stage_empty || load_keep);
  wire                stage_pop = run_take && !stage_empty;
  wire                stage_push = load_keep && !(run_take && stage_empty);

  // Staged runs move down one entry on a pop, so entry 0 is the oldest
  reg  [STAGE_CW-1:0] stage_count_reg;
  wire [STAGE_CW-1:0] stage_fill = stage_count_reg - {{(STAGE_CW - 1) {1'b0}}, stage_pop};
  wire [ QUEUE_W-1:0] stage_data;

  always @(posedge clk) begin
    if (!rst_n) begin
      stage_count_reg <= {STAGE_CW{1'b0}};
    end else if (stage_push && !stage_pop) begin
      stage_count_reg <= stage_count_reg + 1'b1;
    end else if (stage_pop && !stage_push) begin
      stage_count_reg <= stage_count_reg - 1'b1;
    end
  end

  genvar entry;
  generate
    for (entry = 0; entry < STAGE_DEPTH; entry = entry + 1) begin : g_stage
      localparam [STAGE_CW-1:0] PLACE = entry;
      reg  [STAGED_W-1:0] run_reg;
      wire [STAGED_W-1:0] above;

      if (entry + 1 < STAGE_DEPTH) begin : g_above
        assign above = stage_data[(entry+1)*STAGED_W+:STAGED_W];
      end else begin : g_top
        assign above = run_reg;
      end

      always @(posedge clk) begin
        if (stage_push && (stage_fill == PLACE)) begin
          run_reg <= load_run;
        end else if (stage_pop) begin
          run_reg <= above;
        end
      end

      assign stage_data[entry*STAGED_W+:STAGED_W] = run_reg;
    end
  endgenerate

  assign stage_empty = (stage_count_reg == {STAGE_CW{1'b0}});
  assign stage_full  = (stage_count_reg == STAGE_LIMIT[STAGE_CW-1:0]);
  assign stage_count = stage_count_reg;
  assign stage_head  = stage_data[STAGED_W-1:0];

  // Runs between the ready queue and the stage FIFO are counted so that the
  // RAM reads, which can't wait, always find a place. A run taken in this
  // cycle is still counted, because crediting it would carry the end RAM's
  // read and decode into the ready RAM's read enable. The extra stage entry
  // keeps three pops in four cycles.
  wire [CLAIM_W-1:0] stage_claim = {{(CLAIM_W - 1) {1'b0}}, fetch_valid_reg} +
      {{(CLAIM_W - 1) {1'b0}}, pick_valid_reg} + {{(CLAIM_W - 1) {1'b0}}, load_valid_reg} +
      {1'b0, stage_count};
  assign ready_pop = (ready_count_reg != {(FLOW_W + 1) {1'b0}}) && (stage_claim < STAGE_LIMIT);

  wire [   STAGED_W-1:0] take_run = stage_empty ? load_run : stage_head;

  // ----------------------------------------------------------------------------
  // Oldest owed sequence
  // ----------------------------------------------------------------------------
  // Runs of one flow are released in the order they were pushed, so the
  // oldest sequence still owed to it is the cursor of the run being read,
  // else the start of its first staged run, the loaded run or the queue
  // word. The queue word's start was read from the start RAM with the
  // arrival's issue, and a queue word stays marked until its pick, so no
  // entry on its way is missed. A start that fails in both copies counts
  // as far.
  wire [STAGE_DEPTH-1:0] stage_owes;
  wire [STAGE_DEPTH-1:0] stage_far;
  wire                   run_owes = run_valid_reg && (run_flow_reg == owed_flow);
  wire                   load_owes = load_valid_reg && (load_flow_reg == owed_flow);
  wire                   queue_owes = queued_reg[owed_flow];
  wire                   run_far = far_from(owed_seq, run_seq_reg);
  wire                   load_far = far_from(owed_seq, load_start_reg);
  wire                   queue_far = start_rd_uncorr || far_from(owed_seq, start_rdata);

  generate
    for (entry = 0; entry < STAGE_DEPTH; entry = entry + 1) begin : g_stage_owed
      localparam [STAGE_CW-1:0] PLACE = entry;
      wire [FLOW_W-1:0] staged_flow = stage_data[entry*STAGED_W+:FLOW_W];
      wire [ SEQ_W-1:0] staged_start = stage_data[entry*STAGED_W+FLOW_W+:SEQ_W];

      assign stage_owes[entry] = (stage_count_reg > PLACE) && (staged_flow == owed_flow);
      assign stage_far[entry]  = far_from(owed_seq, staged_start);
    end
  endgenerate

  reg stage_first_far;

  always @(*) begin : p_stage_first
    integer index;
    stage_first_far = 1'b0;
    for (index = STAGE_DEPTH - 1; index >= 0; index = index - 1) begin
      if (stage_owes[index]) begin
        stage_first_far = stage_far[index];
      end
    end
  end

  assign owed_hit = run_owes || (|stage_owes) || load_owes || queue_owes;
  assign owed_far = run_owes ? run_far : (|stage_owes) ? stage_first_far :
                    load_owes ? load_far : queue_far;

  // ----------------------------------------------------------------------------
  // Lossy run
  // ----------------------------------------------------------------------------
  // One expiry is in progress at a time, so one set of registers describes
  // the stretch of its flow in which missing sequences are declared lost
  reg lossy_valid_reg;
  reg [FLOW_W-1:0] lossy_flow_reg;
  reg [SEQ_W-1:0] lossy_first_reg;
  reg [LEN_W-1:0] lossy_len_reg;
  reg [`GSF_WINDOW-1:0] run_mask_reg;

  wire [SEQ_W-1:0] lossy_offset = run_seq_reg - lossy_first_reg;
  wire lossy_here = lossy_valid_reg && (run_flow_reg == lossy_flow_reg) &&
                    (lossy_offset < {{(SEQ_W - LEN_W) {1'b0}}, lossy_len_reg});
  wire lossy_end = (lossy_offset[LEN_W-1:0] == lossy_len_reg - LEN_ONE);

  // ----------------------------------------------------------------------------
  // Steps
  // ----------------------------------------------------------------------------
  reg e1_valid_reg;
  reg e1_lost_reg;
  reg [FLOW_W-1:0] e1_flow_reg;
  reg [BANK_W-1:0] e1_bank_reg;

  reg park_valid_reg;
  reg [FLOW_W-1:0] park_flow_reg;
  reg [WIN_W-1:0] park_index_reg;
  reg [ENT_W-1:0] park_ent_reg;

  wire [BANK_W-1:0] win_bank = win_index[BANK_W-1:0];
  wire [BANK_W-1:0] park_bank = park_index_reg[BANK_W-1:0];
  wire [OUT_CW-1:0] out_count;
  wire step_lost = lossy_here && !run_mask_reg[0];
  wire [BANK_W-1:0] step_bank = run_seq_reg[BANK_W-1:0];
  wire step_bank_busy = park_valid_reg && (park_bank == step_bank);
  wire [OUT_CW:0] out_claim = {1'b0, out_count} + {{OUT_CW{1'b0}}, e1_valid_reg};
  wire out_room = out_claim < OUT_DEPTH;

  // A lost step raises acct one cycle later, so it waits while the next
  // update is an arrival that may raise acct in the same cycle. Only a
  // parked window write goes before a release read of its bank. Every step
  // raises leave one cycle later, so it also waits for leave_ready.
  wire step = run_valid_reg && out_room && leave_ready &&
              (step_lost ? !hold_lost : !step_bank_busy);
  wire step_read = step && !step_lost;
  assign run_last = step && (run_seq_reg + SEQ_ONE == run_end_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      run_valid_reg <= 1'b0;
    end else if (run_take) begin
      run_valid_reg <= 1'b1;
    end else if (run_last) begin
      run_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (run_take) begin
      run_flow_reg <= take_run[FLOW_W-1:0];
      run_seq_reg  <= take_run[FLOW_W+:SEQ_W];
      run_end_reg  <= take_run[FLOW_W+SEQ_W+:SEQ_W];
    end else if (step) begin
      run_seq_reg <= run_seq_reg + SEQ_ONE;
    end
  end

  assign lossy_done = step && lossy_here && lossy_end;

  always @(posedge clk) begin
    if (!rst_n) begin
      lossy_valid_reg <= 1'b0;
    end else if (run_push && push_lossy) begin
      lossy_valid_reg <= 1'b1;
    end else if (lossy_done) begin
      lossy_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (run_push && push_lossy) begin
      lossy_flow_reg  <= push_flow;
      lossy_first_reg <= push_first;
      lossy_len_reg   <= push_len;
    end
    if (mask_load) begin
      run_mask_reg <= mask_data;
    end else if (step && lossy_here) begin
      run_mask_reg <= run_mask_reg >> 1;
    end
  end

  // ----------------------------------------------------------------------------
  // Parked window write
  // ----------------------------------------------------------------------------
  // A window write that meets a release read or the parked write in its bank
  // is parked for one cycle, so arrivals don't stall a release run. The
  // parked write always goes in the next cycle. It is safe because a run
  // reads a newly written entry two cycles after its write at the earliest.
  wire win_wait = win_we && ((step_read && (win_bank == step_bank)) ||
                             (park_valid_reg && (win_bank == park_bank)));
  wire win_go = win_we && !win_wait;

  always @(posedge clk) begin
    if (!rst_n) begin
      park_valid_reg <= 1'b0;
    end else begin
      park_valid_reg <= win_wait;
    end
  end

  always @(posedge clk) begin
    if (win_wait) begin
      park_flow_reg  <= win_flow;
      park_index_reg <= win_index;
      park_ent_reg   <= win_ent;
    end
  end

  // ----------------------------------------------------------------------------
  // Window banks
  // ----------------------------------------------------------------------------
  // Bank reads return at a fixed latency that E1 already tracks
  /* verilator lint_off UNUSEDSIGNAL */
  wire [      BANKS-1:0] bank_rvalid;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [BANKS*ENT_W-1:0] bank_rdata;
  wire [      BANKS-1:0] bank_rd_uncorr;
  wire [      BANKS-1:0] bank_err_corr;
  wire [      BANKS-1:0] bank_err_uncorr;

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      wire park_here = park_valid_reg && (park_bank == bank);
      wire write_here = park_here || (win_go && (win_bank == bank));
      wire read_here = step_read && (step_bank == bank);
      wire clear_here = init_busy && (WINDOW_CLEAR != 0);
      wire [FLOW_W+ROW_W-1:0] write_addr = park_here ?
          {park_flow_reg, park_index_reg[WIN_W-1:BANK_W]} :
          {win_flow, win_index[WIN_W-1:BANK_W]};
      wire [ENT_W-1:0] write_ent = park_here ? park_ent_reg : win_ent;
      wire [FLOW_W+ROW_W-1:0] read_addr = {run_flow_reg, run_seq_reg[WIN_W-1:BANK_W]};
      /* verilator lint_off UNUSEDSIGNAL */
      wire rd_corr;
      /* verilator lint_on UNUSEDSIGNAL */

      gsf_ram_1p #(
          .DEPTH (BANK_DEPTH),
          .DATA_W(ENT_W)
      ) u_window_ram (
          .clk          (clk),
          .rst_n        (rst_n),
          .req          (clear_here || write_here || read_here),
          .we           (clear_here || write_here),
          .addr         (clear_here ? init_index_reg : write_here ? write_addr : read_addr),
          .wdata        (clear_here ? {ENT_W{1'b0}} : write_ent),
          .rvalid       (bank_rvalid[bank]),
          .rdata        (bank_rdata[bank*ENT_W+:ENT_W]),
          .rd_err_corr  (rd_corr),
          .rd_err_uncorr(bank_rd_uncorr[bank]),
          .scrub_en     (scrub_on),
          .err_corr     (bank_err_corr[bank]),
          .err_uncorr   (bank_err_uncorr[bank])
      );
    end
  endgenerate

  // ----------------------------------------------------------------------------
  // Release
  // ----------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      e1_valid_reg <= 1'b0;
    end else begin
      e1_valid_reg <= step;
    end
  end

  always @(posedge clk) begin
    if (step) begin
      e1_lost_reg <= step_lost;
      e1_flow_reg <= run_flow_reg;
      e1_bank_reg <= step_bank;
    end
  end

  // A window entry that fails decoding is released as lost and its slot leaks
  wire [ENT_W-1:0] e1_ent = bank_rdata[e1_bank_reg*ENT_W+:ENT_W];
  wire e1_bad = !e1_lost_reg && bank_rd_uncorr[e1_bank_reg];
  wire e1_gone = e1_lost_reg || e1_bad;

  wire [`GSF_NODE_W-1:0] e1_src = {
    {(`GSF_NODE_W - NODE_IW) {1'b0}}, e1_flow_reg[FLOW_W-1:CLASS_IW]
  };
  wire [`GSF_CLASS_W-1:0] e1_class = {
    {(`GSF_CLASS_W - CLASS_IW) {1'b0}}, e1_flow_reg[CLASS_IW-1:0]
  };
  wire [RDW-1:0] e1_desc = {
    e1_gone,
    e1_gone ? {ENT_W - SW{1'b0}} : e1_ent[ENT_W-1:SW],
    e1_class,
    e1_src,
    e1_gone ? {SW{1'b0}} : e1_ent[SW-1:0]
  };

  wire out_empty;

  gsf_fifo #(
      .WIDTH(RDW),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (e1_valid_reg),
      .push_data(e1_desc),
      .full     (out_full),
      .pop      (m_rel_valid && m_rel_ready),
      .pop_data (m_rel_desc),
      .empty    (out_empty),
      .count    (out_count)
  );

  assign m_rel_valid = !out_empty;
  assign leave_valid = e1_valid_reg;
  assign leave_flow  = e1_flow_reg;
  assign declared    = e1_valid_reg && e1_lost_reg;
  assign ecc_corr    = (|bank_err_corr) || ready_err_corr || start_err_corr || end_err_corr;
  assign ecc_uncorr  = (|bank_err_uncorr) || ready_err_uncorr || start_err_uncorr || end_err_uncorr;
  assign ecc_repair  = ready_err_repair || start_err_repair || end_err_repair;

endmodule
