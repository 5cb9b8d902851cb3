// ============================================================================
// tb_seg.sv
// Segmenter unit test against a packet model
// ============================================================================
`include "gsf_defs.vh"

module tb_seg #(
    parameter NODES      = 16,
    parameter CLASSES    = 4,
    parameter IBUF_CELLS = 1024,
    parameter NAME       = "seg"
);

  localparam VOQS = NODES * CLASSES;
  localparam VOQ_W = $clog2(VOQS);
  localparam SW = `GSF_SLOT_W;
  localparam CTRL_SLOTS = `GSF_CTRL_SLOTS;
  localparam DATA_SLOTS = IBUF_CELLS - CTRL_SLOTS;
  localparam WATCHDOG = 2000000;

  // Expected outcomes
  localparam OUT_OK = 0;
  localparam OUT_RUNT = 1;
  localparam OUT_GIANT = 2;
  localparam OUT_DEST = 3;
  localparam OUT_REFUSED = 4;
  localparam OUT_OK_OR_NOBUF = 5;

  // ----------------------------------------------------------------------------
  // Clock, reset and DUT
  // ----------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  logic                    cfg_enable;
  logic                    init_done;
  logic                    s_axis_tvalid;
  logic                    s_axis_tready;
  logic [            63:0] s_axis_tdata;
  logic [             7:0] s_axis_tkeep;
  logic                    s_axis_tlast;
  logic [ `GSF_NODE_W-1:0] s_axis_tdest;
  logic [`GSF_CLASS_W-1:0] s_axis_tuser;
  logic                    adm_req_valid;
  logic                    adm_req_ready;
  logic [       VOQ_W-1:0] adm_req_voq;
  logic                    adm_rsp_valid;
  logic                    adm_rsp_accept;
  logic                    free_valid;
  logic [          SW-1:0] free_slot;
  logic                    free_second_valid;
  logic [          SW-1:0] free_second_slot;
  logic                    free_pop;
  logic                    lnk_wr_valid;
  logic                    lnk_wr_ready;
  logic [          SW-1:0] lnk_wr_slot;
  logic [          SW-1:0] lnk_wr_next;
  logic [  `GSF_POS_W-1:0] lnk_wr_pos;
  logic [ `GSF_BCNT_W-1:0] lnk_wr_bcnt;
  logic [`GSF_CRC16_W-1:0] lnk_wr_crc;
  logic                    buf_wr_valid;
  logic                    buf_wr_ready;
  logic [          SW-1:0] buf_wr_slot;
  logic                    buf_wr_half;
  logic [ `GSF_HALF_W-1:0] buf_wr_data;
  logic                    spl_valid;
  logic                    spl_ready;
  logic [       VOQ_W-1:0] spl_voq;
  logic [          SW-1:0] spl_head;
  logic [          SW-1:0] spl_tail;
  logic [             7:0] spl_cells;
  logic                    drop_valid;
  logic                    drop_ready;
  logic [          SW-1:0] drop_head;
  logic [          SW-1:0] drop_tail;
  logic [             7:0] drop_cells;
  logic                    ev_pkt_in;
  logic                    ev_drop_runt;
  logic                    ev_drop_giant;
  logic                    ev_drop_refused;
  logic                    ev_drop_nobuf;
  logic                    ev_drop_dest;

  gsf_seg #(
      .NODES     (NODES),
      .CLASSES   (CLASSES),
      .IBUF_CELLS(IBUF_CELLS)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_enable_next  (cfg_enable),
      .init_done        (init_done),
      .s_axis_tvalid    (s_axis_tvalid),
      .s_axis_tready    (s_axis_tready),
      .s_axis_tdata     (s_axis_tdata),
      .s_axis_tkeep     (s_axis_tkeep),
      .s_axis_tlast     (s_axis_tlast),
      .s_axis_tdest     (s_axis_tdest),
      .s_axis_tuser     (s_axis_tuser),
      .adm_req_valid    (adm_req_valid),
      .adm_req_ready    (adm_req_ready),
      .adm_req_voq      (adm_req_voq),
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
      .lnk_wr_bcnt      (lnk_wr_bcnt),
      .lnk_wr_crc       (lnk_wr_crc),
      .buf_wr_valid     (buf_wr_valid),
      .buf_wr_ready     (buf_wr_ready),
      .buf_wr_slot      (buf_wr_slot),
      .buf_wr_half      (buf_wr_half),
      .buf_wr_data      (buf_wr_data),
      .spl_valid        (spl_valid),
      .spl_ready        (spl_ready),
      .spl_voq          (spl_voq),
      .spl_head         (spl_head),
      .spl_tail         (spl_tail),
      .spl_cells        (spl_cells),
      .drop_valid       (drop_valid),
      .drop_ready       (drop_ready),
      .drop_head        (drop_head),
      .drop_tail        (drop_tail),
      .drop_cells       (drop_cells),
      .held_valid       (),
      .held_voq         (),
      .held_cells       (),
      .ev_pkt_in        (ev_pkt_in),
      .ev_drop_runt     (ev_drop_runt),
      .ev_drop_giant    (ev_drop_giant),
      .ev_drop_refused  (ev_drop_refused),
      .ev_drop_nobuf    (ev_drop_nobuf),
      .ev_drop_dest     (ev_drop_dest)
  );

  // ----------------------------------------------------------------------------
  // Reference CRCs, bit-serial
  // ----------------------------------------------------------------------------
  function automatic logic [31:0] crc32_bytes(input byte unsigned data[$]);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    foreach (data[i]) begin
      crc = crc ^ {24'd0, data[i]};
      for (int b = 0; b < 8; b++) crc = crc[0] ? (crc >> 1) ^ 32'hEDB8_8320 : (crc >> 1);
    end
    return ~crc;
  endfunction

  function automatic logic [15:0] crc16_bytes(input byte unsigned data[56]);
    logic [15:0] crc;
    crc = 16'h0000;
    for (int i = 0; i < 56; i++) begin
      crc = crc ^ {8'd0, data[i]};
      for (int b = 0; b < 8; b++) crc = crc[0] ? (crc >> 1) ^ 16'h8408 : (crc >> 1);
    end
    return crc;
  endfunction

  // ----------------------------------------------------------------------------
  // Packets
  // ----------------------------------------------------------------------------
  typedef struct {
    int len;
    int dest;
    int cls;
    int outcome;
    bit queued;
  } pkt_t;

  pkt_t         pkts    [$];
  byte unsigned pkt_data[int][$];
  int           next_id;

  function automatic void make_packet(input int len, input int dest, input int cls);
    pkt_t p;
    byte unsigned d[$];
    p.len = len;
    p.dest = dest;
    p.cls = cls;
    p.queued = 1'b0;
    // A refusal outranks giant and nobuf, and a runt counts as a runt
    if (dest >= NODES || cls >= CLASSES) p.outcome = OUT_DEST;
    else if (len < 64) p.outcome = OUT_RUNT;
    else if (refused_voq[dest*CLASSES+cls]) p.outcome = OUT_REFUSED;
    else if (len > 9216) p.outcome = OUT_GIANT;
    else p.outcome = OUT_OK;
    for (int i = 0; i < len; i++) begin
      if (i < 4) d.push_back(8'(next_id >> (8 * i)));
      else d.push_back(8'($urandom));
    end
    pkt_data[next_id] = d;
    pkts.push_back(p);
    next_id++;
  endfunction

  // ----------------------------------------------------------------------------
  // Sinks: admission, free pool, link entries, halves, splice and drop
  // ----------------------------------------------------------------------------
  int            pool           [         $];
  bit            owned          [IBUF_CELLS];
  int            e_next         [IBUF_CELLS];
  int            e_pos          [IBUF_CELLS];
  int            e_bcnt         [IBUF_CELLS];
  int            e_crc          [IBUF_CELLS];
  bit            e_written      [IBUF_CELLS];
  logic  [223:0] half_l         [IBUF_CELLS];
  logic  [223:0] half_r         [IBUF_CELLS];
  bit            l_written      [IBUF_CELLS];
  bit            r_written      [IBUF_CELLS];

  int            rsp_due        [         $];
  bit            rsp_accept     [         $];
  int            rsp_last;

  int            ready_pct;
  int            refuse_pct;
  int            adm_lat;
  bit            starve;
  bit            stall_free_run;
  // VOQs whose admission check refuses every packet in the present phase
  bit            refused_voq    [      VOQS];

  int            cyc;
  int            errors;
  string         first_error;
  int            send_pkt;
  int            send_byte;
  int            stalls;
  int            in_flight_pkt;
  int            ev_count       [         6];
  int            spl_count;
  int            stall_run;
  int            stall_worst;

  function automatic void fail(input string msg);
    if (errors == 0) first_error = msg;
    errors++;
    $display("ERROR cycle %0d: %s", cyc, msg);
  endfunction

  function automatic bit chance(input int pct);
    return ($urandom % 100) < pct;
  endfunction

  function automatic void choose_refused(input int pct);
    foreach (refused_voq[voq]) refused_voq[voq] = chance(pct);
  endfunction

  // Walk a chain and hand its slots back to the pool
  function automatic void release_chain(input int head, input int cells, input bit check_entries,
                                        output int slots[$]);
    int s;
    slots.delete();
    s = head;
    for (int i = 0; i < cells; i++) begin
      if (s < CTRL_SLOTS || s >= IBUF_CELLS || !owned[s]) begin
        fail($sformatf("chain reaches slot %0d not held by the segmenter", s));
        return;
      end
      slots.push_back(s);
      if (i < cells - 1) begin
        if (!e_written[s]) fail($sformatf("no link entry for slot %0d", s));
        s = e_next[s];
      end
    end
    foreach (slots[i]) begin
      owned[slots[i]] = 1'b0;
      pool.push_back(slots[i]);
    end
  endfunction

  task automatic check_splice();
    int           slots     [ $];
    byte unsigned got       [ $];
    byte unsigned cell_bytes[56];
    int           id;
    int           len;
    int           cells;
    pkt_t         p;
    release_chain(spl_head, spl_cells, 1'b1, slots);
    if (slots.size() != spl_cells) return;
    if (slots[slots.size()-1] != spl_tail) fail("splice tail is not the last cell");
    for (int i = 0; i < slots.size(); i++) begin
      int s;
      s = slots[i];
      if (!e_written[s] || !l_written[s] || !r_written[s])
        fail($sformatf("cell %0d not written", i));
      for (int b = 0; b < 28; b++) begin
        cell_bytes[b]    = half_l[s][8*b+:8];
        cell_bytes[28+b] = half_r[s][8*b+:8];
      end
      if (e_pos[s] != {(i == slots.size() - 1), (i == 0)}) fail($sformatf("cell %0d position", i));
      if (i < slots.size() - 1 && e_bcnt[s] != 56) fail($sformatf("cell %0d byte count", i));
      for (int b = 0; b < 56; b++) begin
        if (b < e_bcnt[s]) got.push_back(cell_bytes[b]);
        else if (cell_bytes[b] != 0) fail($sformatf("cell %0d byte %0d not zero", i, b));
      end
      if (e_crc[s] != crc16_bytes(cell_bytes)) fail($sformatf("cell %0d CRC-16", i));
    end
    id = {got[3], got[2], got[1], got[0]};
    if (id < 0 || id >= pkts.size()) begin
      fail("spliced packet has an unknown id");
      return;
    end
    p = pkts[id];
    len = p.len;
    cells = (len + 4 + 55) / 56;
    if (p.outcome != OUT_OK && p.outcome != OUT_OK_OR_NOBUF)
      fail($sformatf("packet %0d (outcome %0d) was queued", id, p.outcome));
    if (p.queued) fail($sformatf("packet %0d queued twice", id));
    pkts[id].queued = 1'b1;
    if (spl_cells != cells)
      fail($sformatf("packet %0d: %0d cells, expected %0d", id, spl_cells, cells));
    if (spl_voq != VOQ_W'(p.dest * CLASSES + p.cls)) fail("splice voq");
    if (got.size() != len + 4)
      fail($sformatf("packet %0d: %0d bytes, expected %0d", id, got.size(), len + 4));
    else begin
      logic [31:0] fcs;
      fcs = crc32_bytes(pkt_data[id]);
      for (int b = 0; b < len; b++) begin
        if (got[b] != pkt_data[id][b]) begin
          fail($sformatf("packet %0d byte %0d", id, b));
          break;
        end
      end
      if ({got[len+3], got[len+2], got[len+1], got[len]} != fcs)
        fail($sformatf("packet %0d CRC-32", id));
    end
    spl_count++;
  endtask

  // ----------------------------------------------------------------------------
  // Drive and observe
  // ----------------------------------------------------------------------------
  bit spl_taken;
  bit axis_hold;
  bit drop_taken;

  task automatic drive();
    // Packet source
    s_axis_tvalid = 1'b0;
    if (send_pkt < pkts.size() && (stall_free_run || axis_hold || chance(85))) begin
      pkt_t p;
      int   n;
      p = pkts[send_pkt];
      n = p.len - send_byte;
      if (n > 8) n = 8;
      s_axis_tvalid = 1'b1;
      s_axis_tdest  = 6'(p.dest);
      s_axis_tuser  = 3'(p.cls);
      s_axis_tlast  = (send_byte + n == p.len);
      s_axis_tkeep  = 8'((1 << n) - 1);
      s_axis_tdata  = '0;
      for (int b = 0; b < n; b++) s_axis_tdata[8*b+:8] = pkt_data[send_pkt][send_byte+b];
    end
    // Sinks. The VOQ manager holds at most three admission requests, in its
    // buffer and two pipeline stages.
    adm_req_ready     = (stall_free_run || chance(ready_pct)) && (rsp_due.size() < 3);
    lnk_wr_ready      = stall_free_run || chance(ready_pct);
    buf_wr_ready      = stall_free_run || chance(ready_pct);
    // Like the VOQ manager, take a splice or drop only with no entry pending
    spl_ready         = (stall_free_run || chance(ready_pct)) && !lnk_wr_valid;
    drop_ready        = (stall_free_run || chance(ready_pct)) && !lnk_wr_valid;
    // Like the free FIFO, the head stays while its registered pop is due
    free_valid        = (pool.size() > 0) && (!starve || free_pop);
    free_slot         = (pool.size() > 0) ? SW'(pool[0]) : '0;
    free_second_valid = (pool.size() > 1) && !starve;
    free_second_slot  = (pool.size() > 1) ? SW'(pool[1]) : '0;
    adm_rsp_valid     = (rsp_due.size() > 0) && (rsp_due[0] == cyc + 1);
    adm_rsp_accept    = adm_rsp_valid ? rsp_accept[0] : 1'b0;
  endtask

  task automatic observe();
    axis_hold = s_axis_tvalid && !s_axis_tready;
    if (s_axis_tvalid && !s_axis_tready && stall_free_run) stalls++;
    if (s_axis_tvalid && !s_axis_tready && send_byte > 0) begin
      stall_run++;
      if (stall_run > stall_worst) stall_worst = stall_run;
    end else begin
      stall_run = 0;
    end
    if (ev_pkt_in) ev_count[0]++;
    if (ev_drop_runt) ev_count[1]++;
    if (ev_drop_giant) ev_count[2]++;
    if (ev_drop_refused) ev_count[3]++;
    if (ev_drop_nobuf) ev_count[4]++;
    if (ev_drop_dest) ev_count[5]++;
    if (adm_rsp_valid) begin
      void'(rsp_due.pop_front());
      void'(rsp_accept.pop_front());
    end
    if (starve && send_pkt < pkts.size() && pkts[send_pkt].outcome == OUT_OK)
      pkts[send_pkt].outcome = OUT_OK_OR_NOBUF;
    if (adm_req_valid && adm_req_ready) begin
      int lat;
      lat = cyc + 2 + $urandom % adm_lat;
      if (lat <= rsp_last) lat = rsp_last + 1;
      rsp_last = lat;
      rsp_due.push_back(lat);
      rsp_accept.push_back(!refused_voq[adm_req_voq]);
    end
    if (s_axis_tvalid && s_axis_tready) begin
      send_byte += 8;
      if (s_axis_tlast) begin
        send_pkt++;
        send_byte = 0;
      end
    end
    if (free_pop) begin
      if (!free_valid) fail("pop without a free slot");
      else begin
        int s;
        s = pool.pop_front();
        owned[s] = 1'b1;
        e_written[s] = 1'b0;
        l_written[s] = 1'b0;
        r_written[s] = 1'b0;
      end
    end
    if (lnk_wr_valid && lnk_wr_ready) begin
      if (!owned[lnk_wr_slot]) fail($sformatf("entry for slot %0d not held", lnk_wr_slot));
      e_next[lnk_wr_slot]    = lnk_wr_next;
      e_pos[lnk_wr_slot]     = lnk_wr_pos;
      e_bcnt[lnk_wr_slot]    = lnk_wr_bcnt;
      e_crc[lnk_wr_slot]     = lnk_wr_crc;
      e_written[lnk_wr_slot] = 1'b1;
    end
    if (buf_wr_valid && buf_wr_ready) begin
      if (!owned[buf_wr_slot]) fail($sformatf("half write to slot %0d not held", buf_wr_slot));
      if (buf_wr_half) begin
        half_r[buf_wr_slot]    = buf_wr_data;
        r_written[buf_wr_slot] = 1'b1;
      end else begin
        half_l[buf_wr_slot]    = buf_wr_data;
        l_written[buf_wr_slot] = 1'b1;
      end
    end
    if (spl_valid && spl_ready) begin
      check_splice();
    end
    if (drop_valid && drop_ready) begin
      int slots[$];
      release_chain(drop_head, drop_cells, 1'b1, slots);
      if (slots.size() != 0 && slots[slots.size()-1] != int'(drop_tail))
        fail($sformatf("dropped chain ends at slot %0d, drop_tail %0d", slots[slots.size()-1],
                       drop_tail));
    end
  endtask

  task automatic cycle();
    @(negedge clk);
    drive();
    #1;
    cyc++;
    observe();
    @(posedge clk);
    #1;
    if (cyc > WATCHDOG) begin
      $display("TEST FAIL %s: watchdog at cycle %0d", NAME, cyc);
      $finish;
    end
  endtask

  task automatic run_all();
    while (send_pkt < pkts.size()) cycle();
    repeat (200) cycle();
  endtask

  // ----------------------------------------------------------------------------
  // Outcome and counter check over packets from first on
  // ----------------------------------------------------------------------------
  int first_after_reset;

  task automatic check_outcomes(input int first);
    int expect_count[6];
    int nobuf_expected;
    foreach (expect_count[i]) expect_count[i] = 0;
    nobuf_expected = 0;
    for (int i = first; i < pkts.size(); i++) begin
      case (pkts[i].outcome)
        OUT_OK: if (!pkts[i].queued) fail($sformatf("packet %0d was not queued", i));
        OUT_RUNT: expect_count[1]++;
        OUT_GIANT: expect_count[2]++;
        OUT_REFUSED: expect_count[3]++;
        OUT_DEST: expect_count[5]++;
        default: if (!pkts[i].queued) nobuf_expected++;
      endcase
    end
    expect_count[0] = spl_count;
    expect_count[4] = nobuf_expected;
    for (int i = 0; i < 6; i++) begin
      if (ev_count[i] != expect_count[i])
        fail($sformatf("event %0d counted %0d, expected %0d", i, ev_count[i], expect_count[i]));
    end
    if (pool.size() != DATA_SLOTS) fail($sformatf("%0d slots back in the pool", pool.size()));
    $display("packets %0d queued %0d runt %0d giant %0d refused %0d nobuf %0d dest %0d",
             pkts.size() - first, ev_count[0], ev_count[1], ev_count[2], ev_count[3], ev_count[4],
             ev_count[5]);
  endtask

  // ----------------------------------------------------------------------------
  // Test sequence
  // ----------------------------------------------------------------------------
  initial begin
    void'($urandom(32'd4096));
    errors = 0;
    cyc = 0;
    next_id = 0;
    send_pkt = 0;
    send_byte = 0;
    rsp_last = 0;
    stalls = 0;
    spl_count = 0;
    starve = 1'b0;
    stall_free_run = 1'b0;
    ready_pct = 100;
    refuse_pct = 0;
    adm_lat = 1;
    stall_run = 0;
    stall_worst = 0;
    choose_refused(0);
    foreach (ev_count[i]) ev_count[i] = 0;
    for (int s = CTRL_SLOTS; s < IBUF_CELLS; s++) pool.push_back(s);
    cfg_enable = 1'b0;
    init_done = 1'b0;
    s_axis_tvalid = 1'b0;
    s_axis_tdata = '0;
    s_axis_tkeep = '0;
    s_axis_tlast = 1'b0;
    s_axis_tdest = '0;
    s_axis_tuser = '0;
    adm_req_ready = 1'b0;
    adm_rsp_valid = 1'b0;
    adm_rsp_accept = 1'b0;
    free_valid = 1'b0;
    free_slot = '0;
    free_second_valid = 1'b0;
    free_second_slot = '0;
    lnk_wr_ready = 1'b0;
    buf_wr_ready = 1'b0;
    spl_ready = 1'b0;
    drop_ready = 1'b0;

    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Not ready before init_done and cfg_enable
    make_packet(64, 1, 1);
    repeat (10) begin
      cycle();
      if (s_axis_tready) fail("tready before init_done");
    end
    init_done = 1'b1;
    repeat (10) begin
      cycle();
      if (s_axis_tready) fail("tready before cfg_enable");
    end
    cfg_enable = 1'b1;
    // The enable input stands for the next value of CTRL.ENABLE, and tready
    // is registered from it, so it rises one cycle later
    cycle();
    if (!s_axis_tready) fail("tready low with cfg_enable set");

    // Every length residue back to back with perfect sinks, no stalls allowed
    stall_free_run = 1'b1;
    for (int len = 64; len < 64 + 2 * 56; len++) make_packet(len, len % NODES, len % CLASSES);
    make_packet(9216, 3, 2);
    for (int i = 0; i < 40; i++) make_packet(64, i % NODES, i % CLASSES);
    run_all();
    if (stalls != 0) fail($sformatf("%0d input stalls with every sink ready", stalls));
    $display("no-stall run done at cycle %0d", cyc);

    // Random lengths, backpressure, refusals, runts, giants, bad destinations
    stall_free_run = 1'b0;
    ready_pct = 60;
    refuse_pct = 15;
    adm_lat = 6;
    choose_refused(refuse_pct);
    for (int i = 0; i < 400; i++) begin
      int kind;
      kind = $urandom % 20;
      if (kind == 0) make_packet(1 + $urandom % 63, $urandom % NODES, $urandom % CLASSES);
      else if (kind == 1) make_packet(9217 + $urandom % 40, $urandom % NODES, $urandom % CLASSES);
      else if (kind == 2)
        // Out-of-build destinations and classes exist only in the small build
        make_packet(
        64 + $urandom % 200,
        (NODES < 64) ? NODES + $urandom % (64 - NODES) : $urandom % NODES,
        $urandom % CLASSES);
      else if (kind == 3)
        make_packet(64 + $urandom % 200, $urandom % NODES,
                    (CLASSES < 8) ? CLASSES + $urandom % (8 - CLASSES) : $urandom % CLASSES);
      else if (kind == 4) make_packet(8000 + $urandom % 1217, $urandom % NODES, $urandom % CLASSES);
      else make_packet(64 + $urandom % 1455, $urandom % NODES, $urandom % CLASSES);
    end
    run_all();
    $display("random run done at cycle %0d", cyc);

    // Runts of one to eight beats, refused or not, between long packets and
    // giants, with every sink ready. Inside a packet tready is low for single
    // cycles only.
    stall_free_run = 1'b1;
    ready_pct = 100;
    refuse_pct = 40;
    adm_lat = 4;
    choose_refused(refuse_pct);
    stall_run   = 0;
    stall_worst = 0;
    for (int i = 0; i < 300; i++) begin
      int kind;
      kind = $urandom % 16;
      if (kind < 7) make_packet(1 + $urandom % 63, $urandom % NODES, $urandom % CLASSES);
      else if (kind < 9) make_packet(9 + $urandom % 16, $urandom % NODES, $urandom % CLASSES);
      else if (kind == 9) make_packet(9217 + $urandom % 20, $urandom % NODES, $urandom % CLASSES);
      else make_packet(64 + $urandom % 400, $urandom % NODES, $urandom % CLASSES);
    end
    run_all();
    if (stall_worst > 1)
      fail($sformatf("tready low %0d cycles in a row inside a packet after runts", stall_worst));
    $display("runt run done at cycle %0d, longest tready low inside a packet %0d", cyc,
             stall_worst);

    // Free slots withheld in bursts: nobuf drops
    stall_free_run = 1'b0;
    ready_pct = 60;
    refuse_pct = 0;
    choose_refused(refuse_pct);
    for (int i = 0; i < 60; i++)
    make_packet(64 + $urandom % 600, $urandom % NODES, $urandom % CLASSES);
    while (send_pkt < pkts.size()) begin
      starve = (($urandom % 100) < 30) ? !starve : starve;
      cycle();
    end
    starve = 1'b0;
    repeat (200) cycle();

    check_outcomes(0);

    // Reset in the middle of a long packet, with a beat offered from the
    // first cycle after reset
    ready_pct  = 70;
    refuse_pct = 10;
    choose_refused(refuse_pct);
    for (int i = 0; i < 4; i++) begin
      make_packet(3000 + $urandom % 2000, $urandom % NODES, $urandom % CLASSES);
    end
    while (!(send_pkt == pkts.size() - 2 && send_byte > 800)) cycle();
    @(negedge clk);
    rst_n = 1'b0;
    init_done = 1'b0;
    s_axis_tvalid = 1'b0;
    repeat (3) @(negedge clk);
    pool.delete();
    for (int s = CTRL_SLOTS; s < IBUF_CELLS; s++) begin
      pool.push_back(s);
      owned[s] = 1'b0;
    end
    rsp_due.delete();
    rsp_accept.delete();
    rsp_last = 0;
    foreach (ev_count[i]) ev_count[i] = 0;
    spl_count = 0;
    axis_hold = 1'b0;
    send_pkt = pkts.size();
    send_byte = 0;
    first_after_reset = pkts.size();
    for (int i = 0; i < 60; i++) begin
      int kind;
      kind = $urandom % 10;
      if (kind == 0) make_packet(9 + $urandom % 55, $urandom % NODES, $urandom % CLASSES);
      else make_packet(64 + $urandom % 700, $urandom % NODES, $urandom % CLASSES);
    end
    stall_free_run = 1'b1;
    drive();
    rst_n = 1'b1;
    repeat (20) begin
      cycle();
      if (s_axis_tready) fail("tready during initialization after reset");
    end
    init_done = 1'b1;
    stall_free_run = 1'b0;
    run_all();
    check_outcomes(first_after_reset);

    if (errors == 0) $display("TEST PASS %s", NAME);
    else $display("TEST FAIL %s: %0d errors, first: %s", NAME, errors, first_error);
    $finish;
  end

endmodule
