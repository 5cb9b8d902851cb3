// ============================================================================
// tb_egr_sched.sv
// Egress credit scheduler testbench with source and buffer models
// ============================================================================
`include "gsf_defs.vh"

// The scenario is chosen with +scenario=<name>. The sources, the fabric and
// the egress buffer are modelled here, and a reference model of the grant
// accounting checks every reservation and grant the scheduler makes. The
// reservation and grant decisions are observed at the compute stage.
module tb_egr_sched;

  localparam NODES = 16;
  localparam CLASSES = 4;
  localparam FLOWS = NODES * CLASSES;
  localparam FLOW_W = 6;
  localparam EBUF_CELLS = 1024;
  localparam DATA_CELLS = EBUF_CELLS - 32;
  localparam CW = 15;
  localparam WATCHDOG = 400000;
  localparam SIGN_BIT = 32;

  reg                    clk;
  reg                    rst_n;
  reg                    cfg_enable;
  reg  [           15:0] cfg_shaper_rate;
  reg  [           15:0] cfg_shaper_burst;
  reg  [  CLASSES*8-1:0] cfg_class_weight;
  reg  [           15:0] cfg_refresh_time;
  reg                    ce_in_valid;
  wire                   ce_in_ready;
  reg  [`GSF_CENT_W-1:0] ce_in;
  wire                   ce_out_valid;
  reg                    ce_out_ready;
  wire [`GSF_CENT_W-1:0] ce_out;
  reg                    acct_valid;
  reg  [     FLOW_W-1:0] acct_flow;
  reg                    acct_lost;
  reg                    leave_valid;
  reg  [     FLOW_W-1:0] leave_flow;
  wire                   leave_ready;
  reg  [            1:0] space_cells;
  reg                    space_lost;
  wire [  `GSF_SLOT_W:0] unreserved;
  wire                   mark_valid;
  wire [     FLOW_W-1:0] mark_flow;
  wire [`GSF_FSEQ_W-1:0] mark_cells;
  wire                   init_done;
  wire                   ev_reserve_wait;
  wire                   ecc_corr;
  wire                   ecc_uncorr;
  wire                   ecc_repair;

  gsf_egr_sched #(
      .NODES     (NODES),
      .CLASSES   (CLASSES),
      .EBUF_CELLS(EBUF_CELLS)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .init_done       (init_done),
      .scrub_en        (1'b1),
      .cfg_enable      (cfg_enable),
      .cfg_shaper_rate (cfg_shaper_rate),
      .cfg_shaper_burst(cfg_shaper_burst),
      .cfg_class_weight(cfg_class_weight),
      .cfg_refresh_time(cfg_refresh_time),
      .ce_in_valid     (ce_in_valid),
      .ce_in_ready     (ce_in_ready),
      .ce_in           (ce_in),
      .ce_out_valid    (ce_out_valid),
      .ce_out_ready    (ce_out_ready),
      .ce_out          (ce_out),
      .acct_valid      (acct_valid),
      .acct_flow       (acct_flow),
      .acct_lost       (acct_lost),
      .leave_valid     (leave_valid),
      .leave_flow      (leave_flow),
      .leave_ready     (leave_ready),
      .space_cells     (space_cells),
      .space_lost      (space_lost),
      .mark_valid      (mark_valid),
      .mark_flow       (mark_flow),
      .mark_cells      (mark_cells),
      .unreserved      (unreserved),
      .ev_reserve_wait (ev_reserve_wait),
      .ecc_corr        (ecc_corr),
      .ecc_uncorr      (ecc_uncorr),
      .ecc_repair      (ecc_repair)
  );

  // ----------------------------------------------------------------------------
  // Clock, watchdog, failure reporting
  // ----------------------------------------------------------------------------
  string  scenario;
  int     n_flows;
  int     n_classes;
  int     n_nodes;
  integer cycle;
  integer failures;
  string  first_error;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  task automatic fail(input string message);
    if (failures == 0) first_error = message;
    failures = failures + 1;
    if (failures <= 10) $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("TEST FAIL egr_sched_%s: watchdog after %0d cycles", scenario, cycle);
      $finish;
    end
  end

  // ----------------------------------------------------------------------------
  // Source model, one per flow
  // ----------------------------------------------------------------------------
  // Positions count cells of the flow in this epoch. A position is consumed
  // when it is sent or given up by a return.
  int pkt_end[FLOWS][$];  // cumulative end of every queued packet
  int enq_end[FLOWS];  // end of the last queued packet
  int sent[FLOWS];
  int returned[FLOWS];
  int consumed[FLOWS];
  int gsrc[FLOWS];  // grants seen by the source
  int dsrc[FLOWS];  // last demand requested
  int idle_since[FLOWS];
  bit req_dirty[FLOWS];
  bit ret_dirty[FLOWS];
  int ret_point[FLOWS];
  int age_time;
  int hold_send[FLOWS];  // source sends nothing while set

  function automatic int balance(int f);
    return gsrc[f] - consumed[f];
  endfunction

  function automatic int queued(int f);
    return enq_end[f] - consumed[f];
  endfunction

  task automatic enqueue(int f, int cells);
    enq_end[f] = enq_end[f] + cells;
    pkt_end[f].push_back(enq_end[f]);
  endtask

  // Furthest packet end within 192 cells of the grants, or of the
  // consumed point where a flush has moved it past the grants
  task automatic update_demand(int f);
    int d;
    int base;
    d = dsrc[f];
    base = gsrc[f] > consumed[f] ? gsrc[f] : consumed[f];
    foreach (pkt_end[f][i]) begin
      if ((pkt_end[f][i] - base <= 192) && (pkt_end[f][i] > d)) d = pkt_end[f][i];
    end
    if (d != dsrc[f]) begin
      dsrc[f] = d;
      req_dirty[f] = 1;
    end
  endtask

  task automatic return_balance(int f);
    int target;
    target = gsrc[f] > dsrc[f] ? gsrc[f] : dsrc[f];
    if (target < consumed[f]) target = consumed[f];
    if (target > consumed[f]) begin
      returned[f]  = returned[f] + (target - consumed[f]);
      consumed[f]  = target;
      ret_dirty[f] = 1;
      ret_point[f] = target;
    end
  endtask

  task automatic flush(int f);
    return_balance(f);
    pkt_end[f].delete();
    enq_end[f] = consumed[f];
  endtask

  // ----------------------------------------------------------------------------
  // Fabric and buffer model
  // ----------------------------------------------------------------------------
  typedef struct {
    int when;
    int flow;
    bit lost;
  } event_t;

  event_t arrive_q          [      $];
  event_t leave_q           [      $];
  event_t output_q          [      $];
  int     free_model;
  int     loss_permille;
  int     fabric_delay;
  int     output_gap;
  int     next_output;
  int     last_arrive;
  int     last_leave;
  int     send_turn;
  int     sends_per_cycle;
  int     acct_tokens;
  int     leave_tokens;
  int     acct_burst;
  int     leave_spread;
  int     leave_burst;
  bit     leave_open;
  bit     hold_leave        [  FLOWS];

  // ----------------------------------------------------------------------------
  // Reference model of the grant accounting
  // ----------------------------------------------------------------------------
  int     m_demand          [  FLOWS];
  int     m_reserved        [  FLOWS];
  int     m_granted         [  FLOWS];
  int     m_accounted       [  FLOWS];
  int     m_returned        [  FLOWS];
  int     m_point           [  FLOWS];
  int     m_left            [  FLOWS];
  int     m_span_left       [  FLOWS];
  int     m_sum_held;
  int     pending_ce        [      $];  // accepted entries waiting for the compute stage
  int     pending_ops       [      $];  // ops still to come, 0 before the first
  int     grant_cells_total;
  int     class_cells       [CLASSES];
  int     source_cells      [  NODES];
  int     reserve_count;
  int     reserve_wait_start[  FLOWS];
  int     reserve_wait_max;
  int     refresh_seen      [  FLOWS];
  int     refresh_count;
  int     measure_start;
  int     shaper_cells;

  function automatic int held_of(int f);
    return m_reserved[f] - m_accounted[f];
  endfunction

  // Entry applied at the compute stage, two cycles after its acceptance.
  // A FREEZE covers every class of the source, so it reaches the compute
  // stage as one op per class in the cycles that follow.
  // A return carries the source's used point and its given-up count. The
  // given-up cells count as accounted, and granted, reserved and demand
  // move up to the used point.
  task automatic apply_entry(int f, int kind, int count, int point);
    int d;
    int new_g;
    int left_add;
    int opening;
    int unreleased;
    if (kind == 3) begin
      for (int c = 0; c < CLASSES; c++) begin
        m_frozen[f/CLASSES*CLASSES+c] = 1;
        no_state[f/CLASSES*CLASSES+c] = 1;
        m_unused[f/CLASSES*CLASSES+c] = 0;
      end
    end else if (kind == 4) begin
      no_state[f] = !count[14];
      m_unused[f] = count & 511;
    end else if (kind == 5) begin
      unreleased = m_accounted[f] - m_left[f] - m_span_left[f];
      if (unreleased < 0) unreleased = 0;
      opening = held_of(f) < m_unused[f] ? held_of(f) : m_unused[f];
      if (no_state[f]) m_reserved[f] = 0;
      else m_reserved[f] = opening;
      m_frozen[f] = 0;
      m_demand[f] = m_reserved[f];
      m_granted[f] = 0;
      m_accounted[f] = 0;
      m_returned[f] = 0;
      m_point[f] = 0;
      m_left[f] = -unreleased;
      m_span_left[f] = 0;
      no_state[f] = 0;
    end else
    if (m_frozen[f]) begin
    end else if (kind == 1) begin
      if (count > m_demand[f]) m_demand[f] = count;
    end else if (kind == 2) begin
      if (point > m_point[f]) begin
        d = count - m_returned[f];
        m_returned[f] = count;
        m_point[f] = point;
        m_accounted[f] = m_accounted[f] + d;
        new_g = point > m_granted[f] ? point : m_granted[f];
        if (new_g > m_reserved[f]) m_reserved[f] = new_g;
        if (m_reserved[f] > m_demand[f]) m_demand[f] = m_reserved[f];
        left_add = new_g - (m_left[f] + m_span_left[f]);
        if (left_add > d) left_add = d;
        if (left_add < 0) left_add = 0;
        m_span_left[f] = m_span_left[f] + left_add;
        m_granted[f]   = new_g;
      end
    end
  endtask

  // ----------------------------------------------------------------------------
  // Entry driver
  // ----------------------------------------------------------------------------
  int ce_turn;
  bit ce_taken;
  int ce_kind;
  int ce_flow_sel;
  int ce_point;
  int ce_count;

  function automatic [`GSF_CENT_W-1:0] make_entry(int kind, int f, int count, int seq);
    reg [`GSF_CENT_W-1:0] e;
    e = '0;
    e[`GSF_CE_TYPE] = (kind == 1) ? `GSF_ET_REQUEST : `GSF_ET_RETURN;
    e[`GSF_CE_PEER] = f / CLASSES;
    e[`GSF_CE_CLASS] = f % CLASSES;
    e[`GSF_CE_COUNT] = count[14:0];
    e[`GSF_CE_SEQ] = seq[10:0];
    return e;
  endfunction

  reg [`GSF_CENT_W-1:0] special_q[$];
  int special_kind_q[$];
  int special_flow_q[$];
  int special_count_q[$];
  bit no_state[FLOWS];
  bit m_frozen[FLOWS];
  int m_unused[FLOWS];
  int send_limit[FLOWS];
  int pkt_fill[FLOWS];
  bit hold_packets;
  int marks_seen;
  bit lose_next;  // a free entry is lost in the next cycle
  int late_pending;  // slots of cells past their reservation not yet taken by the scheduler
  int leaked;  // slots of free entries lost

  task automatic drive_entry();
    int f;
    if (ce_in_valid) return;
    if (special_q.size() > 0) begin
      ce_in       = special_q.pop_front();
      ce_kind     = special_kind_q.pop_front();
      ce_flow_sel = special_flow_q.pop_front();
      ce_count    = special_count_q.pop_front();
      ce_point    = 0;
      ce_in_valid = 1;
      return;
    end
    for (int k = 0; k < n_flows; k++) begin
      f = (ce_turn + k) % FLOWS;
      if (ret_dirty[f]) begin
        ce_in        = make_entry(2, f, consumed[f], returned[f] % 2048);
        ce_kind      = 2;
        ce_flow_sel  = f;
        ce_count     = returned[f];
        ce_point     = consumed[f];
        ce_in_valid  = 1;
        ret_dirty[f] = 0;
        ce_turn      = f + 1;
        return;
      end
      if (req_dirty[f]) begin
        ce_in        = make_entry(1, f, dsrc[f], sent[f]);
        ce_kind      = 1;
        ce_flow_sel  = f;
        ce_count     = dsrc[f];
        ce_point     = 0;
        ce_in_valid  = 1;
        req_dirty[f] = 0;
        ce_turn      = f + 1;
        return;
      end
    end
  endtask

  // ----------------------------------------------------------------------------
  // Monitor at the clock edge
  // ----------------------------------------------------------------------------
  int probe_flow;
  int probe_cells;
  int probe_g;
  int probe_end;

  always @(posedge clk) begin
    if (rst_n && init_done && mark_valid) marks_seen++;
  end

  always @(posedge clk) begin
    if (rst_n && init_done) begin
      // Space invariants, on the values from before this edge
      m_sum_held = 0;
      for (int f = 0; f < n_flows; f++) m_sum_held = m_sum_held + held_of(f);
      // space_lost comes from the free FIFO's flop, so the slot it names
      // left the free slots a cycle before the scheduler sees it. A cell
      // past its reservation holds its slot from its accounting event on.
      if (m_sum_held > free_model - space_lost - late_pending)
        fail($sformatf(
             "reserved and not accounted %0d above free %0d",
             m_sum_held,
             free_model - space_lost - late_pending
             ));
      if (unreserved + m_sum_held > free_model)
        fail($sformatf(
             "unreserved %0d overstates free %0d less held %0d", unreserved, free_model, m_sum_held
             ));
      if (unreserved > DATA_CELLS) fail("unreserved above the data pool");
      if (dut.queue_overflow) fail("accounting queue overflow");

      // The scheduler takes a late cell's slot in its compute stage
      if (dut.s2_valid_reg && (dut.taken_next != 0)) begin
        if (dut.taken_next > late_pending) fail("slot taken for a cell with a reservation");
        free_model   = free_model - dut.taken_next;
        late_pending = late_pending - dut.taken_next;
      end

      // Entries are applied in order when their first op reaches the
      // compute stage. A FREEZE takes one op per class.
      if (dut.s2_valid_reg && (dut.s2_op_reg inside {4'd2, 4'd3, 4'd7, 4'd8, 4'd9})) begin
        if (pending_ops.size() == 0) begin
          fail("credit entry op with no entry accepted");
        end else begin
          if (pending_ops[0] == 0) begin
            apply_entry(pending_ce[0], pending_ce[1], pending_ce[2], pending_ce[3]);
            pending_ops[0] = (pending_ce[1] == 3) ? CLASSES : 1;
          end
          pending_ops[0]--;
          if (pending_ops[0] == 0) begin
            void'(pending_ce.pop_front());
            void'(pending_ce.pop_front());
            void'(pending_ce.pop_front());
            void'(pending_ce.pop_front());
            void'(pending_ops.pop_front());
          end
        end
      end
      if (ce_in_valid && ce_in_ready) begin
        ce_taken = 1;
        pending_ce.push_back(ce_flow_sel);
        pending_ce.push_back(ce_kind);
        pending_ce.push_back(ce_count);
        pending_ce.push_back(ce_point);
        pending_ops.push_back(0);
      end

      // Reservation decisions
      if (dut.reserve_charge) begin
        probe_flow  = dut.s2_flow_reg;
        probe_cells = dut.reserve_cells;
        begin
          int need;
          need = m_demand[probe_flow] - m_reserved[probe_flow];
          if (need > 192) need = 192;
          if (probe_cells != need)
            fail($sformatf(
                 "flow %0d reserved %0d, whole request is %0d", probe_flow, probe_cells, need));
          if (probe_cells > unreserved)
            fail($sformatf(
                 "flow %0d reserved %0d with %0d unreserved", probe_flow, probe_cells, unreserved));
        end
        m_reserved[probe_flow] = m_reserved[probe_flow] + probe_cells;
        reserve_count = reserve_count + 1;
        if (reserve_wait_start[probe_flow] >= 0) begin
          if (cycle - reserve_wait_start[probe_flow] > reserve_wait_max)
            reserve_wait_max = cycle - reserve_wait_start[probe_flow];
          reserve_wait_start[probe_flow] = -1;
        end
      end
      if (dut.reserve_charge && dut.blocked_reg && (dut.blocked_flow_reg != dut.s2_flow_reg))
        fail("a reservation passed the one held for a larger request");

      // Grant decisions
      if (dut.out_push) begin
        probe_flow = dut.s2_flow_reg;
        probe_g = dut.new_granted;
        probe_end  = m_reserved[probe_flow] < m_demand[probe_flow] ? m_reserved[probe_flow] : m_demand[probe_flow];
        if (dut.s2_op_reg == 4'd5) begin
          probe_cells = probe_g - m_granted[probe_flow];
          if (probe_cells <= 0) fail($sformatf("flow %0d grant did not advance", probe_flow));
          if (probe_g > probe_end)
            fail($sformatf(
                 "flow %0d granted %0d past reservation %0d", probe_flow, probe_g, probe_end));
          if ((probe_cells % 8 != 0) && (probe_g != probe_end))
            fail($sformatf(
                 "flow %0d grant of %0d cells is not whole credits", probe_flow, probe_cells));
          if ((cfg_shaper_rate != 0) && (cfg_shaper_burst < 8) && (probe_cells !=
              ((probe_end - m_granted[probe_flow] < 8) ? probe_end - m_granted[probe_flow] : 8)))
            fail($sformatf(
                 "flow %0d granted %0d cells from a bucket below one credit, %0d left",
                 probe_flow,
                 probe_cells,
                 probe_end - m_granted[probe_flow]
                 ));
          if (probe_g - m_left[probe_flow] - m_span_left[probe_flow] > 64)
            fail($sformatf(
                 "flow %0d span %0d above the window",
                 probe_flow,
                 probe_g - m_left[probe_flow] - m_span_left[probe_flow]
                 ));
          m_granted[probe_flow] = probe_g;
          if (cycle >= measure_start) begin
            grant_cells_total = grant_cells_total + probe_cells;
            class_cells[probe_flow%CLASSES] = class_cells[probe_flow%CLASSES] + probe_cells;
            source_cells[probe_flow/CLASSES] = source_cells[probe_flow/CLASSES] + probe_cells;
          end
          shaper_cells = shaper_cells + probe_cells;
        end else begin
          if (probe_g != m_granted[probe_flow])
            fail($sformatf(
                 "flow %0d refresh carries %0d, granted %0d",
                 probe_flow,
                 probe_g,
                 m_granted[probe_flow]
                 ));
          refresh_seen[probe_flow] = cycle;
          refresh_count = refresh_count + 1;
        end
      end

      // Grants reach the source
      if (ce_out_valid && ce_out_ready) begin
        int f;
        f = ce_out[`GSF_CE_PEER] * CLASSES + ce_out[`GSF_CE_CLASS];
        if (ce_out[`GSF_CE_TYPE] != `GSF_ET_GRANT) fail("output entry is not a grant");
        if (ce_out[`GSF_CE_COUNT] > gsrc[f]) gsrc[f] = ce_out[`GSF_CE_COUNT];
      end

    end
  end

  // ----------------------------------------------------------------------------
  // Environment step, once per cycle at the falling edge
  // ----------------------------------------------------------------------------
  task automatic env_step();
    event_t e;
    int f;
    int pending_space;

    // Entry handshake
    if (ce_taken) ce_in_valid = 0;
    ce_taken = 0;
    drive_entry();

    // Sources send against their balance
    for (int k = 0; k < sends_per_cycle; k++) begin
      for (int j = 0; j < n_flows; j++) begin
        f = (send_turn + j) % FLOWS;
        if (!hold_send[f] && balance(
                f
            ) > 0 && queued(
                f
            ) > 0 && (send_limit[f] < 0 || sent[f] < send_limit[f])) begin
          sent[f] = sent[f] + 1;
          consumed[f] = consumed[f] + 1;
          while (pkt_end[f].size() > 0 && pkt_end[f][0] <= consumed[f])
          void'(pkt_end[f].pop_front());
          e.flow = f;
          e.lost = ($urandom_range(999) < loss_permille);
          e.when = cycle + fabric_delay + $urandom_range(fabric_delay);
          if (e.when < last_arrive) e.when = last_arrive;
          last_arrive = e.when;
          arrive_q.push_back(e);
          send_turn = f + 1;
          break;
        end
      end
    end

    // Aging returns and demand
    for (int j = 0; j < n_flows; j++) begin
      if (balance(j) > 0 && queued(j) == 0) begin
        if (idle_since[j] < 0) idle_since[j] = cycle;
        if (age_time > 0 && cycle - idle_since[j] > age_time) begin
          return_balance(j);
          idle_since[j] = -1;
        end
      end else begin
        idle_since[j] = -1;
      end
      update_demand(j);
    end

    // Accounting pulses. A lost cell raises no arrival, and its loss is
    // declared with its leave pulse.
    acct_valid  = 0;
    acct_lost   = 0;
    leave_valid = 0;
    space_cells = 0;
    if (cycle % 16 == 0) begin
      acct_tokens  = acct_burst;
      leave_tokens = leave_burst;
    end
    if (acct_tokens > 0 && arrive_q.size() > 0 && arrive_q[0].when <= cycle) begin
      acct_tokens = acct_tokens - 1;
      e = arrive_q.pop_front();
      if (!e.lost) begin
        acct_valid = 1;
        acct_flow = e.flow;
        m_accounted[e.flow] = m_accounted[e.flow] + 1;
        free_model = free_model - 1;
      end
      e.when = cycle + $urandom_range(leave_spread);
      if (e.when < last_leave) e.when = last_leave;
      last_leave = e.when;
      leave_q.push_back(e);
    end

    // Leaves are decided in the cycle before their pulse, while leave_ready
    // is high, and a loss waits for a cycle with no arrival pulse
    if (leave_open && leave_tokens > 0 && leave_q.size() > 0 && leave_q[0].when <= cycle &&
        !hold_leave[leave_q[0].flow] && !(leave_q[0].lost && acct_valid)) begin
      leave_tokens = leave_tokens - 1;
      e = leave_q.pop_front();
      leave_valid = 1;
      leave_flow = e.flow;
      if (e.lost) begin
        acct_valid = 1;
        acct_lost = 1;
        acct_flow = e.flow;
        m_accounted[e.flow] = m_accounted[e.flow] + 1;
      end
      m_left[e.flow] = m_left[e.flow] + 1;
      // With whole packets held, a packet leaves only once it is complete
      if (!hold_packets) begin
        if (!e.lost) output_q.push_back(e);
      end else begin
        pkt_fill[e.flow] = pkt_fill[e.flow] + 1;
        if (pkt_fill[e.flow] == 165) begin
          repeat (165) output_q.push_back(e);
          pkt_fill[e.flow] = 0;
        end
      end
    end
    pending_space = 0;
    while (pending_space < 2 && output_q.size() > 0 && cycle >= next_output) begin
      void'(output_q.pop_front());
      pending_space = pending_space + 1;
      next_output   = next_output + output_gap;
    end
    if (cycle > next_output + output_gap) next_output = cycle;
    space_cells = pending_space[1:0];

    // A lost free entry leaves the free slots at the end of its cycle
    if (space_lost) begin
      free_model = free_model - 1;
      leaked = leaked + 1;
    end
    space_lost = lose_next;
    lose_next = 0;
    free_model = free_model + pending_space;

    ce_out_ready = ($urandom_range(9) < 8);
  endtask

  // ----------------------------------------------------------------------------
  // Scenario helpers
  // ----------------------------------------------------------------------------
  task automatic reset_model();
    for (int f = 0; f < n_flows; f++) begin
      pkt_end[f].delete();
      enq_end[f] = 0;
      sent[f] = 0;
      returned[f] = 0;
      consumed[f] = 0;
      gsrc[f] = 0;
      dsrc[f] = 0;
      idle_since[f] = -1;
      req_dirty[f] = 0;
      ret_dirty[f] = 0;
      ret_point[f] = 0;
      hold_send[f] = 0;
      no_state[f] = 0;
      m_frozen[f] = 0;
      m_unused[f] = 0;
      send_limit[f] = -1;
      pkt_fill[f] = 0;
      hold_leave[f] = 0;
      m_demand[f] = 0;
      m_reserved[f] = 0;
      m_granted[f] = 0;
      m_accounted[f] = 0;
      m_returned[f] = 0;
      m_point[f] = 0;
      m_left[f] = 0;
      m_span_left[f] = 0;
      reserve_wait_start[f] = -1;
      refresh_seen[f] = -1;
    end
    for (int c = 0; c < n_classes; c++) class_cells[c] = 0;
    for (int s = 0; s < n_nodes; s++) source_cells[s] = 0;
    free_model = DATA_CELLS;
    hold_packets = 0;
    marks_seen = 0;
    leaked = 0;
    lose_next = 0;
    late_pending = 0;
    grant_cells_total = 0;
    reserve_count = 0;
    reserve_wait_max = 0;
    refresh_count = 0;
    measure_start = 0;
    shaper_cells = 0;
    next_output = 0;
    last_arrive = 0;
    last_leave = 0;
  endtask

  always @(posedge clk) leave_open <= leave_ready;

  task automatic run_cycles(int n);
    repeat (n) begin
      @(negedge clk);
      env_step();
    end
  endtask

  function automatic bit drained();
    if (arrive_q.size() != 0 || leave_q.size() != 0 || output_q.size() != 0) return 0;
    if (ce_in_valid) return 0;
    for (int f = 0; f < n_flows; f++) begin
      if (queued(f) != 0 || req_dirty[f] || ret_dirty[f]) return 0;
      if (m_granted[f] < m_demand[f]) return 0;
      if (balance(f) > 0) return 0;
    end
    return 1;
  endfunction

  task automatic drain(int limit);
    int start;
    start = cycle;
    while (!drained() && cycle - start < limit) run_cycles(1);
    run_cycles(50);
    if (!drained()) begin
      fail("traffic did not drain");
      for (int f = 0; f < n_flows; f++) begin
        if (queued(f) != 0 || m_granted[f] < m_demand[f] || balance(f) > 0 || held_of(f) != 0)
          $display(
              "INFO flow %0d: queued %0d demand %0d/%0d reserved %0d granted %0d/%0d accounted %0d returned %0d left %0d sent %0d want %0d%0d",
              f,
              queued(
                  f
              ),
              dsrc[f],
              m_demand[f],
              m_reserved[f],
              gsrc[f],
              m_granted[f],
              m_accounted[f],
              m_returned[f],
              m_left[f],
              sent[f],
              dut.want_reserve_reg[f],
              dut.want_grant_reg[f]
          );
      end
      $display("INFO ce_in %0d/%0d ce_out %0d/%0d events %0d%0d init %0d enable %0d", ce_in_valid,
               ce_in_ready, ce_out_valid, ce_out_ready, dut.arrive_valid_reg, dut.leave_head_valid,
               init_done, cfg_enable);
      if (arrive_q.size() > 0)
        $display(
            "INFO arrive head at %0d, now %0d, tokens %0d", arrive_q[0].when, cycle, acct_tokens
        );
      $display("INFO arrive %0d leave %0d output %0d unreserved %0d blocked %0d flow %0d need %0d",
               arrive_q.size(), leave_q.size(), output_q.size(), unreserved, dut.blocked_reg,
               dut.blocked_flow_reg, dut.blocked_need_reg);
    end
    for (int f = 0; f < n_flows; f++) begin
      if (held_of(f) != 0)
        fail($sformatf("flow %0d holds %0d reserved cells after drain", f, held_of(f)));
      if (consumed[f] != m_granted[f])
        fail($sformatf("flow %0d consumed %0d of %0d granted", f, consumed[f], m_granted[f]));
    end
    if (unreserved != DATA_CELLS - leaked)
      fail($sformatf("unreserved %0d after drain, %0d slots lost", unreserved, leaked));
  endtask

  task automatic start_measure();
    measure_start = cycle;
    grant_cells_total = 0;
    for (int c = 0; c < n_classes; c++) class_cells[c] = 0;
    for (int s = 0; s < n_nodes; s++) source_cells[s] = 0;
  endtask

  function automatic [15:0] rate_of(int cells_per_1024);
    return cells_per_1024 * 64;
  endfunction

  // ----------------------------------------------------------------------------
  // Scenarios
  // ----------------------------------------------------------------------------
  task automatic scenario_random();
    age_time = 300;
    loss_permille = 10;
    repeat (40000) begin
      if ($urandom_range(999) < 12) begin
        int f;
        int size;
        f = $urandom_range(FLOWS - 1);
        size = ($urandom_range(9) < 8) ? 1 + $urandom_range(27) : 1 + $urandom_range(164);
        if (queued(f) < 400) enqueue(f, size);
      end
      if ($urandom_range(9999) < 3) flush($urandom_range(FLOWS - 1));
      run_cycles(1);
    end
    drain(60000);
    if (reserve_count < 300) fail($sformatf("only %0d reservations", reserve_count));
  endtask

  // Six sources keep the buffer busy with 2-cell packets while a seventh
  // asks for 165 cells.
  task automatic scenario_hold();
    int big;
    int start;
    output_gap = 3;
    big = 6 * CLASSES;
    for (int s = 0; s < 6; s++) for (int i = 0; i < 150; i++) enqueue(s * CLASSES, 2);
    run_cycles(1500);
    if (unreserved >= 165) fail($sformatf("buffer not busy enough, %0d unreserved", unreserved));
    enqueue(big, 165);
    start = cycle;
    reserve_wait_start[big] = cycle;
    while (m_reserved[big] < 165 && cycle - start < 5000) begin
      for (int s = 0; s < 6; s++) if (queued(s * CLASSES) < 40) enqueue(s * CLASSES, 2);
      run_cycles(1);
    end
    if (m_reserved[big] < 165) fail("165-cell request never reserved");
    $display("INFO 165-cell request reserved after %0d cycles", cycle - start);
    // Bound: every cell already reserved or present leaves at one per three cycles
    if (cycle - start > 3 * DATA_CELLS)
      fail($sformatf("165-cell request waited %0d cycles", cycle - start));
    output_gap = 1;
    drain(40000);
  endtask

  task automatic scenario_shaper();
    int expected;
    int cycles;
    cfg_shaper_rate  = 16'd6400;  // 100 cells per 1,024 cycles
    cfg_shaper_burst = 16'd64;
    for (int i = 0; i < 200; i++) enqueue(5 * CLASSES + 1, 100);
    run_cycles(3000);
    start_measure();
    cycles = 20000;
    run_cycles(cycles);
    expected = cycles * 6400 / 65536;
    $display("INFO shaper granted %0d cells in %0d cycles, rate allows %0d", grant_cells_total,
             cycles, expected);
    if (grant_cells_total > expected + 64 + 8 || grant_cells_total < expected * 97 / 100)
      fail($sformatf("shaper granted %0d cells, expected %0d", grant_cells_total, expected));
    for (int f = 0; f < n_flows; f++) begin
      pkt_end[f].delete();
      enq_end[f] = consumed[f] > dsrc[f] ? consumed[f] : dsrc[f];
    end
    cfg_shaper_rate = 16'd0;
    drain(60000);
  endtask

  // Flows kept longer than the bucket
  task automatic keep_backlog(int flows[3], int cycles);
    repeat (cycles) begin
      foreach (flows[i]) if (queued(flows[i]) < 200) enqueue(flows[i], 20 + $urandom_range(80));
      run_cycles(1);
    end
  endtask

  // Each depth is measured over its own window. The bucket stays between its
  // depth and one credit below zero (zero from a depth of 8 up), which bounds
  // the difference from SHAPER_RATE.
  task automatic scenario_shaper_depth();
    string depth_list;
    int depths[4];
    int depth_count;
    int flows[3];
    int window;
    int expected;
    int slack;
    int upset_at;
    int granted_before;
    int refill;
    depths = '{1, 4, 7, 0};
    depth_count = 3;
    // The list is split by hand, because $sscanf returns no count here when
    // the list is shorter than its format
    if ($value$plusargs("depths=%s", depth_list)) begin
      depth_count = 0;
      depths[0]   = 0;
      for (int i = 0; i < depth_list.len(); i++) begin
        if (depth_list[i] == ",") begin
          depth_count++;
          if (depth_count < 4) depths[depth_count] = 0;
        end else if (depth_count < 4) begin
          depths[depth_count] = depths[depth_count] * 10 + (depth_list[i] - "0");
        end
      end
      depth_count++;
      if (depth_count > 4) fail($sformatf("more than four depths in %s", depth_list));
    end
    if (!$value$plusargs("shaper_rate=%h", cfg_shaper_rate)) cfg_shaper_rate = 16'h2492;
    flows  = '{2 * CLASSES + 1, 5 * CLASSES + 1, 9 * CLASSES + 3};
    window = 40000;
    for (int d = 0; d < depth_count; d++) begin
      cfg_shaper_burst = depths[d][15:0];
      keep_backlog(flows, 2000);
      start_measure();
      keep_backlog(flows, window);
      expected = window * int'(cfg_shaper_rate) / 65536;
      // A depth of zero counts as one
      slack = (depths[d] == 0) ? 1 + 8 + 1 : (depths[d] < 8) ? depths[d] + 8 + 1 : depths[d] + 1;
      $display("INFO burst %0d granted %0d cells in %0d cycles, rate allows %0d", depths[d],
               grant_cells_total, window, expected);
      if (grant_cells_total < expected - slack || grant_cells_total > expected + slack)
        fail($sformatf(
             "burst %0d granted %0d cells, expected %0d within %0d",
             depths[d],
             grant_cells_total,
             expected,
             slack
             ));
      foreach (flows[i])
      if (source_cells[flows[i]/CLASSES] == 0)
        fail($sformatf("burst %0d left flow %0d without a grant", depths[d], flows[i]));
    end

    // Sign bit upset of a bucket at or above zero. The floor holds it at one
    // credit below zero, so grants resume once the bucket has refilled from
    // there to its grant threshold. One more credit of refill is allowed for
    // the pipeline and the turns.
    while (dut.bucket_reg[SIGN_BIT]) run_cycles(1);
    dut.bucket_reg[SIGN_BIT] = 1'b1;
    upset_at = cycle;
    granted_before = grant_cells_total;
    refill = ((cfg_shaper_burst < 8) ? 16 : 24) * 65536 / int'(cfg_shaper_rate);
    while (grant_cells_total == granted_before && cycle - upset_at < 4 * refill) begin
      keep_backlog(flows, 1);
      if (dut.bucket_reg[SIGN_BIT] && !(&dut.bucket_reg[SIGN_BIT-1:16+3]))
        fail("bucket below one credit under zero after an upset");
    end
    $display("INFO grants resumed %0d cycles after a sign bit upset", cycle - upset_at);
    if (cycle - upset_at > refill)
      fail($sformatf(
           "grants resumed %0d cycles after a sign bit upset, %0d allowed", cycle - upset_at, refill
           ));
    for (int f = 0; f < n_flows; f++) begin
      pkt_end[f].delete();
      enq_end[f] = consumed[f] > dsrc[f] ? consumed[f] : dsrc[f];
    end
    cfg_shaper_rate = 16'd0;
    drain(60000);
  endtask

  task automatic scenario_weights();
    int share[CLASSES];
    int total_weight;
    cfg_shaper_rate = rate_of(120);
    cfg_shaper_burst = 16'd64;
    cfg_class_weight = {8'd4, 8'd3, 8'd2, 8'd1};
    total_weight = 10;
    // One source per class, so that every request fits the buffer and the
    // shaper alone limits the grants
    for (int c = 0; c < n_classes; c++)
      for (int i = 0; i < 200; i++) enqueue((2 * c + 1) * CLASSES + c, 1 + $urandom_range(40));
    run_cycles(3000);
    start_measure();
    run_cycles(30000);
    for (int c = 0; c < n_classes; c++) begin
      share[c] = class_cells[c] * 1000 / grant_cells_total;
      $display("INFO class %0d weight %0d got %0d.%0d%% of %0d cells", c, c + 1, share[c] / 10,
               share[c] % 10, grant_cells_total);
      if (share[c] < (c + 1) * 1000 / total_weight - 20 || share[c] > (c + 1) * 1000 / total_weight + 20)
        fail(
            $sformatf(
            "class %0d share %0d permille, expected %0d", c, share[c], (c + 1) * 1000 / total_weight
            ));
    end
    cfg_shaper_rate = 16'd0;
    for (int f = 0; f < n_flows; f++) begin
      pkt_end[f].delete();
      enq_end[f] = consumed[f] > dsrc[f] ? consumed[f] : dsrc[f];
    end
    drain(80000);
  endtask

  task automatic scenario_fair();
    int share;
    cfg_shaper_rate  = rate_of(140);
    cfg_shaper_burst = 16'd64;
    for (int s = 0; s < 4; s++)
      for (int i = 0; i < 80; i++) enqueue((3 * s + 1) * CLASSES + 2, 1 + $urandom_range(60));
    run_cycles(3000);
    start_measure();
    run_cycles(30000);
    for (int s = 0; s < 4; s++) begin
      share = source_cells[3*s+1] * 1000 / grant_cells_total;
      $display("INFO source %0d got %0d permille of %0d cells", 3 * s + 1, share,
               grant_cells_total);
      if (share < 250 - 10 || share > 250 + 10)
        fail($sformatf("source %0d share %0d permille", 3 * s + 1, share));
    end
    cfg_shaper_rate = 16'd0;
    for (int f = 0; f < n_flows; f++) begin
      pkt_end[f].delete();
      enq_end[f] = consumed[f] > dsrc[f] ? consumed[f] : dsrc[f];
    end
    drain(80000);
  endtask

  // Grants whose cells have not arrived are sent again every refresh
  // interval, and only those.
  task automatic scenario_refresh();
    int first;
    int count_before;
    cfg_refresh_time = 16'd500;
    hold_send[3*CLASSES] = 1;
    enqueue(3 * CLASSES, 40);
    enqueue(7 * CLASSES + 3, 20);
    run_cycles(400);
    if (m_granted[3*CLASSES] != 40) fail("held flow not granted");
    first = refresh_seen[3*CLASSES];
    run_cycles(1200);
    if (refresh_seen[3*CLASSES] <= first || cycle - refresh_seen[3*CLASSES] > 600)
      fail("no grant refresh for a flow with cells outstanding");
    if (refresh_seen[7*CLASSES+3] >= 0 && refresh_seen[7*CLASSES+3] > 600)
      fail("refresh sent for a flow with every grant accounted");
    hold_send[3*CLASSES] = 0;
    run_cycles(600);
    count_before = refresh_count;
    run_cycles(1500);
    if (refresh_count != count_before) fail("refresh continued after every cell was accounted");
    $display("INFO %0d refresh entries", refresh_count);
    drain(20000);
  endtask

  // Returns with cells still in flight, and a flush that gives up demand
  // that was never reserved.
  task automatic scenario_return();
    int f;
    int g;
    age_time = 100;
    fabric_delay = 40;
    f = 2 * CLASSES + 1;
    enqueue(f, 30);
    enqueue(f, 100);
    run_cycles(60);
    flush(f);
    run_cycles(400);
    g = 9 * CLASSES;
    cfg_enable = 0;
    enqueue(g, 50);
    run_cycles(50);
    flush(g);
    run_cycles(20);
    cfg_enable = 1;
    run_cycles(400);
    for (int k = 0; k < 200; k++) begin
      int h;
      h = $urandom_range(FLOWS - 1);
      enqueue(h, 1 + $urandom_range(60));
      run_cycles($urandom_range(40));
      if ($urandom_range(3) == 0) flush(h);
    end
    drain(40000);
  endtask

  // Resync of one source: FREEZE stops its grants, DONE opens a new epoch
  // that carries the reservation, or releases it when STATE reports that
  // the source lost its queue.
  task automatic send_special(int kind, int f, int count, int seq, int epoch);
    reg [`GSF_CENT_W-1:0] e;
    e = '0;
    e[`GSF_CE_TYPE] = (kind == 3) ? `GSF_ET_FREEZE : (kind == 4) ? `GSF_ET_STATE : `GSF_ET_DONE;
    e[`GSF_CE_PEER] = f / CLASSES;
    e[`GSF_CE_CLASS] = f % CLASSES;
    e[`GSF_CE_COUNT] = count[14:0];
    e[`GSF_CE_SEQ] = seq[10:0];
    e[`GSF_CE_EPOCH] = epoch[7:0];
    special_q.push_back(e);
    special_kind_q.push_back(kind);
    special_flow_q.push_back(f);
    special_count_q.push_back(count);
  endtask

  // Six sources at 152 of the 165 cells of a jumbo packet, 80 slots free,
  // then a resync with each: the opening reservations let every packet end
  task automatic scenario_jumbo_resync();
    int f;
    int start;
    int res_before;
    bit ready;
    hold_packets = 1;
    for (int src = 0; src < 6; src++) begin
      f = src * CLASSES;
      enqueue(f, 165);
      send_limit[f] = 152;
    end
    start = cycle;
    ready = 0;
    while (!ready && cycle - start < 40000) begin
      run_cycles(1);
      ready = (arrive_q.size() == 0) && (leave_q.size() == 0);
      for (int src = 0; src < 6; src++) if (m_accounted[src*CLASSES] != 152) ready = 0;
    end
    if (!ready) fail("jumbo packets did not reach 152 cells");
    if (free_model != 80) fail($sformatf("%0d slots free, 80 expected", free_model));
    if (unreserved != 2) fail($sformatf("unreserved %0d before the resync", unreserved));
    for (int src = 0; src < 6; src++) begin
      f = src * CLASSES;
      hold_send[f] = 1;
      send_special(3, f, 0, 0, 1);
    end
    run_cycles(50);
    // The sources zero their balances and report 13 cells not yet used
    for (int src = 0; src < 6; src++) begin
      f = src * CLASSES;
      gsrc[f] = consumed[f];
      send_special(4, f, 15'h4000 | 13, 152, 0);
    end
    run_cycles(50);
    if (marks_seen != 6) fail($sformatf("%0d owed counts for 6 state entries", marks_seen));
    for (int src = 0; src < 6; src++)
      for (int c = 0; c < CLASSES; c++) send_special(5, src * CLASSES + c, 0, 152, 2);
    run_cycles(50);
    if (unreserved != 2) fail($sformatf("unreserved %0d after the DONE entries", unreserved));
    res_before = reserve_count;
    for (int src = 0; src < 6; src++) begin
      f = src * CLASSES;
      gsrc[f] = 0;
      dsrc[f] = 0;
      sent[f] = 0;
      returned[f] = 0;
      consumed[f] = 0;
      pkt_end[f].delete();
      enq_end[f] = 0;
      send_limit[f] = -1;
      enqueue(f, 13);
      hold_send[f] = 0;
    end
    drain(40000);
    if (reserve_count != res_before) fail("carried reservation was reserved again");
    for (int src = 0; src < 6; src++)
      if (pkt_fill[src*CLASSES] != 0) fail($sformatf("packet of source %0d did not end", src));
  endtask

  // Six sources hold 990 of the 992 data slots reserved, and a seventh asks
  // for the last 2. A free entry lost in both copies must then find an
  // unreserved slot to take, so that reservations never exceed the free
  // slots. The monitor checks that in every cycle.
  task automatic scenario_lost_free();
    int small_flow;
    small_flow = 6 * CLASSES + 1;
    for (int src = 0; src < 6; src++) begin
      hold_send[src*CLASSES] = 1;
      enqueue(src * CLASSES, 165);
    end
    run_cycles(400);
    for (int src = 0; src < 6; src++)
      if (m_reserved[src*CLASSES] != 165) fail($sformatf("source %0d not reserved", src));
    hold_send[small_flow] = 1;
    enqueue(small_flow, 2);
    run_cycles(200);
    $display("INFO %0d unreserved with 990 cells reserved, %0d reserved for the 2-cell request",
             unreserved, m_reserved[small_flow]);
    if (unreserved + m_reserved[small_flow] != 2)
      fail($sformatf(
           "unreserved %0d with %0d reserved for the 2-cell request",
           unreserved,
           m_reserved[small_flow]
           ));

    // One entry lost, and a second a few cycles later
    lose_next = 1;
    run_cycles(8);
    $display("INFO %0d unreserved after one lost entry, %0d owed", unreserved, dut.lost_owed_reg);
    lose_next = 1;
    run_cycles(8);
    $display("INFO %0d unreserved after two lost entries, %0d owed", unreserved, dut.lost_owed_reg);
    if (dut.lost_owed_reg != 0) fail($sformatf("%0d lost cells owed", dut.lost_owed_reg));

    // The sources send, and the 2-cell request is reserved once space frees
    for (int f = 0; f < n_flows; f++) hold_send[f] = 0;
    drain(40000);
    if (m_reserved[small_flow] != 2) fail("2-cell request not reserved after the drain");
  endtask

  // Two slots are taken without a reservation after the last reservation
  // left its two guard slots, before any slot is freed. The monitor checks
  // reserved cells against the free slots in every cycle.
  //   twice:   two free entries lost in consecutive cycles
  //   reserve: losses on space_lost in the reservation's own cycle and the
  //            next, neither seen by the reservation
  //   late:    a cell with no reservation, then a lost entry
  task automatic scenario_lost_zero();
    string which;
    int last_flow;
    int late_flow;
    int small_flow;
    int last_cells;
    int start;
    bit caught;
    if (!$value$plusargs("case=%s", which)) which = "twice";
    last_flow  = 5 * CLASSES;
    late_flow  = 7 * CLASSES + 2;
    small_flow = 6 * CLASSES + 1;
    for (int f = 0; f < n_flows; f++) hold_send[f] = 1;

    // Five whole reservations, then one that leaves exactly two slots
    for (int src = 0; src < 5; src++) enqueue(src * CLASSES, 165);
    run_cycles(400);
    for (int src = 0; src < 5; src++)
      if (m_reserved[src*CLASSES] != 165) fail($sformatf("source %0d not reserved", src));
    last_cells = unreserved - 2;
    $display("INFO %0d unreserved, last request %0d cells", unreserved, last_cells);
    enqueue(last_flow, last_cells);
    caught = 0;
    start  = cycle;
    while (!caught && cycle - start < 400) begin
      run_cycles(1);
      if (dut.reserve_charge && (dut.s2_flow_reg == last_flow)) begin
        caught = 1;
        if (which == "reserve") begin
          space_lost = 1;
          lose_next  = 1;
        end
      end
    end
    if (!caught) fail("last reservation not seen");
    run_cycles(8);
    if (m_reserved[last_flow] != last_cells) fail("last request not reserved");

    // A one-cell request must wait, because it would leave one slot
    enqueue(small_flow, 1);
    run_cycles(50);
    if (m_reserved[small_flow] != 0) fail("one-cell request took a guard slot");

    if (which == "twice") begin
      lose_next = 1;
      run_cycles(1);
      lose_next = 1;
      run_cycles(8);
    end else if (which == "late") begin
      acct_valid = 1;
      acct_flow = late_flow[FLOW_W-1:0];
      acct_lost = 0;
      late_pending = late_pending + 1;
      run_cycles(4);
      $display("INFO %0d unreserved after the late cell", unreserved);
      lose_next = 1;
      run_cycles(8);
    end
    $display("INFO %0d unreserved, %0d owed, %0d free, %0d reserved and not accounted", unreserved,
             dut.lost_owed_reg, free_model, m_sum_held);
    if (unreserved != 0) fail($sformatf("unreserved %0d, 0 expected", unreserved));
    if (dut.lost_owed_reg != 0) fail($sformatf("%0d cells owed", dut.lost_owed_reg));
    if (dut.reserve_pick_valid || dut.retry_go) fail("reservation with no unreserved space");

    // The late cell is output, and every source sends
    if (which == "late") begin
      event_t e;
      e.flow = late_flow;
      e.lost = 0;
      e.when = cycle;
      output_q.push_back(e);
    end
    for (int f = 0; f < n_flows; f++) hold_send[f] = 0;
    drain(40000);
  endtask

  task automatic scenario_resync();
    int f;
    int g;
    int granted_before;
    int unres_before;
    int res_before;
    f = 5 * CLASSES + 2;
    g = 5 * CLASSES + 3;
    hold_send[f] = 1;
    hold_send[g] = 1;
    enqueue(f, 100);
    enqueue(g, 40);
    run_cycles(300);
    if (m_reserved[f] != 100 || m_reserved[g] != 40) fail("reservations before the resync");
    granted_before = m_granted[f];
    // FREEZE: the cells granted before it drain, and no further grant
    // goes to the source although its reservation is open
    send_special(3, f - 2, 0, 0, 1);
    run_cycles(20);
    hold_send[f] = 0;
    for (int k = 0; k < 600; k++) begin
      if (dut.out_push && (dut.s2_flow_reg / CLASSES == 5)) fail("grant to a frozen source");
      run_cycles(1);
    end
    hold_send[f] = 1;
    if (m_accounted[f] != 64 || m_granted[f] != 64)
      fail("cells granted before the FREEZE did not drain");
    // The source zeroes its balance and keeps its queue, STATE valid for f,
    // and for g it reports a reset with no state.
    send_special(4, f, 15'h4000 | 36, 0, 0);
    send_special(4, g, 0, 0, 0);
    run_cycles(20);
    unres_before = unreserved;
    res_before   = reserve_count;
    send_special(5, f, 0, 77, 1);
    send_special(5, g, 0, 91, 1);
    run_cycles(20);
    if (unreserved != unres_before + 40)
      fail($sformatf("no-state DONE released %0d, expected 40", unreserved - unres_before));
    // New epoch: f asks again for its 36 queued cells against the carried
    // reservation, g has lost its queue
    gsrc[f] = 0;
    dsrc[f] = 0;
    sent[f] = 0;
    returned[f] = 0;
    consumed[f] = 0;
    pkt_end[f].delete();
    enq_end[f] = 0;
    enqueue(f, 36);
    hold_send[f] = 0;
    gsrc[g] = 0;
    dsrc[g] = 0;
    sent[g] = 0;
    returned[g] = 0;
    consumed[g] = 0;
    pkt_end[g].delete();
    enq_end[g]   = 0;
    hold_send[g] = 0;
    run_cycles(2000);
    if (reserve_count != res_before) fail("carried reservation was reserved again");
    if (m_granted[f] != 36)
      fail($sformatf("new epoch granted %0d of the 36 carried cells", m_granted[f]));
    drain(20000);
  endtask

  // Arrivals at the resequencer's limit of one write-back every two cycles,
  // in bursts of eight, and leaves that bunch into runs of one pulse per
  // cycle for as long as leave_ready allows. Flows alternate and a third of
  // the cells are lost, so nearly every leave pulse starts a new entry.
  task automatic scenario_event_rate();
    int stalls;
    int leaves;
    int both;
    int deepest;
    both = 0;
    deepest = 0;
    acct_burst = 8;
    leave_burst = 16;
    leave_spread = 300;
    sends_per_cycle = 2;
    fabric_delay = 4;
    loss_permille = 330;
    stalls = 0;
    leaves = 0;
    repeat (30000) begin
      for (int k = 0; k < 4; k++) begin
        int f;
        f = $urandom_range(FLOWS - 1);
        if (queued(f) < 24) enqueue(f, 1 + $urandom_range(7));
      end
      run_cycles(1);
      if (leave_valid) leaves++;
      if (leave_valid && acct_valid && !acct_lost) both++;
      if (dut.u_leave_q.fifo_count > deepest) deepest = dut.u_leave_q.fifo_count;
      if (!leave_open && leave_q.size() > 0 && leave_q[0].when <= cycle) stalls++;
    end
    $display(
        "INFO %0d leave pulses, %0d with an arrival, %0d cycles with a leave held back, FIFO up to %0d",
        leaves, both, stalls, deepest);
    if (leaves < 5000) fail($sformatf("only %0d leave pulses", leaves));
    drain(60000);
  endtask

  // A flow still has 56 cells in its window, owed to release, when its
  // resync ends. The grants of the new epoch must leave their entries
  // free, so the cells in the window, in flight and granted but not sent
  // never pass 64 while those cells are held.
  task automatic scenario_done_owed();
    int f;
    int src;
    int start;
    int span;
    int worst;
    src = 3;
    f = src * CLASSES + 1;
    hold_leave[f] = 1;
    enqueue(f, 56);
    start = cycle;
    while (m_accounted[f] != 56 && cycle - start < 4000) run_cycles(1);
    if (m_accounted[f] != 56) fail("cells not accounted before the resync");
    hold_send[f] = 1;
    send_special(3, f, 0, 0, 1);
    run_cycles(20);
    gsrc[f] = consumed[f];
    send_special(4, f, 15'h4000, 56, 0);
    run_cycles(20);
    for (int c = 0; c < CLASSES; c++) send_special(5, src * CLASSES + c, 0, 56, 2);
    run_cycles(20);
    gsrc[f] = 0;
    dsrc[f] = 0;
    sent[f] = 0;
    returned[f] = 0;
    consumed[f] = 0;
    pkt_end[f].delete();
    enq_end[f] = 0;
    enqueue(f, 64);
    hold_send[f] = 0;
    worst = 0;
    repeat (3000) begin
      run_cycles(1);
      if (dut.out_push && (dut.s2_op_reg == 4'd5) && (dut.s2_flow_reg == f)) begin
        span = dut.new_granted - consumed[f];
        foreach (leave_q[i]) if (leave_q[i].flow == f) span++;
        foreach (arrive_q[i]) if (arrive_q[i].flow == f) span++;
        if (span > worst) worst = span;
        if (span > 64)
          fail($sformatf(
               "grant to %0d with %0d cells in the window, in flight or not sent",
               dut.new_granted,
               span
               ));
      end
    end
    $display("INFO %0d cells granted in the new epoch while 56 were owed, widest span %0d",
             m_granted[f], worst);
    if (m_granted[f] == 0) fail("no grant in the new epoch");
    hold_leave[f] = 0;
    drain(40000);
    if (m_granted[f] != 64) fail($sformatf("new epoch granted %0d of 64 cells", m_granted[f]));
  endtask

  // Reset in mid-traffic: the scheduler initializes again, takes no entry
  // until init_done, and then works from a clean state.
  task automatic scenario_reset();
    age_time = 300;
    repeat (3000) begin
      if ($urandom_range(999) < 12) enqueue($urandom_range(FLOWS - 1), 1 + $urandom_range(60));
      run_cycles(1);
    end
    @(negedge clk);
    rst_n = 0;
    ce_in_valid = 0;
    acct_valid = 0;
    leave_valid = 0;
    space_cells = 0;
    arrive_q.delete();
    leave_q.delete();
    output_q.delete();
    pending_ce.delete();
    pending_ops.delete();
    special_q.delete();
    special_kind_q.delete();
    special_flow_q.delete();
    special_count_q.delete();
    reset_model();
    repeat (3) @(negedge clk);
    rst_n = 1;
    // An entry offered in the first cycle after reset waits for init_done
    enqueue(9 * CLASSES + 1, 30);
    ce_in = make_entry(1, 9 * CLASSES + 1, 30, 0);
    ce_in_valid = 1;
    ce_kind = 1;
    ce_flow_sel = 9 * CLASSES + 1;
    ce_count = 30;
    ce_point = 0;
    dsrc[9*CLASSES+1] = 30;
    @(posedge clk);
    if (ce_in_ready || init_done) fail("entry taken before initialization");
    if (unreserved != DATA_CELLS) fail("unreserved not restored by reset");
    while (!init_done) begin
      @(posedge clk);
      if (ce_in_ready && !init_done) fail("entry taken before init_done");
    end
    repeat (2000) begin
      if ($urandom_range(999) < 12) enqueue($urandom_range(FLOWS - 1), 1 + $urandom_range(60));
      run_cycles(1);
    end
    drain(40000);
  endtask

  // ----------------------------------------------------------------------------
  // Main
  // ----------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "random";
    n_flows = FLOWS;
    n_classes = CLASSES;
    n_nodes = NODES;
    cycle = 0;
    failures = 0;
    rst_n = 0;
    cfg_enable = 1;
    cfg_shaper_rate = 0;
    cfg_shaper_burst = 16'd64;
    cfg_class_weight = {CLASSES{8'd1}};
    cfg_refresh_time = 0;
    ce_in_valid = 0;
    ce_in = '0;
    ce_out_ready = 1;
    acct_valid = 0;
    acct_flow = 0;
    acct_lost = 0;
    leave_valid = 0;
    leave_flow = 0;
    space_cells = 0;
    space_lost = 0;
    ce_turn = 0;
    ce_taken = 0;
    send_turn = 0;
    acct_tokens = 0;
    leave_tokens = 0;
    acct_burst = 6;
    leave_burst = 6;
    leave_spread = 12;
    sends_per_cycle = 1;
    age_time = 0;
    loss_permille = 0;
    fabric_delay = 20;
    output_gap = 1;
    reset_model();
    repeat (5) @(negedge clk);
    rst_n = 1;
    while (!init_done) @(negedge clk);
    case (scenario)
      "random":  scenario_random();
      "hold":    scenario_hold();
      "shaper":  scenario_shaper();
      "shaper_depth": scenario_shaper_depth();
      "weights": scenario_weights();
      "fair":    scenario_fair();
      "refresh": scenario_refresh();
      "return":  scenario_return();
      "resync":  scenario_resync();
      "jumbo_resync": scenario_jumbo_resync();
      "lost_free": scenario_lost_free();
      "lost_zero": scenario_lost_zero();
      "reset":   scenario_reset();
      "event_rate": scenario_event_rate();
      "done_owed": scenario_done_owed();
      default:   fail({"unknown scenario ", scenario});
    endcase
    if (failures == 0) $display("TEST PASS egr_sched_%s", scenario);
    else $display("TEST FAIL egr_sched_%s: %s", scenario, first_error);
    $finish;
  end

endmodule
