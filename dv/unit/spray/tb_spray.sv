// ============================================================================
// tb_spray.sv
// Spray testbench with transmitter models and a reference choice
// ============================================================================
`timescale 1ns / 1ps
`include "gsf_defs.vh"

module tb_spray;

`ifdef GSF_TB_LARGE
  localparam NODES = 64;
  localparam LINKS = 6;
`else
  localparam NODES = 16;
  localparam LINKS = 4;
`endif
  localparam DW = `GSF_IDESC_W;
  localparam MW = `GSF_MASK_W;
  localparam HORIZON = `GSF_SPRAY_HORIZON;
  localparam WATCHDOG_CYCLES = 200000;

  // ----------------------------------------------------------------------------
  // Device under test
  // ----------------------------------------------------------------------------
  reg                 clk;
  reg                 rst_n;
  reg  [   LINKS-1:0] link_admit;
  reg  [NODES*MW-1:0] peer_mask;
  reg                 s_data_valid;
  wire                s_data_ready;
  reg  [      DW-1:0] s_data_desc;
  reg                 s_ctrl_valid;
  wire                s_ctrl_ready;
  reg  [      DW-1:0] s_ctrl_desc;
  reg                 s_back_valid;
  wire                s_back_ready;
  reg  [      DW-1:0] s_back_desc;
  wire [   LINKS-1:0] m_tx_valid;
  reg  [   LINKS-1:0] m_tx_ready;
  wire [      DW-1:0] m_tx_desc;
  wire                m_free_valid;
  reg                 m_free_ready;
  wire [        10:0] m_free_slot;
  wire                m_free_ctrl;
  reg  [ LINKS*5-1:0] tx_start_wait;
  wire [   NODES-1:0] dest_unreachable;
  wire                ctrl_held;
  wire                ctrl_discard;

  gsf_spray #(
      .NODES(NODES),
      .LINKS(LINKS)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .link_admit      (link_admit),
      .peer_mask       (peer_mask),
      .s_data_valid    (s_data_valid),
      .s_data_ready    (s_data_ready),
      .s_data_desc     (s_data_desc),
      .s_ctrl_valid    (s_ctrl_valid),
      .s_ctrl_ready    (s_ctrl_ready),
      .s_ctrl_desc     (s_ctrl_desc),
      .s_back_valid    (s_back_valid),
      .s_back_ready    (s_back_ready),
      .s_back_desc     (s_back_desc),
      .m_tx_valid      (m_tx_valid),
      .m_tx_ready      (m_tx_ready),
      .m_tx_desc       (m_tx_desc),
      .m_free_valid    (m_free_valid),
      .m_free_ready    (m_free_ready),
      .m_free_slot     (m_free_slot),
      .m_free_ctrl     (m_free_ctrl),
      .tx_start_wait   (tx_start_wait),
      .dest_unreachable(dest_unreachable),
      .ctrl_held       (ctrl_held),
      .ctrl_discard    (ctrl_discard)
  );

  // ----------------------------------------------------------------------------
  // Clock, watchdog, failure reporting
  // ----------------------------------------------------------------------------
  string scenario;
  int    cycle;
  int    errors;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST FAIL tb_spray_%s: watchdog after %0d cycles", scenario, cycle);
      $finish;
    end
  end

  task automatic fail(input string why);
    if (errors == 0) $display("TEST FAIL tb_spray_%s: %s (cycle %0d)", scenario, why, cycle);
    errors++;
    $finish;
  endtask

  // ----------------------------------------------------------------------------
  // Transmitter models
  // ----------------------------------------------------------------------------
  // A transmitter sends a cell in 16 cycles and holds one waiting descriptor.
  // Its start wait counts the cell in progress, the waiting one and a few
  // cycles of link control words.
  int busy_until[LINKS];
  bit waiting[LINKS];
  int extra[LINKS];
  int jitter;
  bit force_ready;
  int ready_drop;
  int free_drop;
  int sent_on[LINKS];
  int ctrl_zero_mask[LINKS];

  function automatic int wait_of(input int i);
    int w = 0;
    if (busy_until[i] > cycle) w = busy_until[i] - cycle;
    if (waiting[i]) w += 16;
    w += extra[i];
    if (!link_admit[i]) w = 31;
    return w > 31 ? 31 : w;
  endfunction

  // ----------------------------------------------------------------------------
  // Sources
  // ----------------------------------------------------------------------------
  bit [DW-1:0] data_q [$];
  bit [DW-1:0] ctrl_q [$];
  bit [DW-1:0] back_q [$];
  bit [DW-1:0] offered[$];  // taken from a source, not yet handed
  int          tag;

  function automatic bit [DW-1:0] make_desc(input int dest, input bit ctrl);
    bit [DW-1:0] d = '0;
    d[`GSF_ID_SLOT] = tag[10:0];
    d[`GSF_ID_FSEQ] = tag[21:11];
    d[`GSF_ID_DEST] = dest;
    d[`GSF_ID_CTRL] = ctrl;
    tag++;
    return d;
  endfunction

  // ----------------------------------------------------------------------------
  // Reference choice
  // ----------------------------------------------------------------------------
  int          rr_ptr;
  int          withdrawals;
  bit          expect_offer;
  int          expect_link;
  bit [DW-1:0] expect_desc;
  bit          orphan;
  bit [DW-1:0] orphan_desc;
  bit          last_unreachable[NODES];

  // Discarded descriptor waiting for the release port
  bit          discard;
  bit [DW-1:0] discard_desc;
  int          discards;
  int          discards_ctrl;

  // Fate of control cells from the control source. The output register
  // holds one of them while out_fresh is set.
  bit          out_fresh;
  int          fresh_taken;
  int          fresh_sent;
  int          fresh_dropped;

  // Input skid registers, by source: control, handed back, data
  bit          skid_valid[3];
  bit [DW-1:0] skid_desc [3];

  function automatic bit [LINKS-1:0] usable(input bit [DW-1:0] d, input bit [LINKS-1:0] handing);
    bit [LINKS-1:0] u;
    int dest = d[`GSF_ID_DEST];
    bit any_plane = 1'b0;
    for (int i = 0; i < LINKS; i++) if (peer_mask[dest*MW+i]) any_plane = 1'b1;
    for (int i = 0; i < LINKS; i++) begin
      u[i] = link_admit[i] && m_tx_ready[i] && !handing[i] && (tx_start_wait[i*5+:5] <= HORIZON)
          && (peer_mask[dest*MW+i] || (d[`GSF_ID_CTRL] && !any_plane));
    end
    return u;
  endfunction

  // No admitted link may carry the cell. A control cell waits instead while
  // no link is admitted at all.
  function automatic bit dead(input bit [DW-1:0] d);
    int dest = d[`GSF_ID_DEST];
    bit any_plane = 1'b0;
    bit reach = 1'b0;
    for (int i = 0; i < LINKS; i++) if (peer_mask[dest*MW+i]) any_plane = 1'b1;
    for (int i = 0; i < LINKS; i++)
      if (link_admit[i] && (peer_mask[dest*MW+i] || (d[`GSF_ID_CTRL] && !any_plane))) reach = 1'b1;
    return !reach && (!d[`GSF_ID_CTRL] || link_admit != 0);
  endfunction

  function automatic int choose(input bit [LINKS-1:0] u);
    int best = 32;
    int pick = -1;
    for (int i = 0; i < LINKS; i++)
    if (u[i] && tx_start_wait[i*5+:5] < best) best = tx_start_wait[i*5+:5];
    for (int k = 0; k < LINKS; k++) begin
      int i = (rr_ptr + k) % LINKS;
      if (pick < 0 && u[i] && tx_start_wait[i*5+:5] == best) pick = i;
    end
    return pick;
  endfunction

  // Sampled at every rising edge, before the design's registers move
  always @(posedge clk) begin
    if (rst_n) check_edge();
  end

  task automatic check_edge();
    bit [LINKS-1:0] handing = m_tx_valid;
    bit handed = |(m_tx_valid & m_tx_ready);
    bit reg_free;
    bit [LINKS-1:0] u_orphan;
    bit [LINKS-1:0] u_ctrl;
    bit [LINKS-1:0] u_back;
    bit [LINKS-1:0] u_data;
    int src = -1;
    bit [DW-1:0] d;
    bit in_valid[3];
    bit [DW-1:0] in_desc[3];
    bit cand_valid[3];
    bit [DW-1:0] cand_desc[3];
    bit withdrawing;
    bit freed;
    bit new_discard;

    // A control cell from the control source is held until it is handed on
    // or freed, and flagged while it waits to be freed
    if (ctrl_held != (skid_valid[0] || (out_fresh && ((m_tx_valid != 0) || orphan || discard))))
      fail($sformatf("ctrl_held %0b wrong", ctrl_held));
    if (ctrl_discard != (discard && out_fresh))
      fail($sformatf("ctrl_discard %0b wrong", ctrl_discard));
    if (handed && out_fresh) fresh_sent++;
    if (discard && m_free_ready && out_fresh) fresh_dropped++;

    // The discard made earlier, until the release port takes it
    if (m_free_valid != discard) fail($sformatf("m_free_valid %0b, expected %0b", m_free_valid,
                                                discard));
    if (discard && (m_free_slot != discard_desc[`GSF_ID_SLOT] ||
                    m_free_ctrl != discard_desc[`GSF_ID_CTRL]))
      fail("discarded descriptor differs");
    freed = discard && m_free_ready;
    if (freed) begin
      discards++;
      if (discard_desc[`GSF_ID_CTRL]) discards_ctrl++;
    end
    new_discard = 1'b0;

    // The offer made by the last choice
    if (expect_offer) begin
      if (m_tx_valid != (1 << expect_link))
        fail($sformatf("offer on %b, expected link %0d", m_tx_valid, expect_link));
      if (m_tx_desc != expect_desc) fail("offered descriptor differs");
      expect_offer = 1'b0;
    end

    // Reachability, registered one cycle
    for (int n = 0; n < NODES; n++) begin
      bit none = 1'b1;
      for (int i = 0; i < LINKS; i++) if (link_admit[i] && peer_mask[n*MW+i]) none = 1'b0;
      if (cycle > 2 && dest_unreachable[n] != last_unreachable[n])
        fail($sformatf("dest_unreachable[%0d] wrong", n));
      last_unreachable[n] = none;
    end

    // Hand-over to a transmitter
    for (int i = 0; i < LINKS; i++) begin
      if (m_tx_valid[i] && m_tx_ready[i]) begin
        int hit = -1;
        foreach (offered[k]) if (offered[k] == m_tx_desc) hit = k;
        if (hit < 0) fail("descriptor handed twice or never taken");
        else offered.delete(hit);
        if (!peer_mask[m_tx_desc[`GSF_ID_DEST]*MW+i] && !m_tx_desc[`GSF_ID_CTRL])
          fail("data cell on a plane its destination lacks");
        if (m_tx_desc[`GSF_ID_CTRL] && m_tx_desc[`GSF_ID_DEST] == 2) ctrl_zero_mask[i]++;
        waiting[i] = 1'b1;
        sent_on[i]++;
      end
    end

    // Readies come from the skid registers, and a source is taken when ready
    in_valid = '{s_ctrl_valid, s_back_valid, s_data_valid};
    in_desc  = '{s_ctrl_desc, s_back_desc, s_data_desc};
    if (s_ctrl_ready != !skid_valid[0]) fail("s_ctrl_ready differs from the skid state");
    if (s_back_ready != !skid_valid[1]) fail("s_back_ready differs from the skid state");
    if (s_data_ready != !skid_valid[2]) fail("s_data_ready differs from the skid state");
    for (int x = 0; x < 3; x++) begin
      cand_valid[x] = skid_valid[x] || in_valid[x];
      cand_desc[x]  = skid_valid[x] ? skid_desc[x] : in_desc[x];
    end
    if (in_valid[0] && !skid_valid[0]) begin
      void'(ctrl_q.pop_front());
      fresh_taken++;
    end
    if (in_valid[1] && !skid_valid[1]) void'(back_q.pop_front());
    if (in_valid[2] && !skid_valid[2]) void'(data_q.pop_front());

    // Withdrawal from a link that left admission
    withdrawing = !orphan && (handing != 0) && !handed && ((handing & ~link_admit) != 0);
    if (withdrawing) begin
      orphan = 1'b1;
      orphan_desc = m_tx_desc;
      withdrawals++;
    end

    // Expected choice this cycle
    reg_free = (handing == 0 && !orphan && !discard) || handed || freed;
    u_orphan = usable(orphan_desc, handing);
    u_ctrl   = usable(cand_desc[0], handing);
    u_back   = usable(cand_desc[1], handing);
    u_data   = usable(cand_desc[2], handing);
    if (withdrawing) begin
      src = -1;
    end else if (orphan) begin
      if (u_orphan != 0) src = 3;
      else if (dead(orphan_desc)) begin
        foreach (offered[k]) if (offered[k] == orphan_desc) begin
          offered.delete(k);
          break;
        end
        orphan = 1'b0;
        new_discard = 1'b1;
        discard_desc = orphan_desc;
      end
    end else if (reg_free) begin
      if (cand_valid[0] && (u_ctrl != 0 || dead(cand_desc[0]))) src = 0;
      else if (cand_valid[1] && (u_back != 0 || dead(cand_desc[1]))) src = 1;
      else if (cand_valid[2] && (u_data != 0 || dead(cand_desc[2]))) src = 2;
    end
    if (src >= 0 && src < 3) out_fresh = (src == 0);
    if (src >= 0 && src < 3 && (src == 0 ? u_ctrl : src == 1 ? u_back : u_data) == 0) begin
      new_discard = 1'b1;
      discard_desc = cand_desc[src];
    end else if (src >= 0) begin
      bit [LINKS-1:0] u = src == 0 ? u_ctrl : src == 1 ? u_back : src == 2 ? u_data : u_orphan;
      d = src == 3 ? orphan_desc : cand_desc[src];
      expect_link = choose(u);
      if (tx_start_wait[expect_link*5+:5] > HORIZON) fail("choice beyond the horizon");
      rr_ptr = (expect_link + 1) % LINKS;
      expect_desc = d;
      expect_offer = 1'b1;
      if (src != 3) offered.push_back(d);
      orphan = 1'b0;
    end

    discard = (discard && !freed) || new_discard;

    // A source taken but not placed waits in its skid register
    for (int x = 0; x < 3; x++) begin
      skid_valid[x] = cand_valid[x] && (src != x);
      if (skid_valid[x]) skid_desc[x] = cand_desc[x];
    end
  endtask

  // ----------------------------------------------------------------------------
  // Drive, at the falling edge
  // ----------------------------------------------------------------------------
  task automatic drive();
    @(negedge clk);
    for (int i = 0; i < LINKS; i++) begin
      if (waiting[i] && busy_until[i] <= cycle) begin
        waiting[i] = 1'b0;
        busy_until[i] = cycle + 16;
      end
      extra[i] = jitter ? ($urandom % (jitter + 1)) : 0;
      tx_start_wait[i*5+:5] = wait_of(i);
      m_tx_ready[i] = !waiting[i] && (link_admit[i] || force_ready)
          && (($urandom % 100) >= ready_drop);
    end
    m_free_ready = ($urandom % 100) >= free_drop;
    s_ctrl_valid = ctrl_q.size() > 0;
    if (s_ctrl_valid) s_ctrl_desc = ctrl_q[0];
    s_back_valid = back_q.size() > 0;
    if (s_back_valid) s_back_desc = back_q[0];
    s_data_valid = data_q.size() > 0;
    if (s_data_valid) s_data_desc = data_q[0];
  endtask

  task automatic run(input int n);
    repeat (n) drive();
  endtask

  task automatic drain(input int limit);
    int n = 0;
    while ((data_q.size() > 0 || ctrl_q.size() > 0 || back_q.size() > 0 || offered.size() > 0 ||
            skid_valid[0] || skid_valid[1] || skid_valid[2] || discard) && n < limit) begin
      drive();
      n++;
    end
    if (n >= limit) fail("descriptors not placed");
  endtask

  // ----------------------------------------------------------------------------
  // Scenarios
  // ----------------------------------------------------------------------------
  // Every link idle and equal: the choice rotates over the links
  task automatic run_ties();
    for (int k = 0; k < 40 * LINKS; k++) data_q.push_back(make_desc(k % NODES, 1'b0));
    drain(4000);
    for (int i = 1; i < LINKS; i++) begin
      if (sent_on[i] < sent_on[0] - 1 || sent_on[i] > sent_on[0] + 1)
        fail("ties not shared round-robin");
    end
  endtask

  // A plane missing in a destination's mask is never used for it
  task automatic run_planes();
    for (int n = 0; n < NODES; n++)
      peer_mask[n*MW+:MW] = (n % 3 == 0) ? 6'b000001 : (n % 3 == 1) ? 6'b111110 : 6'b0;
    run(3);
    for (int n = 0; n < NODES; n++)
      if (dest_unreachable[n] != (n % 3 == 2)) fail("unreachable flag");
    for (int k = 0; k < 300; k++)
      data_q.push_back(make_desc((k % (NODES / 3)) * 3 + (k % 2), 1'b0));
    drain(20000);
    // Control cells toward a peer with no plane yet may use any link
    for (int k = 0; k < 40; k++) ctrl_q.push_back(make_desc(2, 1'b1));
    drain(4000);
    for (int i = 0; i < LINKS; i++)
      if (ctrl_zero_mask[i] == 0) fail("control cell kept off a link");
    // Link 0 leaves admission: destinations reached only on plane 0 go
    link_admit[0] = 1'b0;
    run(3);
    for (int n = 0; n < NODES; n++)
      if (dest_unreachable[n] != (n % 3 != 1)) fail("unreachable after removal");
    link_admit[0] = 1'b1;
  endtask

  // No link within the horizon: nothing is handed until one is
  task automatic run_horizon();
    int start_cycle;
    jitter = 0;
    for (int i = 0; i < LINKS; i++) begin
      busy_until[i] = cycle + 40;
    end
    data_q.push_back(make_desc(1, 1'b0));
    run(20);
    if (offered.size() != 0) fail("handed beyond the horizon");
    start_cycle = cycle;
    drain(100);
    if (cycle - start_cycle < 4) fail("handed too early");
  endtask

  // Control ahead of handed-back ahead of data
  task automatic run_priority();
    for (int k = 0; k < 200; k++) begin
      data_q.push_back(make_desc($urandom % NODES, 1'b0));
      if (k % 3 == 0) ctrl_q.push_back(make_desc($urandom % NODES, 1'b1));
      if (k % 5 == 0) back_q.push_back(make_desc($urandom % NODES, 1'b0));
    end
    drain(40000);
  endtask

  // A link leaves admission while its offer waits: the cell is placed again
  task automatic run_withdraw();
    force_ready = 1'b0;
    ready_drop  = 50;
    for (int k = 0; k < 4000; k++) begin
      if (data_q.size() < 4) data_q.push_back(make_desc($urandom % NODES, 1'b0));
      if (($urandom % 100) < 10) link_admit[$urandom%LINKS] ^= 1'b1;
      if (link_admit == 0) link_admit[0] = 1'b1;
      drive();
    end
    link_admit = '1;
    ready_drop = 0;
    drain(20000);
  endtask

  // A destination that no admitted link reaches: its cells are discarded at
  // once and the cells of other destinations behind them go on
  task automatic run_unreachable();
    int expected;
    int expected_ctrl;
    free_drop = 30;
    peer_mask[1*MW+:MW] = 6'b000001;
    peer_mask[2*MW+:MW] = 6'b0;
    link_admit[0] = 1'b0;
    run(3);
    expected = 0;
    expected_ctrl = 0;
    for (int k = 0; k < 120; k++) begin
      data_q.push_back(make_desc((k % 2) ? 1 : 3 + k % (NODES - 3), 1'b0));
      expected += k % 2;
      if (k % 4 == 0) begin
        ctrl_q.push_back(make_desc(1, 1'b1));
        ctrl_q.push_back(make_desc(2, 1'b1));
        expected += 1;
        expected_ctrl += 1;
      end
      if (k % 10 == 0) begin
        back_q.push_back(make_desc(1, 1'b0));
        expected += 1;
      end
    end
    drain(20000);
    if (discards != expected || discards_ctrl != expected_ctrl)
      fail($sformatf("%0d discards (%0d control), expected %0d (%0d)", discards, discards_ctrl,
                     expected, expected_ctrl));

    // With no link admitted a control cell waits and a data cell goes
    link_admit = '0;
    run(3);
    ctrl_q.push_back(make_desc(4, 1'b1));
    data_q.push_back(make_desc(4, 1'b0));
    run(40);
    if (discards != expected + 1) fail("data cell kept with no link admitted");
    if (!skid_valid[0] && ctrl_q.size() == 0 && offered.size() == 0)
      fail("control cell lost with no link admitted");
    link_admit[2] = 1'b1;
    drain(2000);
    if (discards != expected + 1) fail("control cell discarded once a link was admitted");

    // A descriptor withdrawn from the last link of its destination
    link_admit = '1;
    force_ready = 1'b0;
    peer_mask[1*MW+:MW] = 6'b000010;
    for (int k = 0; k < 400; k++) begin
      if (data_q.size() < 4) data_q.push_back(make_desc(k % 3, 1'b0));
      if (k % 50 == 10) link_admit[1] = 1'b0;
      if (k % 50 == 30) link_admit[1] = 1'b1;
      ready_drop = (k % 50 >= 5 && k % 50 < 12) ? 100 : 0;
      drive();
    end
    ready_drop = 0;
    link_admit = '1;
    drain(20000);
    free_drop = 0;
  endtask

  // Control cells from the control source and handed back, to destinations
  // that links reach and to one that none reaches, while links leave and
  // rejoin admission. Every control cell from the control source is handed
  // on or freed exactly once, and handed-back ones are never reported.
  task automatic run_fate();
    int dead_fresh;
    free_drop = 40;
    ready_drop = 20;
    peer_mask[1*MW+:MW] = 6'b000001;
    link_admit[0] = 1'b0;
    run(3);
    dead_fresh = 0;
    for (int k = 0; k < 300; k++) begin
      if (k % 3 == 0) begin
        ctrl_q.push_back(make_desc((k % 2) ? 1 : 4, 1'b1));
        dead_fresh += k % 2;
      end
      if (k % 7 == 0) back_q.push_back(make_desc((k % 2) ? 1 : 5, 1'b1));
      data_q.push_back(make_desc(3 + k % 4, 1'b0));
    end
    drain(40000);
    if (fresh_dropped != dead_fresh)
      fail($sformatf("%0d control cells reported discarded, expected %0d", fresh_dropped,
                     dead_fresh));
    if (fresh_sent + fresh_dropped != fresh_taken)
      fail($sformatf("%0d control cells taken, %0d handed on and %0d discarded", fresh_taken,
                     fresh_sent, fresh_dropped));

    // Links leave and rejoin admission while control cells wait on them
    force_ready = 1'b0;
    for (int k = 0; k < 3000; k++) begin
      if (ctrl_q.size() < 2 && ($urandom % 100) < 20)
        ctrl_q.push_back(make_desc($urandom % NODES, 1'b1));
      if (back_q.size() < 2 && ($urandom % 100) < 5)
        back_q.push_back(make_desc($urandom % NODES, 1'b1));
      if (data_q.size() < 4) data_q.push_back(make_desc($urandom % NODES, 1'b0));
      if (($urandom % 100) < 5) link_admit[$urandom%LINKS] ^= 1'b1;
      drive();
    end
    link_admit = '1;
    ready_drop = 0;
    free_drop = 0;
    drain(20000);
    run(4);
    if (ctrl_held) fail("ctrl_held set with the unit empty");
    if (fresh_sent + fresh_dropped != fresh_taken)
      fail($sformatf("%0d control cells taken, %0d handed on and %0d discarded", fresh_taken,
                     fresh_sent, fresh_dropped));
  endtask

  // Random load, masks, admission and jitter
  task automatic run_random();
    jitter = 3;
    force_ready = 1'b1;
    for (int k = 0; k < 20000; k++) begin
      if (data_q.size() < 4 && ($urandom % 100) < 60)
        data_q.push_back(make_desc($urandom % NODES, 1'b0));
      if (ctrl_q.size() < 2 && ($urandom % 100) < 5)
        ctrl_q.push_back(make_desc($urandom % NODES, 1'b1));
      if (back_q.size() < 2 && ($urandom % 1000) < 5)
        back_q.push_back(make_desc($urandom % NODES, 1'b0));
      if (($urandom % 1000) < 2) peer_mask[($urandom%NODES)*MW+($urandom%LINKS)] ^= 1'b1;
      if (($urandom % 1000) < 2) link_admit[$urandom%LINKS] ^= 1'b1;
      drive();
    end
    link_admit = '1;
    peer_mask  = '1;
    drain(20000);
  endtask

  // ----------------------------------------------------------------------------
  // Main
  // ----------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "random";
    cycle = 0;
    errors = 0;
    tag = 0;
    rr_ptr = 0;
    withdrawals = 0;
    expect_offer = 1'b0;
    orphan = 1'b0;
    orphan_desc = '0;
    jitter = 0;
    force_ready = 1'b0;
    ready_drop = 0;
    free_drop = 0;
    discard = 1'b0;
    discard_desc = '0;
    discards = 0;
    discards_ctrl = 0;
    out_fresh = 1'b0;
    fresh_taken = 0;
    fresh_sent = 0;
    fresh_dropped = 0;
    m_free_ready = 1'b1;
    rst_n = 1'b0;
    link_admit = '1;
    peer_mask = '1;
    s_data_valid = 1'b0;
    s_ctrl_valid = 1'b0;
    s_back_valid = 1'b0;
    s_data_desc = '0;
    s_ctrl_desc = '0;
    s_back_desc = '0;
    m_tx_ready = '1;
    tx_start_wait = '0;
    for (int i = 0; i < LINKS; i++) begin
      busy_until[i] = 0;
      waiting[i] = 1'b0;
      extra[i] = 0;
      sent_on[i] = 0;
      ctrl_zero_mask[i] = 0;
    end
    for (int n = 0; n < NODES; n++) last_unreachable[n] = 1'b0;
    for (int x = 0; x < 3; x++) skid_valid[x] = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    case (scenario)
      "ties":     run_ties();
      "planes":   run_planes();
      "horizon":  run_horizon();
      "priority": run_priority();
      "withdraw": run_withdraw();
      "random":   run_random();
      "unreachable": run_unreachable();
      "fate":     run_fate();
      default:    fail("unknown scenario");
    endcase
    if (scenario == "withdraw" && withdrawals == 0) fail("no offer was withdrawn");
    if (errors == 0) $display("TEST PASS tb_spray_%s", scenario);
    $finish;
  end

endmodule
