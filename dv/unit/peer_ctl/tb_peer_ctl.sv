// ============================================================================
// tb_peer_ctl.sv
// Peer controller testbench with buffer and link models
// ============================================================================
`include "gsf_defs.vh"

// The scenario is chosen with +scenario=<name>. Control cells built by the
// controller are decoded from the ingress buffer model and checked against
// the entries handed in. Received cells are written into the egress buffer
// model and their entries are checked at the credit unit ports.
module tb_peer_ctl;

  localparam NODES = 16;
  localparam CLASSES = 4;
  localparam LINKS = 4;
  localparam FLOW_W = 6;
  localparam CW = `GSF_CENT_W;
  localparam WATCHDOG = 200000;

  reg                            clk;
  reg                            rst_n;
  reg                            cfg_enable;
  reg  [        `GSF_NODE_W-1:0] cfg_node_id;
  reg  [              NODES-1:0] cfg_peer_present;
  reg  [                   15:0] cfg_resync_timer;
  reg  [                    7:0] cfg_ctrl_gap;
  reg  [        `GSF_MASK_W-1:0] local_mask;
  reg                            resync_all;
  reg                            s_ice_valid;
  wire                           s_ice_ready;
  reg  [                 CW-1:0] s_ice;
  wire                           m_ice_valid;
  reg                            m_ice_ready;
  wire [                 CW-1:0] m_ice;
  reg                            s_ece_valid;
  wire                           s_ece_ready;
  reg  [                 CW-1:0] s_ece;
  wire                           m_ece_valid;
  reg                            m_ece_ready;
  wire [                 CW-1:0] m_ece;
  reg                            cpool_valid;
  reg  [        `GSF_SLOT_W-1:0] cpool_slot;
  wire                           cpool_pop;
  wire                           buf_wr_valid;
  reg                            buf_wr_ready;
  wire [        `GSF_SLOT_W-1:0] buf_wr_slot;
  wire                           buf_wr_half;
  wire [        `GSF_HALF_W-1:0] buf_wr_data;
  wire                           m_cell_valid;
  reg                            m_cell_ready;
  wire [       `GSF_IDESC_W-1:0] m_cell_desc;
  reg                            spray_held;
  reg                            spray_discard;
  reg  [              LINKS-1:0] s_ctrl_valid;
  wire [              LINKS-1:0] s_ctrl_ready;
  reg  [LINKS*`GSF_ECDESC_W-1:0] s_ctrl_desc;
  wire                           buf_rd_valid;
  reg                            buf_rd_ready;
  wire [        `GSF_SLOT_W-1:0] buf_rd_slot;
  wire                           buf_rd_half;
  reg                            buf_rsp_valid;
  reg                            buf_rsp_uncorr;
  reg  [        `GSF_HALF_W-1:0] buf_rsp_data;
  wire                           free_valid;
  reg                            free_ready;
  wire [        `GSF_SLOT_W-1:0] free_slot;
  wire                           arm_valid;
  reg                            arm_ready;
  wire [             FLOW_W-1:0] arm_flow;
  wire [        `GSF_FSEQ_W-1:0] arm_seq;
  wire                           nxt_req_valid;
  reg                            nxt_req_ready;
  wire [             FLOW_W-1:0] nxt_req_flow;
  reg                            nxt_rsp_valid;
  reg  [        `GSF_FSEQ_W-1:0] nxt_rsp_seq;
  reg                            nxt_rsp_idle;
  wire [  NODES*`GSF_MASK_W-1:0] peer_mask;
  wire                           mask_acked;
  wire [              NODES-1:0] peer_resync;
  wire                           ev_ctrl_tx;
  wire                           ev_request;
  wire                           ev_return;
  wire                           ev_grant;
  wire                           ev_ctrl_rx;
  wire                           ev_stale_epoch;
  wire                           ev_resync;
  wire                           ev_ctrl_drop;
  reg  [                   15:0] cfg_loss_timeout;
  wire                           seta_valid;
  reg                            seta_ready;
  wire [             FLOW_W-1:0] seta_flow;
  wire [        `GSF_FSEQ_W-1:0] seta_seq;
  wire                           drop_valid;
  reg                            drop_ready;
  wire [             FLOW_W-1:0] drop_flow;
  reg                            mark_valid;
  reg  [             FLOW_W-1:0] mark_flow;
  reg  [        `GSF_FSEQ_W-1:0] mark_cells;
  wire                           init_done;
  wire [              NODES-1:0] drop_source;
  wire                           ecc_corr;
  wire                           ecc_uncorr;
  wire                           ecc_repair;

  gsf_peer_ctl #(
      .NODES  (NODES),
      .CLASSES(CLASSES),
      .LINKS  (LINKS)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_enable      (cfg_enable),
      .cfg_node_id     (cfg_node_id),
      .cfg_peer_present(cfg_peer_present),
      .cfg_resync_timer(cfg_resync_timer),
      .cfg_loss_timeout(cfg_loss_timeout),
      .cfg_ctrl_gap    (cfg_ctrl_gap),
      .local_mask      (local_mask),
      .resync_all      (resync_all),
      .resync_ask      ({NODES{1'b0}}),
      .s_ice_valid     (s_ice_valid),
      .s_ice_ready     (s_ice_ready),
      .s_ice           (s_ice),
      .m_ice_valid     (m_ice_valid),
      .m_ice_ready     (m_ice_ready),
      .m_ice           (m_ice),
      .s_ece_valid     (s_ece_valid),
      .s_ece_ready     (s_ece_ready),
      .s_ece           (s_ece),
      .m_ece_valid     (m_ece_valid),
      .m_ece_ready     (m_ece_ready),
      .m_ece           (m_ece),
      .cpool_valid     (cpool_valid),
      .cpool_slot      (cpool_slot),
      .cpool_pop       (cpool_pop),
      .buf_wr_valid    (buf_wr_valid),
      .buf_wr_ready    (buf_wr_ready),
      .buf_wr_slot     (buf_wr_slot),
      .buf_wr_half     (buf_wr_half),
      .buf_wr_data     (buf_wr_data),
      .m_cell_valid    (m_cell_valid),
      .m_cell_ready    (m_cell_ready),
      .m_cell_desc     (m_cell_desc),
      .spray_held      (spray_held),
      .spray_discard   (spray_discard),
      .s_ctrl_valid    (s_ctrl_valid),
      .s_ctrl_ready    (s_ctrl_ready),
      .s_ctrl_desc     (s_ctrl_desc),
      .buf_rd_valid    (buf_rd_valid),
      .buf_rd_ready    (buf_rd_ready),
      .buf_rd_slot     (buf_rd_slot),
      .buf_rd_half     (buf_rd_half),
      .buf_rsp_valid   (buf_rsp_valid),
      .buf_rsp_uncorr  (buf_rsp_uncorr),
      .buf_rsp_data    (buf_rsp_data),
      .free_valid      (free_valid),
      .free_ready      (free_ready),
      .free_slot       (free_slot),
      .arm_valid       (arm_valid),
      .arm_ready       (arm_ready),
      .arm_flow        (arm_flow),
      .arm_seq         (arm_seq),
      .nxt_req_valid   (nxt_req_valid),
      .nxt_req_ready   (nxt_req_ready),
      .nxt_req_flow    (nxt_req_flow),
      .nxt_rsp_valid   (nxt_rsp_valid),
      .nxt_rsp_seq     (nxt_rsp_seq),
      .nxt_rsp_idle    (nxt_rsp_idle),
      .nxt_rsp_owed    (1'b0),
      .seta_valid      (seta_valid),
      .seta_ready      (seta_ready),
      .seta_flow       (seta_flow),
      .seta_seq        (seta_seq),
      .drop_valid      (drop_valid),
      .drop_ready      (drop_ready),
      .drop_flow       (drop_flow),
      .mark_valid      (mark_valid),
      .mark_flow       (mark_flow),
      .mark_cells      (mark_cells),
      .peer_mask       (peer_mask),
      .mask_acked      (mask_acked),
      .init_done       (init_done),
      .drop_source     (drop_source),
      .peer_resync     (peer_resync),
      .ev_ctrl_tx      (ev_ctrl_tx),
      .ev_ctrl_rx      (ev_ctrl_rx),
      .ev_stale_epoch  (ev_stale_epoch),
      .ev_resync       (ev_resync),
      .ev_ctrl_drop    (ev_ctrl_drop),
      .ev_request      (ev_request),
      .ev_return       (ev_return),
      .ev_grant        (ev_grant),
      .ecc_corr        (ecc_corr),
      .ecc_uncorr      (ecc_uncorr),
      .ecc_repair      (ecc_repair)
  );

  // ----------------------------------------------------------------------------
  // Clock, watchdog, failure reporting
  // ----------------------------------------------------------------------------
  string  scenario;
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
      $display("TEST FAIL peer_ctl_%s: watchdog after %0d cycles", scenario, cycle);
      $finish;
    end
  end

  // ----------------------------------------------------------------------------
  // Formats
  // ----------------------------------------------------------------------------
  function automatic [CW-1:0] make_ce(int kind, int peer, int cls, int count, int seq, int epoch);
    reg [CW-1:0] e;
    e = '0;
    e[`GSF_CE_TYPE] = kind[2:0];
    e[`GSF_CE_PEER] = peer[5:0];
    e[`GSF_CE_CLASS] = cls[2:0];
    e[`GSF_CE_COUNT] = count[14:0];
    e[`GSF_CE_SEQ] = seq[10:0];
    e[`GSF_CE_EPOCH] = epoch[7:0];
    return e;
  endfunction

  // Count field of a state entry from the credit table: inside bit, the
  // stamp that the FREEZE entry starting the read carried in its sequence
  // bits 4:0, and the demand not yet used, already clipped to 9 bits
  function automatic [14:0] state_count_of(int in_packet, int stamp, int unused);
    return {in_packet[0], stamp[4:0], unused[8:0]};
  endfunction

  // Entry word of a credit entry as it leaves in a cell
  function automatic [31:0] word_of(reg [CW-1:0] e);
    reg [14:0] count;
    count = e[`GSF_CE_COUNT];
    if (e[`GSF_CE_TYPE] == `GSF_ET_STATE)
      return {e[`GSF_CE_TYPE], e[`GSF_CE_CLASS], count[14], count[8:0], 5'd0, e[`GSF_CE_SEQ]};
    return {e[`GSF_CE_TYPE], e[`GSF_CE_CLASS], e[`GSF_CE_COUNT], e[`GSF_CE_SEQ]};
  endfunction

  function automatic [15:0] crc16_bytes(reg [447:0] payload);
    reg [15:0] crc;
    reg fb;
    crc = 16'h0000;
    for (int b = 0; b < 56; b++) begin
      for (int i = 0; i < 8; i++) begin
        fb  = crc[0] ^ payload[b*8+i];
        crc = crc >> 1;
        if (fb) crc = crc ^ 16'h8408;
      end
    end
    return crc;
  endfunction

  // ----------------------------------------------------------------------------
  // Ingress side: control pool, buffer and spray
  // ----------------------------------------------------------------------------
  reg [`GSF_HALF_W-1:0] ibuf_l[int];
  reg [`GSF_HALF_W-1:0] ibuf_r[int];
  int next_slot;
  int wr_ready_pct;
  int cell_ready_pct;

  // Expected entries per peer and the cycle each was accepted
  int exp_word[NODES][$];
  int exp_time[NODES][$];
  int max_wait;
  int cells_out;
  int cells_per_peer[NODES];
  int entries_out;
  int last_cell_entries[NODES];
  int mask_acks_out[NODES][$];
  int done_entries_out[NODES];
  int opcode_count[8];
  int last_rev[NODES];
  int last_fwd[NODES];
  int freeze_cells[NODES];
  int freeze_rev[NODES];
  int done_cells[NODES];
  int done_rev[NODES];
  int state_cells[NODES];
  int state_word0[NODES];
  int ask_cells[NODES];
  int done_seq_out[NODES][8];
  int done_ev_epoch[NODES][$];
  int done_ev_cycle[NODES][$];
  int set_errors;
  int sets_whole_out;

  // State sets read by the credit table model, one record per read. The
  // words of a read differ from those of the peer's other reads, so a
  // state cell shows which read it carries.
  int read_peer[$];
  int read_epoch[$];
  int read_stamp[$];
  int read_issue[$];
  int read_number[$];
  int read_taken_first[$];
  int read_taken_last[$];
  int read_start[$];
  int read_of_word[NODES][int];
  int reads_of[NODES];
  int last_read_of[NODES];
  int last_read_out[NODES];
  int thaw_cycle[NODES];
  int done_entry_cycle[NODES];
  int ice_freeze_cycle[NODES];
  int ice_freeze_stamp[NODES];
  int state_log_read[NODES][$];
  int state_log_start[NODES][$];
  int state_base;

  // Grants that may be emptied or dropped: from the start of a resync of
  // their relation until its DONE cell, no grant may leave
  bit grant_free[NODES];
  reg [31:0] free_grant_q[NODES][$];
  int start_cycle[int];
  int resync_cycle[NODES];
  bit resync_open[NODES];
  int empties_out[NODES];
  int grants_late[NODES];
  int grants_ahead[NODES];

  task automatic check_cell(reg [`GSF_IDESC_W-1:0] d);
    int slot;
    int peer;
    int n;
    int state_n;
    int done_n;
    bit done_seen;
    int cell_read;
    reg [447:0] payload;
    reg [31:0] w;
    slot = d[`GSF_ID_SLOT];
    peer = d[`GSF_ID_DEST];
    n = d[`GSF_ID_BCNT];
    if (!d[`GSF_ID_CTRL]) fail("descriptor without ctrl flag");
    if (d[`GSF_ID_POS] != 2'b11) fail("control cell position is not first and last");
    if (d[`GSF_ID_FSEQ] != {5'd0, local_mask}) fail("control cell mask field");
    if (n > 13) fail($sformatf("cell with %0d entries", n));
    if (!ibuf_l.exists(slot) || !ibuf_r.exists(slot)) begin
      fail("cell handed on before both halves were written");
      return;
    end
    payload = {ibuf_r[slot], ibuf_l[slot]};
    if (crc16_bytes(payload) != d[`GSF_ID_CRC]) fail("payload CRC-16 contribution");
    if (!cfg_peer_present[peer])
      fail($sformatf("cell to peer %0d, not present, opcode %0d", peer, d[`GSF_ID_CLASS]));
    cells_out++;
    cells_per_peer[peer]++;
    opcode_count[d[`GSF_ID_CLASS]]++;
    case (d[`GSF_ID_CLASS])
      `GSF_OP_FREEZE: begin
        freeze_cells[peer]++;
        freeze_rev[peer] = payload[15:8];
      end
      `GSF_OP_DONE: begin
        done_cells[peer]++;
        done_rev[peer] = payload[15:8];
        done_ev_epoch[peer].push_back(payload[15:8]);
        done_ev_cycle[peer].push_back(cycle);
      end
      `GSF_OP_STATE: begin
        state_cells[peer]++;
        state_word0[peer] = payload[31:0];
      end
      `GSF_OP_RESYNC_REQ: ask_cells[peer]++;
      default: ;
    endcase
    last_cell_entries[peer] = n;
    last_rev[peer] = payload[15:8];
    last_fwd[peer] = payload[7:0];
    state_n = 0;
    done_n = 0;
    done_seen = 0;
    cell_read = -1;
    for (int k = 1; k <= 13; k++) begin
      w = payload[k*32+:32];
      if (k > n) begin
        if (w != 0) fail("word beyond the entry count is not zero");
      end else if (w[31:29] == `GSF_ET_MASK_ACK) begin
        mask_acks_out[peer].push_back(w[5:0]);
      end else if (w[31:29] == `GSF_ET_DONE) begin
        if (w[28:26] != done_n) set_fail(peer, d[`GSF_ID_CLASS], "done entry out of class order");
        done_n++;
        done_seen = 1;
        done_entries_out[peer]++;
        done_seq_out[peer][w[28:26]] = w[10:0];
        if (d[`GSF_ID_CLASS] != `GSF_OP_DONE) fail("done entry outside a DONE cell");
      end else if (w == 0 && grant_free[peer]) begin
        empties_out[peer]++;
      end else if (w[31:29] == `GSF_ET_GRANT && grant_free[peer]) begin
        if (d[`GSF_ID_CLASS] == `GSF_OP_DONE && done_n < CLASSES) grants_ahead[peer]++;
        // A grant leaves only from a cell started before the resync began,
        // or after the done entries of the resync
        if (resync_open[peer] && !done_seen && start_cycle[slot] > resync_cycle[peer])
          grants_late[peer]++;
        while (free_grant_q[peer].size() > 0 && free_grant_q[peer][0] != w)
          void'(free_grant_q[peer].pop_front());
        if (free_grant_q[peer].size() == 0) fail($sformatf("grant %h to peer %0d never offered", w, peer));
        else void'(free_grant_q[peer].pop_front());
      end else begin
        if (w[31:29] == `GSF_ET_STATE) begin
          if (w[28:26] != state_n) set_fail(peer, d[`GSF_ID_CLASS], "state entry out of class order");
          state_n++;
        end
        // State entries are matched to the read that made them, because
        // they can pass an older grant for the same peer
        if (w[31:29] == `GSF_ET_STATE) begin
          entries_out++;
          if (!read_of_word[peer].exists(int'(w)))
            fail($sformatf("unexpected state entry %h to peer %0d", w, peer));
          else if (cell_read < 0) cell_read = read_of_word[peer][int'(w)];
          else if (read_of_word[peer][int'(w)] != cell_read)
            set_fail(peer, d[`GSF_ID_CLASS], "state entries of two reads in one cell");
          continue;
        end
        entries_out++;
        if (exp_word[peer].size() == 0) begin
          fail($sformatf("unexpected entry %h to peer %0d", w, peer));
        end else begin
          if (w != exp_word[peer][0])
            fail($sformatf("peer %0d entry %h, expected %h", peer, w, exp_word[peer][0]));
          if (cycle - exp_time[peer][0] > max_wait) max_wait = cycle - exp_time[peer][0];
          void'(exp_word[peer].pop_front());
          void'(exp_time[peer].pop_front());
        end
      end
    end
    // A cell of the state or done opcode holds exactly one whole set of
    // its own entries, and no cell holds entries of the other opcode
    if (d[`GSF_ID_CLASS] == `GSF_OP_STATE && state_n != CLASSES)
      set_fail(peer, d[`GSF_ID_CLASS], $sformatf("state cell with %0d state entries", state_n));
    if (d[`GSF_ID_CLASS] != `GSF_OP_STATE && state_n != 0)
      set_fail(peer, d[`GSF_ID_CLASS], $sformatf("%0d state entries in another cell", state_n));
    if (d[`GSF_ID_CLASS] == `GSF_OP_DONE && done_n != CLASSES)
      set_fail(peer, d[`GSF_ID_CLASS], $sformatf("DONE cell with %0d done entries", done_n));
    if (d[`GSF_ID_CLASS] != `GSF_OP_DONE && done_n != 0)
      set_fail(peer, d[`GSF_ID_CLASS], $sformatf("%0d done entries in another cell", done_n));
    if (state_n == CLASSES || done_n == CLASSES) sets_whole_out++;
    if (d[`GSF_ID_CLASS] == `GSF_OP_STATE && cell_read >= 0)
      check_state_set(peer, cell_read, payload[7:0], start_cycle[slot]);
    if (d[`GSF_ID_CLASS] == `GSF_OP_DONE && grant_free[peer]) resync_open[peer] = 0;
    ibuf_l.delete(slot);
    ibuf_r.delete(slot);
  endtask

  task automatic set_fail(int peer, int opcode, string what);
    set_errors++;
    fail($sformatf("peer %0d, opcode %0d: %s", peer, opcode, what));
  endtask

  // A state cell echoing freeze epoch F carries a set read for F, and a
  // cell that starts after the relation thawed carries no set read before
  // the thaw. Each read leaves at most once, and in the order of the reads.
  task automatic check_state_set(int peer, int id, int echo, int started);
    if ($test$plusargs("trace_sets"))
      $display("TRACE cycle %0d peer %0d state cell started %0d echo %0d read %0d epoch %0d",
               cycle, peer, started, echo, id, read_epoch[id],
               " issued %0d taken %0d to %0d thaw %0d", read_issue[id], read_taken_first[id],
               read_taken_last[id], thaw_cycle[peer]);
    if (read_epoch[id] != echo)
      set_fail(peer, `GSF_OP_STATE, $sformatf(
               "state cell echoing epoch %0d carries the set read for epoch %0d", echo,
               read_epoch[id]));
    if (read_issue[id] < thaw_cycle[peer] && started > thaw_cycle[peer])
      set_fail(peer, `GSF_OP_STATE, $sformatf(
               "state cell started at %0d, after the thaw at %0d, carries a set read at %0d",
               started, thaw_cycle[peer], read_issue[id]));
    if (id <= last_read_out[peer])
      set_fail(peer, `GSF_OP_STATE, "state set sent again or after a newer one");
    last_read_out[peer] = id;
    read_start[id] = started;
    state_log_read[peer].push_back(id);
    state_log_start[peer].push_back(started);
  endtask

  // One read of the credit table model for a FREEZE entry of the given
  // epoch, and the entry of one class of it
  function automatic int new_read(int peer, int epoch, int stamp);
    read_peer.push_back(peer);
    read_epoch.push_back(epoch);
    read_stamp.push_back(stamp);
    read_issue.push_back(cycle);
    read_number.push_back(reads_of[peer]);
    read_taken_first.push_back(-1);
    read_taken_last.push_back(-1);
    read_start.push_back(-1);
    reads_of[peer]++;
    last_read_of[peer] = read_peer.size() - 1;
    return read_peer.size() - 1;
  endfunction

  function automatic [CW-1:0] read_entry(int id, int cls);
    reg [CW-1:0] e;
    int n;
    n = read_number[id];
    e = make_ce(`GSF_ET_STATE, read_peer[id], cls,
                state_count_of((n + cls) & 1, read_stamp[id], (37 * n + 11 * cls) % 512),
                state_base + CLASSES * n + cls, 0);
    read_of_word[read_peer[id]][int'(word_of(e))] = id;
    return e;
  endfunction

  // ----------------------------------------------------------------------------
  // Egress side: received cells
  // ----------------------------------------------------------------------------
  reg [`GSF_HALF_W-1:0] ebuf_l[int];
  reg [`GSF_HALF_W-1:0] ebuf_r[int];
  int ebuf_src[int];
  bit slot_busy[int];
  reg [`GSF_ECDESC_W-1:0] rx_q[LINKS][$];
  int rsp_delay_q[$];
  reg [`GSF_HALF_W-1:0] rsp_data_q[$];
  int rsp_uncorr_q[$];
  int rx_slot;
  int exp_ice[$];  // expected entries at m_ice, as CE values
  int exp_ece[$];
  reg [CW-1:0] exp_ice_ce[$];
  reg [CW-1:0] exp_ece_ce[$];
  int stale_expected;
  int resyncs_expected;
  int stale_seen;
  int freed;
  int cells_in;
  int a_of_flow[64];
  int arms_expected;
  int arms_seen;
  reg [16:0] arm_exp_q[$];
  int nxt_pending;
  int nxt_delay;
  int nxt_flow_q[$];
  int idle_pct;
  int ice_freeze_seen[NODES];
  int ice_freeze_epoch[NODES];
  int ice_freeze_repeat[NODES];
  int ece_freeze_seen[NODES];
  int ece_freeze_epoch[NODES];
  bit owner_busy[NODES];
  // Expected results of a cell, staged by the scenario and released when
  // the controller accepts the cell's descriptor
  reg [CW-1:0] stage_ice[$];
  reg [CW-1:0] stage_ece[$];
  reg [16:0] stage_arm[$];
  reg [CW-1:0] cell_ice[32][$];
  reg [CW-1:0] cell_ece[32][$];
  reg [16:0] cell_arm[32][$];

  // Build a received cell and queue its descriptor on a link
  task automatic receive_cell(int src, int opcode, int mask, int fwd, int rev, reg [31:0] words[$],
                              input int held = 0, input int held_epoch = 0);
    reg [447:0] payload;
    reg [`GSF_ECDESC_W-1:0] d;
    int slot;
    int link;
    payload = '0;
    payload[7:0] = fwd[7:0];
    payload[15:8] = rev[7:0];
    payload[23:16] = held_epoch[7:0];
    payload[24] = held[0];
    for (int k = 0; k < words.size(); k++) payload[(k+1)*32+:32] = words[k];
    while (slot_busy.exists(1024 + rx_slot)) rx_slot = (rx_slot + 1) % 32;
    slot = 1024 + rx_slot;
    rx_slot = (rx_slot + 1) % 32;
    slot_busy[slot] = 1;
    cell_ice[slot-1024] = stage_ice;
    cell_ece[slot-1024] = stage_ece;
    cell_arm[slot-1024] = stage_arm;
    stage_ice.delete();
    stage_ece.delete();
    stage_arm.delete();
    ebuf_l[slot] = payload[223:0];
    ebuf_r[slot] = payload[447:224];
    d = '0;
    d[`GSF_EC_SLOT] = slot[10:0];
    d[`GSF_EC_SRC] = src[5:0];
    d[`GSF_EC_OP] = opcode[2:0];
    d[`GSF_EC_MASK] = mask[5:0];
    d[`GSF_EC_ENTRIES] = words.size();
    // The cells of one source keep their order on one link
    link = src % LINKS;
    rx_q[link].push_back(d);
  endtask

  // ----------------------------------------------------------------------------
  // Monitor
  // ----------------------------------------------------------------------------
  bit ice_taken;
  bit ece_taken;

  always @(posedge clk) begin
    if (rst_n) begin
      if (s_ice_valid && s_ice_ready) last_ice_state = (s_ice[`GSF_CE_TYPE] == `GSF_ET_STATE);
      if (s_ice_valid && s_ice_ready && s_ice[`GSF_CE_TYPE] == `GSF_ET_STATE) begin
        int peer;
        int word;
        int id;
        ice_taken = 1;
        peer = s_ice[`GSF_CE_PEER];
        word = word_of(s_ice);
        if (peer < NODES && read_of_word[peer].exists(word)) begin
          id = read_of_word[peer][word];
          if (read_taken_first[id] < 0) read_taken_first[id] = cycle;
          read_taken_last[id] = cycle;
        end
      end else if (s_ice_valid && s_ice_ready) begin
        ice_taken = 1;
        if (s_ice[`GSF_CE_PEER] < NODES && cfg_peer_present[s_ice[`GSF_CE_PEER]]) begin
          exp_word[s_ice[`GSF_CE_PEER]].push_back(word_of(s_ice));
          exp_time[s_ice[`GSF_CE_PEER]].push_back(cycle);
        end
      end
      if (s_ece_valid && s_ece_ready && s_ece[`GSF_CE_PEER] < NODES && grant_free[s_ece[`GSF_CE_PEER]]) begin
        ece_taken = 1;
        free_grant_q[s_ece[`GSF_CE_PEER]].push_back(word_of(s_ece));
      end else if (s_ece_valid && s_ece_ready) begin
        ece_taken = 1;
        if (s_ece[`GSF_CE_PEER] < NODES && cfg_peer_present[s_ece[`GSF_CE_PEER]]) begin
          exp_word[s_ece[`GSF_CE_PEER]].push_back(word_of(s_ece));
          exp_time[s_ece[`GSF_CE_PEER]].push_back(cycle);
        end
      end
      if (cpool_pop) begin
        start_cycle[cpool_slot] = cycle;
        next_slot = next_slot + 1;
      end
      if (buf_wr_valid && buf_wr_ready) begin
        if (buf_wr_half) ibuf_r[buf_wr_slot] = buf_wr_data;
        else ibuf_l[buf_wr_slot] = buf_wr_data;
      end
      if (m_cell_valid && m_cell_ready) begin
        spray_take(m_cell_desc);
        check_cell(m_cell_desc);
      end
      if (ev_ctrl_tx) counted[0]++;
      if (ev_request) counted[1]++;
      if (ev_return) counted[2]++;
      if (ev_grant) counted[3]++;

      // Received side
      for (int l = 0; l < LINKS; l++) begin
        if (s_ctrl_valid[l] && s_ctrl_ready[l]) begin
          int idx;
          idx = rx_q[l][0][`GSF_EC_SLOT] - 1024;
          foreach (cell_ice[idx][k]) exp_ice_ce.push_back(cell_ice[idx][k]);
          foreach (cell_ece[idx][k]) exp_ece_ce.push_back(cell_ece[idx][k]);
          foreach (cell_arm[idx][k]) arm_exp_q.push_back(cell_arm[idx][k]);
          void'(rx_q[l].pop_front());
          cells_in++;
        end
      end
      if (buf_rd_valid && buf_rd_ready) begin
        rsp_delay_q.push_back(cycle + 1 + $urandom_range(5));
        rsp_data_q.push_back(buf_rd_half ? ebuf_r[buf_rd_slot] : ebuf_l[buf_rd_slot]);
        rsp_uncorr_q.push_back(0);
      end
      if (free_valid && free_ready) begin
        if (!slot_busy.exists(free_slot)) fail("slot freed twice or never received");
        slot_busy.delete(free_slot);
        freed++;
      end
      // A relation thaws at the done entry of its last class, which the
      // credit table sees one cycle or more later
      if (m_ice_valid && m_ice_ready && m_ice[`GSF_CE_TYPE] == `GSF_ET_DONE) begin
        done_entry_cycle[m_ice[`GSF_CE_PEER]] = cycle;
        if (m_ice[`GSF_CE_CLASS] == CLASSES - 1) thaw_cycle[m_ice[`GSF_CE_PEER]] = cycle;
      end
      // FREEZE entries come between the others, so they are checked apart
      if (m_ice_valid && m_ice_ready && m_ice[`GSF_CE_TYPE] == `GSF_ET_FREEZE) begin
        ice_freeze_seen[m_ice[`GSF_CE_PEER]]++;
        ice_freeze_epoch[m_ice[`GSF_CE_PEER]] = m_ice[`GSF_CE_EPOCH];
        if (m_ice[`GSF_CE_REPEAT_BIT]) ice_freeze_repeat[m_ice[`GSF_CE_PEER]]++;
        else ice_freeze_cycle[m_ice[`GSF_CE_PEER]] = cycle;
        ice_freeze_stamp[m_ice[`GSF_CE_PEER]] = m_ice[`GSF_CE_SEQ] & 31;
        if (credit_model) model_answer(m_ice);
      end else if (m_ice_valid && m_ice_ready && m_ice[`GSF_CE_TYPE] == `GSF_ET_DONE && !strict_done) begin
        ice_done_q.push_back(m_ice);
      end else if (m_ice_valid && m_ice_ready) begin
        if (exp_ice_ce.size() == 0) fail($sformatf("unexpected m_ice entry %h", m_ice));
        else begin
          if (m_ice !== exp_ice_ce[0])
            fail($sformatf("m_ice entry %h, expected %h", m_ice, exp_ice_ce[0]));
          void'(exp_ice_ce.pop_front());
        end
      end
      if (m_ece_valid && m_ece_ready && m_ece[`GSF_CE_TYPE] == `GSF_ET_FREEZE) begin
        ece_freeze_seen[m_ece[`GSF_CE_PEER]]++;
        ece_freeze_epoch[m_ece[`GSF_CE_PEER]] = m_ece[`GSF_CE_EPOCH];
      end else if (m_ece_valid && m_ece_ready && m_ece[`GSF_CE_TYPE] == `GSF_ET_STATE) begin
        // The scheduler model answers every state entry with its owed count
        ece_state_q.push_back(m_ece);
        mark_due_q.push_back(cycle + 3);
        mark_flow_q.push_back(m_ece[`GSF_CE_PEER] * CLASSES + m_ece[`GSF_CE_CLASS]);
      end else if (m_ece_valid && m_ece_ready && m_ece[`GSF_CE_TYPE] == `GSF_ET_DONE) begin
        ece_done_q.push_back(m_ece);
        done_time[m_ece[`GSF_CE_PEER]] = cycle;
      end else if (m_ece_valid && m_ece_ready) begin
        if (exp_ece_ce.size() == 0) fail($sformatf("unexpected m_ece entry %h", m_ece));
        else begin
          if (m_ece !== exp_ece_ce[0])
            fail($sformatf("m_ece entry %h, expected %h", m_ece, exp_ece_ce[0]));
          void'(exp_ece_ce.pop_front());
        end
      end
      if (ev_stale_epoch) stale_seen++;
      if (ev_resync) begin
        resync_events++;
        for (int p = 0; p < NODES; p++) begin
          if (grant_free[p] && !resync_open[p]) begin
            resync_open[p]  = 1;
            resync_cycle[p] = cycle;
          end
        end
      end
      if (m_ice_valid && m_ice_ready) m_ice_count++;
      if (m_ece_valid && m_ece_ready) m_ece_count++;
      if (nxt_req_valid && nxt_req_ready) nxt_flow_q.push_back(nxt_req_flow);
      if (seta_valid && seta_ready) begin
        a_of_flow[seta_flow] = seta_seq;
        seta_log.push_back({seta_flow, seta_seq});
      end
      if (drop_valid && drop_ready) drop_log.push_back(drop_flow);
      if (arm_valid && arm_ready && !arm_strict) arm_log.push_back({arm_flow, arm_seq});
      if (arm_valid && arm_ready && arm_strict) begin
        arms_seen++;
        if (arm_exp_q.size() == 0) fail("unexpected arm");
        else begin
          if ({arm_flow, arm_seq} != arm_exp_q[0]) fail("arm flow or sequence");
          void'(arm_exp_q.pop_front());
        end
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Spray unit model
  // ----------------------------------------------------------------------------
  // A cell handed on is held for spray_wait_max cycles at most and then
  // handed to a link, or discarded in discard_pct cases, when its counts must
  // not appear. Index 0 counts cells, then requests, returns and grants.
  int spray_wait_max;
  int discard_pct;
  bit spray_cell;
  bit spray_drop;
  int spray_left;
  int held_counts[4];
  int expect_counts[4];
  int counted[4];
  int spray_drops;

  task automatic spray_take(reg [`GSF_IDESC_W-1:0] d);
    reg [447:0] payload;
    reg [31:0] w;
    int slot;
    int n;
    if (spray_cell) fail("cell handed on while the spray unit holds the one before");
    slot = d[`GSF_ID_SLOT];
    n = d[`GSF_ID_BCNT];
    payload = {ibuf_r[slot], ibuf_l[slot]};
    held_counts = '{1, 0, 0, 0};
    for (int k = 1; k <= 13 && k <= n; k++) begin
      w = payload[k*32+:32];
      case (w[31:29])
        `GSF_ET_REQUEST: held_counts[1]++;
        `GSF_ET_RETURN:  held_counts[2]++;
        `GSF_ET_GRANT:   held_counts[3]++;
        default: ;
      endcase
    end
    spray_cell = 1;
    spray_drop = ($urandom_range(99) < discard_pct);
    spray_left = $urandom_range(spray_wait_max);
  endtask

  task automatic spray_step();
    spray_held = spray_cell;
    spray_discard = spray_cell && spray_drop && (spray_left == 0);
    if (spray_cell && spray_left != 0) spray_left--;
    else if (spray_cell) begin
      spray_cell = 0;
      if (spray_drop) spray_drops++;
      else for (int k = 0; k < 4; k++) expect_counts[k] += held_counts[k];
    end
  endtask

  task automatic check_counts();
    string names[4] = '{"CTRL_TX", "REQUEST", "RETURN", "GRANT"};
    for (int k = 0; k < 4; k++) begin
      $display("INFO %0s counted %0d, expected %0d", names[k], counted[k], expect_counts[k]);
      if (counted[k] != expect_counts[k])
        fail($sformatf("%0s counted %0d, expected %0d", names[k], counted[k], expect_counts[k]));
    end
  endtask

  // ----------------------------------------------------------------------------
  // Environment step
  // ----------------------------------------------------------------------------
  reg [CW-1:0] ice_q[$];
  reg [CW-1:0] ece_q[$];
  int rd_stall;

  // Credit table model answers, each due at a cycle, kept in order
  reg [CW-1:0] model_q[$];
  int model_due_q[$];
  int model_last_due;
  int plan_delay[CLASSES];
  int plan_peer;
  bit plan_armed;
  bit last_ice_state;

  // Background grants and credit entries toward one peer
  int feed_peer;
  int grant_feed_pct;
  int credit_feed_pct;
  int feed_count;

  // The credit table answers a FREEZE entry with one state entry per class.
  // A plan armed for a peer sets how long each class of the answer to its
  // next repeated FREEZE entry takes.
  task automatic model_answer(reg [CW-1:0] freeze);
    int peer;
    int id;
    int due;
    bit planned;
    peer = freeze[`GSF_CE_PEER];
    id = new_read(peer, freeze[`GSF_CE_EPOCH], freeze[`GSF_CE_SEQ] & 31);
    planned = plan_armed && (plan_peer == peer) && freeze[`GSF_CE_REPEAT_BIT];
    if ($test$plusargs("trace_sets"))
      $display("TRACE cycle %0d peer %0d read %0d for FREEZE %h", cycle, peer, id, freeze);
    if (planned) plan_armed = 0;
    for (int c = 0; c < CLASSES; c++) begin
      due = cycle + (planned ? plan_delay[c] : 0);
      if (due < model_last_due) due = model_last_due;
      model_last_due = due;
      model_q.push_back(read_entry(id, c));
      model_due_q.push_back(due);
    end
  endtask

  // The credit table reads for one FREEZE at a time into a short output
  // FIFO, so a FREEZE entry waits at its input while a whole set is still
  // to be taken
  function automatic bit model_full();
    int pending;
    if (!credit_model || !m_ice_valid || m_ice[`GSF_CE_TYPE] != `GSF_ET_FREEZE) return 0;
    pending = model_q.size() + (s_ice_valid && s_ice[`GSF_CE_TYPE] == `GSF_ET_STATE);
    foreach (ice_q[k]) if (ice_q[k][`GSF_CE_TYPE] == `GSF_ET_STATE) pending++;
    return pending > CLASSES;
  endfunction

  task automatic env_step();
    // Credit entry sources
    while (model_q.size() > 0 && model_due_q[0] <= cycle) begin
      ice_q.push_back(model_q.pop_front());
      void'(model_due_q.pop_front());
    end
    if (feed_peer >= 0 && $urandom_range(99) < grant_feed_pct) begin
      ece_q.push_back(make_ce(`GSF_ET_GRANT, feed_peer, feed_count % CLASSES, 1000 + feed_count,
                              0, 0));
      feed_count++;
    end
    if (feed_peer >= 0 && $urandom_range(99) < credit_feed_pct) begin
      ice_q.push_back(make_ce(($urandom_range(1) ? `GSF_ET_REQUEST : `GSF_ET_RETURN), feed_peer,
                              $urandom_range(CLASSES - 1), 2000 + feed_count,
                              $urandom_range(2047), 0));
      feed_count++;
    end
    if (ice_taken) s_ice_valid = 0;
    if (ece_taken) s_ece_valid = 0;
    ice_taken = 0;
    ece_taken = 0;
    if (!s_ice_valid && ice_q.size() > 0) begin
      s_ice = ice_q.pop_front();
      s_ice_valid = 1;
    end
    if (!s_ece_valid && ece_q.size() > 0) begin
      s_ece = ece_q.pop_front();
      s_ece_valid = 1;
    end

    // Pool, buffer and spray
    cpool_valid  = 1;
    cpool_slot   = 1024 + (next_slot % 32);
    buf_wr_ready = ($urandom_range(99) < wr_ready_pct);
    m_cell_ready = ($urandom_range(99) < cell_ready_pct);
    spray_step();

    // Received cells
    for (int l = 0; l < LINKS; l++) begin
      s_ctrl_valid[l] = (rx_q[l].size() > 0);
      if (rx_q[l].size() > 0) s_ctrl_desc[l*`GSF_ECDESC_W+:`GSF_ECDESC_W] = rx_q[l][0];
    end
    buf_rd_ready  = ($urandom_range(3) != 0);
    buf_rsp_valid = 0;
    if (rsp_delay_q.size() > 0 && rsp_delay_q[0] <= cycle) begin
      buf_rsp_valid  = 1;
      buf_rsp_data   = rsp_data_q.pop_front();
      buf_rsp_uncorr = rsp_uncorr_q.pop_front();
      void'(rsp_delay_q.pop_front());
    end
    free_ready = ($urandom_range(3) != 0);
    m_ice_ready = ($urandom_range(3) != 0) && !model_full();
    m_ece_ready = ($urandom_range(3) != 0);
    arm_ready = ($urandom_range(1) != 0);
    nxt_req_ready = ($urandom_range(1) != 0);
    seta_ready = ($urandom_range(1) != 0);
    drop_ready = ($urandom_range(1) != 0);
    mark_valid = 0;
    if (mark_due_q.size() > 0 && mark_due_q[0] <= cycle) begin
      mark_valid = 1;
      mark_flow  = mark_flow_q.pop_front();
      mark_cells = owed_of[mark_flow];
      void'(mark_due_q.pop_front());
    end
    nxt_rsp_valid = 0;
    if (nxt_flow_q.size() > 0 && $urandom_range(2) == 0) begin
      int f;
      f = nxt_flow_q.pop_front();
      nxt_rsp_valid = 1;
      nxt_rsp_seq = a_of_flow[f][10:0];
      nxt_rsp_idle = nxt_idle_of(f);
    end
  endtask

  bit flow_idle[64];

  // Models of the credit table, the egress scheduler, the resequencer and
  // reassembly for the resync scenarios
  bit credit_model;
  bit arm_strict;
  bit strict_done;
  int resync_events;
  int m_ice_count;
  int m_ece_count;
  int owed_of[64];
  int mark_due_q[$];
  int mark_flow_q[$];
  int done_time[NODES];
  reg [CW-1:0] ice_done_q[$];
  reg [CW-1:0] ece_state_q[$];
  reg [CW-1:0] ece_done_q[$];
  reg [16:0] seta_log[$];
  reg [16:0] arm_log[$];
  int drop_log[$];

  function automatic bit nxt_idle_of(int f);
    return flow_idle[f];
  endfunction

  task automatic run_cycles(int n);
    repeat (n) begin
      @(negedge clk);
      env_step();
    end
  endtask

  function automatic bit quiet();
    if (ice_q.size() != 0 || ece_q.size() != 0 || s_ice_valid || s_ece_valid) return 0;
    if (model_q.size() != 0) return 0;
    for (int l = 0; l < LINKS; l++) if (rx_q[l].size() != 0) return 0;
    if (slot_busy.size() != 0 || exp_ice_ce.size() != 0 || exp_ece_ce.size() != 0) return 0;
    for (int p = 0; p < NODES; p++) if (exp_word[p].size() != 0) return 0;
    return 1;
  endfunction

  task automatic settle(int limit);
    int start;
    start = cycle;
    while (!quiet() && cycle - start < limit) run_cycles(1);
    run_cycles(100);
    if (!quiet()) begin
      fail("entries or cells left over");
      for (int p = 0; p < NODES; p++)
      if (exp_word[p].size() != 0)
        $display("INFO peer %0d has %0d entries not sent", p, exp_word[p].size());
      $display("INFO ice %0d ece %0d busy slots %0d", exp_ice_ce.size(), exp_ece_ce.size(),
               slot_busy.size());
    end
  endtask

  // Random request, return or grant toward a peer
  task automatic push_random_entry(int peer);
    int cls;
    cls = $urandom_range(CLASSES - 1);
    case ($urandom_range(
        2
    ))
      0:
      ice_q.push_back(make_ce(
                      `GSF_ET_REQUEST, peer, cls, $urandom_range(32767), $urandom_range(2047), 0));
      1:
      ice_q.push_back(make_ce(
                      `GSF_ET_RETURN, peer, cls, $urandom_range(32767), $urandom_range(2047), 0));
      default: ece_q.push_back(make_ce(`GSF_ET_GRANT, peer, cls, $urandom_range(32767), 0, 0));
    endcase
  endtask

  // ----------------------------------------------------------------------------
  // Scenarios
  // ----------------------------------------------------------------------------
  // Entries from both directions to random peers, batched and sent
  task automatic scenario_compose();
    int p;
    repeat (20000) begin
      if ($urandom_range(99) < 2) begin
        p = $urandom_range(NODES - 1);
        push_random_entry(p);
      end
      run_cycles(1);
    end
    // Bursts to one peer fill cells to the 13-entry limit
    for (int k = 0; k < 30; k++) push_random_entry(5);
    settle(5000);
    $display("INFO %0d cells, %0d entries, longest wait %0d cycles", cells_out, entries_out,
             max_wait);
    // Cells are built one at a time, so an entry may also wait for the
    // cells of every other peer that became due at the same time.
    if (max_wait > 64 + NODES * 30)
      fail($sformatf("an entry waited %0d cycles for its cell", max_wait));
    if (cells_out >= entries_out) fail("no batching seen");
  endtask

  // The spray unit holds each cell for a while and discards some. Only the
  // cells handed to a link and the entries in them are counted.
  task automatic scenario_counts();
    int p;
    for (int k = 0; k < 4; k++) begin
      expect_counts[k] = 0;
      counted[k] = 0;
    end
    spray_wait_max = 30;
    discard_pct = 30;
    repeat (30000) begin
      if ($urandom_range(99) < 10) begin
        p = $urandom_range(NODES - 1);
        push_random_entry(p);
      end
      run_cycles(1);
    end
    for (int k = 0; k < 40; k++) push_random_entry(3);
    settle(8000);
    run_cycles(100);
    $display("INFO %0d cells, %0d discarded", cells_out, spray_drops);
    if (spray_drops == 0 || expect_counts[0] == 0) fail("no cell discarded or none sent");
    check_counts();
  endtask

  // A request and a grant for the same peer share one cell
  task automatic scenario_pair();
    int cells_before;
    for (int p = 0; p < NODES; p++) begin
      if (!cfg_peer_present[p]) continue;
      cells_before = cells_per_peer[p];
      ice_q.push_back(make_ce(`GSF_ET_REQUEST, p, 1, 100 + p, 7, 0));
      ece_q.push_back(make_ce(`GSF_ET_GRANT, p, 2, 200 + p, 0, 0));
      run_cycles(5);
      ice_q.push_back(make_ce(`GSF_ET_RETURN, p, 3, 300 + p, 9, 0));
      max_wait = 0;
      settle(300);
      if (max_wait > 64 + 40)
        fail($sformatf("peer %0d entry waited %0d cycles for its cell", p, max_wait));
      if (cells_per_peer[p] != cells_before + 1 || last_cell_entries[p] != 3)
        fail($sformatf(
             "peer %0d: %0d cells for one request, grant and return",
             p,
             cells_per_peer[p] - cells_before
             ));
    end
  endtask

  // Received cells: entries handed on in order, stale epochs ignored,
  // slots returned
  task automatic scenario_receive();
    reg [31:0] words[$];
    reg [CW-1:0] e;
    int src;
    int fwd;
    int rev;
    int n;
    int kind;
    int cls;
    int count;
    int seq;
    establish_all();
    arm_strict = 1;
    for (int p = 0; p < NODES; p++) ece_freeze_seen[p] = 0;
    for (int f = 0; f < 64; f++) begin
      a_of_flow[f] = $urandom_range(2047);
      flow_idle[f] = $urandom_range(1);
    end
    repeat (300) begin
      src = $urandom_range(NODES - 1);
      if (!cfg_peer_present[src]) continue;
      fwd = ($urandom_range(59) == 0) ? 3 : 1;
      rev = ($urandom_range(9) == 0) ? 5 : 1;
      n   = $urandom_range(13);
      words.delete();
      for (int k = 0; k < n; k++) begin
        kind = ($urandom_range(2) == 0) ?
            `GSF_ET_GRANT : ($urandom_range(1) ? `GSF_ET_REQUEST : `GSF_ET_RETURN);
        cls = $urandom_range(CLASSES - 1);
        count = $urandom_range(32767);
        seq = $urandom_range(2047);
        if (kind == `GSF_ET_GRANT) seq = 0;
        words.push_back({kind[2:0], cls[2:0], count[14:0], seq[10:0]});
        if (kind == `GSF_ET_GRANT) begin
          if (rev == 1) stage_ice.push_back(make_ce(kind, src, cls, count, seq, rev));
          else stale_expected++;
        end else begin
          // A wrong forward epoch starts a resync as owner, which then
          // ignores every request and return from the source
          if (fwd != 1 && !owner_busy[src]) begin
            owner_busy[src] = 1;
            resyncs_expected++;
          end
          if (fwd == 1 && !owner_busy[src]) begin
            stage_ece.push_back(make_ce(kind, src, cls, count, seq, fwd));
            if (kind == `GSF_ET_REQUEST) begin
              int flow;
              int ahead;
              flow  = src * CLASSES + cls;
              ahead = (seq - a_of_flow[flow]) & 2047;
              if (flow_idle[flow] && ahead != 0 && ahead < 1024)
                stage_arm.push_back({flow[5:0], seq[10:0]});
            end
          end else begin
            stale_expected++;
          end
        end
      end
      receive_cell(src, `GSF_OP_NONE, 6'h0F, fwd, rev, words);
      // Keep fewer than 32 control slots in use
      while (slot_busy.size() > 24) run_cycles(1);
      run_cycles($urandom_range(30));
    end
    settle(20000);
    $display("INFO %0d cells received, %0d freed, %0d stale entries, %0d arms, %0d resyncs",
             cells_in, freed, stale_seen, arms_seen, resyncs_expected);
    for (int p = 0; p < NODES; p++) begin
      if (owner_busy[p] != peer_resync[p]) fail($sformatf("peer %0d resync state", p));
      if (owner_busy[p] && ece_freeze_seen[p] != 1)
        fail($sformatf("peer %0d: %0d FREEZE entries to the scheduler", p, ece_freeze_seen[p]));
    end
    if (stale_seen != stale_expected)
      fail($sformatf("%0d stale entries counted, %0d expected", stale_seen, stale_expected));
    if (arm_exp_q.size() != 0) fail($sformatf("%0d expected arms missing", arm_exp_q.size()));
    if (freed != cells_in) fail("not every received slot was returned");
  endtask

  // Plane mask: a received mask is acknowledged, and a local mask change
  // is advertised to every present peer until each one acknowledges it
  task automatic scenario_mask();
    reg [31:0] words[$];
    int present;
    words.delete();
    receive_cell(3, `GSF_OP_MASK, 6'h05, 0, 0, words);
    settle(500);
    if (peer_mask[3*6+:6] != 6'h05) fail("peer mask not recorded");
    if (mask_acks_out[3].size() == 0 || mask_acks_out[3][$] != 6'h05)
      fail("received mask not acknowledged");
    for (int p = 0; p < NODES; p++) cells_per_peer[p] = 0;
    local_mask = 6'h0B;
    // One advertisement cell per present peer, built one at a time
    run_cycles(NODES * 50);
    present = 0;
    for (int p = 0; p < NODES; p++) begin
      if (cfg_peer_present[p]) begin
        present++;
        if (cells_per_peer[p] == 0) fail($sformatf("mask change not advertised to peer %0d", p));
      end
    end
    if (mask_acked) fail("mask_acked cells_before any acknowledgement");
    for (int p = 0; p < NODES; p++) begin
      if (!cfg_peer_present[p]) continue;
      words.delete();
      words.push_back({`GSF_ET_MASK_ACK, 3'd0, 20'd0, 6'h0B});
      receive_cell(p, `GSF_OP_NONE, 6'h0F, 0, 0, words);
      run_cycles(40);
    end
    settle(2000);
    if (!mask_acked) fail("mask_acked not set after every present peer acknowledged");
  endtask

  // ----------------------------------------------------------------------------
  // Resync helpers: the far end of each relation
  // ----------------------------------------------------------------------------
  task automatic send_state(int peer, int echo, int held, int held_epoch, int seq_base,
                            input int inside_mask = 'hF, input int unused = 0);
    reg [31:0] words[$];
    int inside_bit;
    words.delete();
    for (int c = 0; c < CLASSES; c++) begin
      inside_bit = (inside_mask >> c) & 1;
      words.push_back({`GSF_ET_STATE, c[2:0], inside_bit[0], unused[8:0], 5'd0, 11'(seq_base + c)});
    end
    receive_cell(peer, `GSF_OP_STATE, 6'h0F, echo, 0, words, held, held_epoch);
    while (slot_busy.size() > 24) run_cycles(1);
  endtask

  task automatic send_done(int peer, int epoch, int seq_base, input int grant_count = 0);
    reg [31:0] words[$];
    words.delete();
    for (int c = 0; c < CLASSES; c++) words.push_back({`GSF_ET_DONE, c[2:0], 15'd0, 11'(seq_base + c)});
    if (grant_count != 0) words.push_back({`GSF_ET_GRANT, 3'd1, grant_count[14:0], 11'd0});
    receive_cell(peer, `GSF_OP_DONE, 6'h0F, 0, epoch, words);
    while (slot_busy.size() > 24) run_cycles(1);
  endtask

  task automatic send_op(int peer, int opcode, int fwd, int rev);
    reg [31:0] words[$];
    words.delete();
    receive_cell(peer, opcode, 6'h0F, fwd, rev, words);
    while (slot_busy.size() > 24) run_cycles(1);
  endtask

  // A FREEZE cell with the given epoch after the first `since` of them
  task automatic wait_freeze(int peer, int epoch, int since, int limit);
    int start;
    start = cycle;
    while (!(freeze_cells[peer] > since && freeze_rev[peer] == epoch) && cycle - start < limit)
      run_cycles(1);
    if (!(freeze_cells[peer] > since && freeze_rev[peer] == epoch))
      fail($sformatf("no FREEZE with epoch %0d to peer %0d (last %0d)", epoch, peer,
                     freeze_rev[peer]));
  endtask

  task automatic wait_done_cell(int peer, int since, int limit);
    int start;
    start = cycle;
    while (done_cells[peer] <= since && cycle - start < limit) run_cycles(1);
    if (done_cells[peer] <= since) fail($sformatf("no DONE cell to peer %0d", peer));
  endtask

  task automatic models_on(int seq_base);
    credit_model = 1;
    arm_strict   = 0;
    state_base   = seq_base;
    for (int f = 0; f < 64; f++) begin
      flow_idle[f]   = 1;
      a_of_flow[f]   = 0;
      owed_of[f]     = 0;
    end
  endtask

  // Both directions with every present peer reach epoch 1 after
  // CTRL.ENABLE rises, all relations of the controller starting reset
  task automatic establish_all();
    int waited;
    models_on(100);
    cfg_enable = 0;
    run_cycles(2);
    cfg_enable = 1;
    for (int p = 0; p < NODES; p++) if (cfg_peer_present[p]) wait_freeze(p, 0, 0, 8000);
    for (int p = 0; p < NODES; p++) if (cfg_peer_present[p]) send_state(p, 0, 0, 0, 10 * p);
    for (int p = 0; p < NODES; p++) if (cfg_peer_present[p]) wait_freeze(p, 1, 1, 8000);
    for (int p = 0; p < NODES; p++) if (cfg_peer_present[p]) send_state(p, 1, 0, 0, 10 * p);
    for (int p = 0; p < NODES; p++) if (cfg_peer_present[p]) send_op(p, `GSF_OP_FREEZE, 0, 1);
    for (int p = 0; p < NODES; p++) begin
      waited = 0;
      while (cfg_peer_present[p] && state_cells[p] == 0 && waited < 8000) begin
        run_cycles(1);
        waited++;
      end
    end
    for (int p = 0; p < NODES; p++) if (cfg_peer_present[p]) send_done(p, 1, 20 * p);
    for (int p = 0; p < NODES; p++) if (cfg_peer_present[p]) wait_done_cell(p, 0, 8000);
    settle(4000);
    for (int p = 0; p < NODES; p++) begin
      if (cfg_peer_present[p] && done_rev[p] != 1) fail($sformatf("peer %0d DONE epoch", p));
      if (cfg_peer_present[p] && peer_resync[p]) fail($sformatf("peer %0d still in resync", p));
    end
    if ((drop_source & cfg_peer_present) != 0) fail("reset marks left after the first resync");
    ice_done_q.delete();
    ece_done_q.delete();
    ece_state_q.delete();
    seta_log.delete();
    arm_log.delete();
    drop_log.delete();
  endtask

  // The controller as owner of the relation from peer to it, holding an
  // epoch: resync request, FREEZE, STATE, drain, DONE
  task automatic owner_round(int peer, int epoch, int held, int held_epoch, int seq_base,
                             int inside_mask, output int state_cycle);
    int freezes;
    freezes = freeze_cells[peer];
    send_op(peer, `GSF_OP_RESYNC_REQ, 0, 0);
    wait_freeze(peer, epoch, freezes, 4000);
    send_state(peer, epoch, held, held_epoch, seq_base, inside_mask);
    state_cycle = cycle;
  endtask

  // ----------------------------------------------------------------------------
  // Resync scenarios
  // ----------------------------------------------------------------------------
  // Reset owner: FREEZE with epoch 0, the epoch after the reported one, set
  // A from the state entries, no timer, cells dropped until DONE
  task automatic scenario_egress_reset_same_epoch();
    int peer;
    int start;
    int dones;
    peer = 6;
    models_on(0);
    if (drop_source != cfg_peer_present && (drop_source & cfg_peer_present) != cfg_peer_present)
      fail("reset relations do not drop their cells");
    send_op(peer, `GSF_OP_RESYNC_REQ, 0, 0);
    wait_freeze(peer, 0, 0, 4000);
    if (ece_freeze_seen[peer] != 1 || ece_freeze_epoch[peer] != 0) fail("FREEZE to the scheduler");
    // The source still holds epoch 0 of nothing, then reports epoch 255
    send_state(peer, 0, 1, 255, 500);
    wait_freeze(peer, 1, 1, 4000);
    if (!drop_source[peer]) fail("drop mark cleared before DONE");
    dones = done_cells[peer];
    send_state(peer, 1, 1, 255, 500);
    start = cycle;
    wait_done_cell(peer, dones, 8000);
    if (cycle - start < cfg_loss_timeout)
      fail($sformatf("DONE %0d cycles after the state cell", cycle - start));
    if (done_rev[peer] != 1) fail($sformatf("DONE epoch %0d", done_rev[peer]));
    if (drop_source[peer]) fail("drop mark left after DONE");
    if (seta_log.size() != CLASSES) fail($sformatf("%0d set-A requests", seta_log.size()));
    foreach (seta_log[k])
      if (seta_log[k] != {6'(peer * CLASSES + k), 11'(500 + k)}) fail("set-A flow or sequence");
    if (arm_log.size() != 0) fail("a reset owner armed a timer");
    for (int c = 0; c < CLASSES; c++)
      if (done_seq_out[peer][c] != 500 + c) fail("DONE entry A");
    if (ece_done_q.size() != CLASSES || ece_done_q[0][`GSF_CE_EPOCH] != 1)
      fail("DONE entries to the scheduler");
    settle(2000);
  endtask

  // Marks of a source holding an epoch: timers armed at the reported
  // sequences, DONE only once every class has reached its mark, at least
  // LOSS_TIMEOUT after the state cell, and a discard where the source is not
  // inside a packet
  task automatic scenario_lost_last_cell();
    int peer;
    int at;
    int dones;
    peer = 5;
    establish_all();
    for (int f = 0; f < 64; f++) a_of_flow[f] = 20 * 5 + (f % CLASSES);
    dones = done_cells[peer];
    owner_round(peer, 2, 1, 1, 700, 'b1101, at);
    // The arms follow the resequencer model's random answers, so the check
    // waits for them and then for any extra arm
    while (arm_log.size() < CLASSES && cycle - at < 400) run_cycles(1);
    run_cycles(50);
    if (arm_log.size() != CLASSES) fail($sformatf("%0d timers armed", arm_log.size()));
    foreach (arm_log[k])
      if (arm_log[k] != {6'(peer * CLASSES + k), 11'(700 + k)}) fail("armed sequence");
    // Class 2 goes idle short of its mark: the check arms it again
    for (int c = 0; c < CLASSES; c++) a_of_flow[peer*CLASSES+c] = (c == 2) ? 690 : 700 + c;
    run_cycles(4 * cfg_loss_timeout);
    if (done_cells[peer] != dones) fail("DONE before class 2 reached its mark");
    if (arm_log.size() <= CLASSES) fail("mark not armed again");
    a_of_flow[peer*CLASSES+2] = 702;
    wait_done_cell(peer, dones, 4000);
    if (done_time[peer] - at < cfg_loss_timeout) fail("drain shorter than LOSS_TIMEOUT");
    if (drop_log.size() != 1 || drop_log[0] != peer * CLASSES + 1)
      fail("open packet discard outside a packet");
    for (int c = 0; c < CLASSES; c++)
      if (done_seq_out[peer][c] != 700 + c) fail("DONE entry A");
    settle(2000);
  endtask

  // Marks of a source with no state: A plus the cells granted and not
  // accounted, and every open packet discarded
  task automatic scenario_no_state();
    int peer;
    int at;
    int dones;
    peer = 9;
    establish_all();
    for (int c = 0; c < CLASSES; c++) begin
      a_of_flow[peer*CLASSES+c] = 300 + c;
      owed_of[peer*CLASSES+c]   = (c == 3) ? 0 : 5 + c;
    end
    dones = done_cells[peer];
    owner_round(peer, 2, 0, 0, 1000, 'hF, at);
    run_cycles(100);
    if (arm_log.size() != CLASSES - 1) fail($sformatf("%0d timers armed", arm_log.size()));
    foreach (arm_log[k])
      if (arm_log[k] != {6'(peer * CLASSES + k), 11'(300 + k + 5 + k)}) fail("no-state mark");
    for (int c = 0; c < CLASSES; c++) a_of_flow[peer*CLASSES+c] = 300 + c + owed_of[peer*CLASSES+c];
    wait_done_cell(peer, dones, 4000);
    if (drop_log.size() != CLASSES) fail("open packets of a source with no state not discarded");
    settle(2000);
  endtask

  // A repeated request during a resync starts no second one
  task automatic scenario_double_ask();
    int peer;
    int at;
    int events;
    peer = 3;
    establish_all();
    events = resync_events;
    for (int c = 0; c < CLASSES; c++) a_of_flow[peer*CLASSES+c] = 40 + c;
    owner_round(peer, 2, 1, 1, 40, 'hF, at);
    send_op(peer, `GSF_OP_RESYNC_REQ, 0, 0);
    send_op(peer, `GSF_OP_RESYNC_REQ, 0, 0);
    wait_done_cell(peer, 1, 4000);
    if (resync_events != events + 1) fail($sformatf("%0d resyncs", resync_events - events));
    if (done_rev[peer] != 2) fail("DONE epoch");
    // A wrong forward epoch after the resync starts the next one
    send_request(peer, 1);
    run_cycles(200);
    if (resync_events != events + 2) fail("wrong forward epoch did not start a resync");
    if (freeze_rev[peer] != 3) fail("resync after the wrong epoch does not advance to 3");
  endtask

  // A STATE cell after DONE, echoing the epoch or 0, gets the same DONE
  task automatic scenario_redone();
    int peer;
    int at;
    int dones;
    peer = 7;
    establish_all();
    owner_round(peer, 2, 1, 1, 70, 'hF, at);
    wait_done_cell(peer, 1, 4000);
    dones = done_cells[peer];
    send_state(peer, 2, 1, 1, 70);
    wait_done_cell(peer, dones, 4000);
    send_state(peer, 0, 1, 1, 70);
    wait_done_cell(peer, dones + 1, 4000);
    send_state(peer, 1, 1, 1, 70);
    run_cycles(500);
    if (done_cells[peer] != dones + 2) fail("DONE repeated for a STATE of another epoch");
    if (done_rev[peer] != 2) fail("repeated DONE epoch");
    for (int c = 0; c < CLASSES; c++)
      if (done_seq_out[peer][c] != 70 + c) fail("repeated DONE entry A");
  endtask

  // Source side: a late FREEZE of the running epoch is ignored, a FREEZE
  // with epoch 0 is always answered
  task automatic scenario_stale_freeze();
    int peer;
    int states;
    peer = 4;
    establish_all();
    states = state_cells[peer];
    send_op(peer, `GSF_OP_FREEZE, 0, 1);
    run_cycles(500);
    if (state_cells[peer] != states || peer_resync[peer]) fail("late FREEZE answered");
    send_op(peer, `GSF_OP_FREEZE, 0, 0);
    run_cycles(500);
    if (state_cells[peer] == states) fail("FREEZE with epoch 0 not answered");
    if (state_word0[peer][24] != 1 || state_word0[peer][23:16] != 1 || state_word0[peer][7:0] != 0)
      fail($sformatf("STATE cell word 0 %h", state_word0[peer]));
  endtask

  // Source side: DONE only for the epoch that ends the resync, which after
  // a FREEZE with epoch 0 is the one after the reported epoch (255 wraps
  // to 1, skipping 0)
  task automatic scenario_epoch_wrap();
    int peer;
    peer = 8;
    establish_all();
    // Run the relation up to epoch 255
    send_op(peer, `GSF_OP_FREEZE, 0, 255);
    run_cycles(400);
    send_done(peer, 255, 0);
    run_cycles(400);
    if (peer_resync[peer]) fail("DONE 255 not taken");
    // A reset owner freezes with 0: DONE 255, 0 and 2 are ignored, 1 ends it
    send_op(peer, `GSF_OP_FREEZE, 0, 0);
    run_cycles(400);
    if (state_word0[peer][23:16] != 255) fail("STATE does not report epoch 255");
    send_done(peer, 255, 0);
    send_done(peer, 0, 0);
    send_done(peer, 2, 0);
    run_cycles(400);
    if (!peer_resync[peer]) fail("DONE of a wrong epoch taken");
    send_done(peer, 1, 0);
    run_cycles(400);
    if (peer_resync[peer]) fail("DONE with the epoch after 255 not taken");
    // A DONE outside a resync is ignored
    send_done(peer, 1, 0);
    run_cycles(400);
    if (ice_done_q.size() != 2 * CLASSES) fail($sformatf("%0d DONE entries taken", ice_done_q.size()));
  endtask

  // A grant in the DONE cell belongs to the new epoch and reaches the
  // credit table after every done entry
  task automatic scenario_carry_before_request();
    int peer;
    int stale;
    int asks;
    peer = 10;
    establish_all();
    send_op(peer, `GSF_OP_FREEZE, 0, 2);
    run_cycles(400);
    stale = stale_seen;
    asks  = ask_cells[peer];
    for (int c = 0; c < CLASSES; c++)
      stage_ice.push_back(make_ce(`GSF_ET_DONE, peer, c, 0, 60 + c, 2));
    stage_ice.push_back(make_ce(`GSF_ET_GRANT, peer, 1, 24, 0, 2));
    credit_model = 0;
    strict_done = 1;
    send_done(peer, 2, 60, 24);
    settle(2000);
    if (stale_seen != stale) fail("grant in the DONE cell counted stale");
    run_cycles(3 * cfg_resync_timer);
    if (ask_cells[peer] != asks) fail("grant in the DONE cell asked for a resync");
  endtask

  // Source side: a DONE cell without the entries of classes 2 and 3 thaws
  // classes 0 and 1 only. The relation stays frozen, grants of the thawed
  // classes are taken, the state cell is repeated with FREEZE entries that
  // leave thawed VOQs running, and a later whole DONE ends the resync.
  task automatic scenario_partial_done();
    reg [31:0] words[$];
    int peer;
    int states;
    int repeats;
    int dones;
    peer = 8;
    establish_all();
    send_op(peer, `GSF_OP_FREEZE, 0, 2);
    run_cycles(400);
    if (!peer_resync[peer]) fail("FREEZE not taken");
    dones = ice_done_q.size();
    words.delete();
    words.push_back({`GSF_ET_DONE, 3'd0, 15'd0, 11'd80});
    words.push_back({`GSF_ET_DONE, 3'd1, 15'd0, 11'd81});
    words.push_back(32'd0);
    words.push_back(32'd0);
    receive_cell(peer, `GSF_OP_DONE, 6'h0F, 0, 2, words);
    run_cycles(50);
    if (ice_done_q.size() != dones + 2) fail("done entries of the split DONE cell not taken");
    if (!peer_resync[peer]) fail("relation left frozen with classes 2 and 3 missing");
    // A grant of thawed class 0 in the new epoch is taken, not counted stale
    words.delete();
    words.push_back({`GSF_ET_GRANT, 3'd0, 15'd16, 11'd0});
    stage_ice.push_back(make_ce(`GSF_ET_GRANT, peer, 0, 16, 0, 2));
    receive_cell(peer, `GSF_OP_NONE, 6'h0F, 1, 2, words);
    run_cycles(100);
    if (exp_ice_ce.size() != 0) fail("grant of a thawed class not taken");
    states  = state_cells[peer];
    repeats = ice_freeze_repeat[peer];
    run_cycles(4 * cfg_resync_timer);
    if (state_cells[peer] < states + 2) fail("state cell not repeated while classes are frozen");
    if (ice_freeze_repeat[peer] < repeats + 2) fail("repeat FREEZE entries without the repeat flag");
    if (state_word0[peer][7:0] != 2) fail("repeated state cell does not echo epoch 2");
    send_done(peer, 2, 90);
    run_cycles(400);
    if (ice_done_q.size() != dones + 2 + CLASSES) fail("later whole DONE cell not taken");
    if (peer_resync[peer]) fail("relation still frozen after every class had its done entry");
    states = state_cells[peer];
    run_cycles(4 * cfg_resync_timer);
    if (state_cells[peer] != states) fail("state cell repeated after the resync ended");
    settle(2000);
  endtask

  // Owner side: a resync request that arrives while a lost DONE is being
  // resent starts the new resync only after that DONE cell has left with its
  // own epoch, and the DONE of the new epoch waits for its own drain
  task automatic scenario_start_during_redone();
    int peer;
    int at;
    int epoch_3_state;
    peer = 7;
    establish_all();
    owner_round(peer, 2, 1, 1, 70, 'hF, at);
    wait_done_cell(peer, 1, 4000);
    for (int c = 0; c < CLASSES; c++) a_of_flow[peer*CLASSES+c] = 70 + c;
    done_ev_epoch[peer].delete();
    done_ev_cycle[peer].delete();
    send_state(peer, 2, 1, 1, 70);
    send_op(peer, `GSF_OP_RESYNC_REQ, 0, 0);
    wait_freeze(peer, 3, freeze_cells[peer], 4000);
    run_cycles(200);
    foreach (done_ev_epoch[peer][k])
      if (done_ev_epoch[peer][k] != 2)
        fail($sformatf("DONE with epoch %0d before the state cell of epoch 3",
                       done_ev_epoch[peer][k]));
    send_state(peer, 3, 1, 2, 70);
    epoch_3_state = cycle;
    run_cycles(4 * cfg_loss_timeout + 2 * cfg_resync_timer);
    foreach (done_ev_epoch[peer][k]) begin
      if (done_ev_epoch[peer][k] == 3 && done_ev_cycle[peer][k] - epoch_3_state < cfg_loss_timeout)
        fail($sformatf("DONE 3 %0d cycles after its state cell",
                       done_ev_cycle[peer][k] - epoch_3_state));
    end
    if (done_rev[peer] != 3) fail($sformatf("last DONE epoch %0d, not 3", done_rev[peer]));
    if (peer_resync[peer]) fail("resync 3 not finished");
    settle(2000);
  endtask

  // Owner side: a class without a state entry gets the mark of a source
  // with no epoch, A + (Gf - Af), and its open packet is discarded
  task automatic scenario_missing_state();
    reg [31:0] words[$];
    int peer;
    int freezes;
    int dones;
    bit armed;
    peer = 9;
    establish_all();
    for (int c = 0; c < CLASSES; c++) begin
      a_of_flow[peer*CLASSES+c] = 300 + c;
      owed_of[peer*CLASSES+c]   = 4;
    end
    dones = done_cells[peer];
    freezes = freeze_cells[peer];
    send_op(peer, `GSF_OP_RESYNC_REQ, 0, 0);
    wait_freeze(peer, 2, freezes, 4000);
    // Classes 0, 1 and 3 report, inside a packet, class 2 is missing
    words.delete();
    for (int c = 0; c < CLASSES; c++)
      if (c != 2) words.push_back({`GSF_ET_STATE, c[2:0], 1'b1, 9'd0, 5'd0, 11'(310 + c)});
    receive_cell(peer, `GSF_OP_STATE, 6'h0F, 2, 0, words, 1, 1);
    run_cycles(200);
    armed = 0;
    foreach (arm_log[k]) if (arm_log[k] == {6'(peer * CLASSES + 2), 11'(302 + 4)}) armed = 1;
    if (!armed) fail("class without a state entry has no mark A + (Gf - Af)");
    for (int c = 0; c < CLASSES; c++)
      a_of_flow[peer*CLASSES+c] = (c == 2) ? 306 : 310 + c;
    wait_done_cell(peer, dones, 4000);
    if (drop_log.size() != 1 || drop_log[0] != peer * CLASSES + 2)
      fail("open packet of the class without a state entry not discarded");
    if (done_seq_out[peer][2] != 306) fail("DONE entry A of the class without a state entry");
    settle(2000);
  endtask

  // Grants in the batch, in the skid register and on their way when a
  // resync of their relation starts: none leaves in a cell started after
  // the start until the done entries, and later grants leave again
  task automatic scenario_stale_grants();
    int peer;
    int freezes;
    int dones;
    int empties;
    peer = 13;
    establish_all();
    for (int c = 0; c < CLASSES; c++) a_of_flow[peer*CLASSES+c] = 130 + c;
    grant_free[peer] = 1;
    freezes = freeze_cells[peer];
    dones = done_cells[peer];
    for (int k = 0; k < 40; k++) begin
      if (k == 20) send_op(peer, `GSF_OP_RESYNC_REQ, 0, 0);
      ece_q.push_back(make_ce(`GSF_ET_GRANT, peer, k % CLASSES, 500 + k, 0, 1));
      run_cycles(2);
    end
    wait_freeze(peer, 2, freezes, 4000);
    send_state(peer, 2, 1, 1, 130);
    wait_done_cell(peer, dones, 4000);
    run_cycles(100);
    empties = empties_out[peer];
    grant_free[peer] = 0;
    for (int k = 0; k < 6; k++) begin
      ece_q.push_back(make_ce(`GSF_ET_GRANT, peer, k % CLASSES, 900 + k, 0, 2));
      run_cycles(3);
    end
    settle(3000);
    $display("INFO %0d grants emptied, %0d left after the resync started", empties,
             grants_late[peer]);
    if (grants_late[peer] != 0)
      fail($sformatf("%0d grants left after the resync started", grants_late[peer]));
    if (resync_open[peer]) fail("no DONE cell seen");
  endtask

  // A STATE cell after the done asks for the DONE cell again while grants
  // of the new epoch keep coming. The resend runs with the relation idle,
  // and no grant leaves ahead of its done entries.
  task automatic scenario_redone_grants();
    int peer;
    int at;
    int dones;
    peer = 7;
    establish_all();
    cfg_ctrl_gap = 8'd64;
    owner_round(peer, 2, 1, 1, 70, 'hF, at);
    wait_done_cell(peer, 1, 4000);
    run_cycles(50);
    grant_free[peer] = 1;
    dones = done_cells[peer];
    // One grant every nine cycles keeps a batch of CTRL_GAP cycles within
    // the room of a done set, so the done entries join a batch of grants
    // and do not send it ahead of them
    for (int k = 0; k < 2000 && done_cells[peer] == dones; k++) begin
      if (k == 10) send_state(peer, 2, 1, 1, 70);
      ece_q.push_back(make_ce(`GSF_ET_GRANT, peer, k % CLASSES, 600 + k, 0, 2));
      run_cycles(9);
    end
    settle(3000);
    $display("INFO %0d grants emptied, %0d ahead of the done entries", empties_out[peer],
             grants_ahead[peer]);
    if (done_cells[peer] != dones + 1) fail("no repeated DONE cell");
    if (grants_ahead[peer] != 0)
      fail($sformatf("%0d grants ahead of the done entries of a DONE cell", grants_ahead[peer]));
    if (empties_out[peer] == 0) fail("no grant was in the batch as the done entries went in");
  endtask

  // State and done sets arrive while the batch of their peer fills with
  // other entries and mask acknowledgements. Each leaves whole, once, in a
  // cell of its own opcode.
  task automatic scenario_sets_whole();
    int peer;
    int at;
    int dones;
    int states;
    int epoch;
    int base;
    int sets_before;
    peer = 6;
    establish_all();
    cfg_ctrl_gap = 8'd200;
    sets_before = sets_whole_out;
    for (int round = 0; round < 6; round++) begin
      // Owner side: requests and returns fill the batch during the drain
      epoch = 2 + round;
      base  = 64 * round;
      for (int c = 0; c < CLASSES; c++) a_of_flow[peer*CLASSES+c] = base + c;
      dones = done_cells[peer];
      owner_round(peer, epoch, 1, 1, base, 'hF, at);
      while (done_cells[peer] == dones && cycle - at < 4000) begin
        if ($urandom_range(9) == 0)
          ice_q.push_back(make_ce(
                          ($urandom_range(1) ? `GSF_ET_REQUEST : `GSF_ET_RETURN), peer,
                          $urandom_range(CLASSES - 1), $urandom_range(32767),
                          $urandom_range(2047), 0));
        if ($urandom_range(299) == 0) send_op(peer, `GSF_OP_MASK, 0, 0);
        run_cycles(1);
      end
      if (done_cells[peer] == dones) fail($sformatf("round %0d: no DONE cell", round));
      settle(3000);

      // Source side: grants fill the batch while the state cell repeats
      states = state_cells[peer];
      send_op(peer, `GSF_OP_FREEZE, 0, 100 + round);
      at = cycle;
      while (cycle - at < 5 * cfg_resync_timer) begin
        if ($urandom_range(5) == 0)
          ece_q.push_back(make_ce(`GSF_ET_GRANT, peer, $urandom_range(CLASSES - 1),
                                  $urandom_range(32767), 0, 0));
        if ($urandom_range(299) == 0) send_op(peer, `GSF_OP_MASK, 0, 0);
        run_cycles(1);
      end
      while (ece_q.size() != 0 || s_ece_valid) run_cycles(1);
      if (state_cells[peer] < states + 3)
        fail($sformatf("round %0d: %0d state cells", round, state_cells[peer] - states));
      send_done(peer, 100 + round, 40);
      settle(3000);
      if (peer_resync[peer]) fail($sformatf("round %0d: still in resync", round));
    end
    $display("INFO %0d whole sets sent, %0d set errors", sets_whole_out - sets_before, set_errors);
  endtask

  // Source side: FREEZE from the peer, a whole state cell in answer, then a
  // DONE cell with the entries of classes 0 and 1 only. The relation stays
  // frozen with those two classes thawed, and the credit table model stops,
  // so the scenario gives the state entries itself.
  task automatic thaw_two_classes(int peer, int epoch);
    reg [31:0] words[$];
    int states;
    int at;
    states = state_cells[peer];
    send_op(peer, `GSF_OP_FREEZE, 0, epoch);
    at = cycle;
    while (state_cells[peer] == states && cycle - at < 4000) run_cycles(1);
    if (state_cells[peer] == states) fail("no state cell for the FREEZE");
    credit_model = 0;
    words.delete();
    words.push_back({`GSF_ET_DONE, 3'd0, 15'd0, 11'd80});
    words.push_back({`GSF_ET_DONE, 3'd1, 15'd0, 11'd81});
    receive_cell(peer, `GSF_OP_DONE, 6'h0F, 0, epoch, words);
    run_cycles(100);
    if (!peer_resync[peer]) fail("relation left frozen with classes 2 and 3 missing");
  endtask

  // A repeated state set meets requests and returns of the thawed classes
  // on the same port while the batch of its peer is nearly full. Requests
  // that find no room beside the set send the batch ahead of it, and the
  // set still leaves whole.
  task automatic scenario_thaw_state_room();
    int peer;
    int states;
    int cells;
    int at;
    int set;
    peer = 9;
    establish_all();
    cfg_ctrl_gap = 8'd255;
    thaw_two_classes(peer, 2);

    set = new_read(peer, 2, ice_freeze_stamp[peer]);
    for (int k = 0; k < 8; k++)
      ice_q.push_back(make_ce(`GSF_ET_REQUEST, peer, k % 2, 100 + k, 200 + k, 0));
    ice_q.push_back(read_entry(set, 0));
    for (int k = 0; k < 4; k++)
      ice_q.push_back(make_ce(`GSF_ET_REQUEST, peer, k % 2, 120 + k, 220 + k, 0));
    for (int c = 1; c < CLASSES; c++) begin
      ice_q.push_back(read_entry(set, c));
      ice_q.push_back(make_ce(`GSF_ET_RETURN, peer, c % 2, 130 + c, c, 0));
    end
    states = state_cells[peer];
    cells = cells_per_peer[peer];
    at = cycle;
    while ((ice_q.size() != 0 || s_ice_valid || state_cells[peer] == states) && cycle - at < 2000)
      run_cycles(1);
    if (ice_q.size() != 0 || s_ice_valid) fail("credit entries stopped behind the state set");
    if (state_cells[peer] != states + 1) fail("state set not sent once");
    if (cells_per_peer[peer] < cells + 2) fail("batch not sent ahead of the state set");

    send_done(peer, 2, 90);
    settle(3000);
    if (peer_resync[peer]) fail("relation still in resync after a whole DONE cell");
  endtask

  // Both directions of one pair at once. The controller thaws toward the
  // peer with a state set partly in a nearly full batch, and the peer asks
  // for the DONE cell of the other direction again. The repeated DONE waits
  // for the state cell, grants for the peer fill the room beside the set,
  // and requests received from another peer keep reaching the egress
  // scheduler meanwhile.
  task automatic scenario_redone_thaw();
    reg [31:0] words[$];
    int peer;
    int other;
    int states;
    int dones;
    int at;
    int set;
    peer = 9;
    other = 4;
    establish_all();
    cfg_ctrl_gap = 8'd255;
    thaw_two_classes(peer, 2);
    set = new_read(peer, 2, ice_freeze_stamp[peer]);

    for (int k = 0; k < 4; k++) begin
      ece_q.push_back(make_ce(`GSF_ET_GRANT, peer, k % CLASSES, 700 + k, 0, 1));
      ice_q.push_back(make_ce(`GSF_ET_REQUEST, peer, k % 2, 100 + k, 200 + k, 0));
    end
    ice_q.push_back(read_entry(set, 0));
    ice_q.push_back(make_ce(`GSF_ET_REQUEST, peer, 1, 110, 210, 0));
    ice_q.push_back(read_entry(set, 1));
    at = cycle;
    while ((ice_q.size() != 0 || s_ice_valid || ece_q.size() != 0 || s_ece_valid)
           && cycle - at < 1000)
      run_cycles(1);

    states = state_cells[peer];
    dones = done_cells[peer];
    send_state(peer, 1, 1, 1, 0);
    for (int k = 0; k < 4; k++) ece_q.push_back(make_ce(`GSF_ET_GRANT, peer, k, 710 + k, 0, 1));
    run_cycles(300);
    for (int k = 0; k < 3; k++) begin
      words.delete();
      words.push_back({`GSF_ET_REQUEST, 3'(k), 15'(40 + k), 11'(10 + k)});
      stage_ece.push_back(make_ce(`GSF_ET_REQUEST, other, k, 40 + k, 10 + k, 1));
      receive_cell(other, `GSF_OP_NONE, 6'h0F, 1, 1, words);
    end
    at = cycle;
    while ((rx_q[other%LINKS].size() != 0 || exp_ece_ce.size() != 0) && cycle - at < 300)
      run_cycles(1);
    if (rx_q[other%LINKS].size() != 0 || exp_ece_ce.size() != 0)
      fail("received requests held up while the repeated DONE waits");
    if (done_cells[peer] != dones) fail("repeated DONE cell left while the state set was partly in");
    if (ece_q.size() != 0 || s_ece_valid) fail("grants stopped beside the state set");

    for (int c = 2; c < CLASSES; c++) ice_q.push_back(read_entry(set, c));
    at = cycle;
    while ((state_cells[peer] == states || done_cells[peer] == dones) && cycle - at < 2000)
      run_cycles(1);
    if (state_cells[peer] != states + 1) fail("state set not sent once");
    if (done_cells[peer] != dones + 1) fail("no repeated DONE cell after the state cell");

    send_done(peer, 2, 90);
    settle(3000);
    if (peer_resync[peer]) fail("relation still in resync after a whole DONE cell");
  endtask

  // ----------------------------------------------------------------------------
  // State sets across a thaw or a new freeze epoch
  // ----------------------------------------------------------------------------
  task automatic wait_state_cell(int peer, int since, int limit);
    int start;
    start = cycle;
    while (state_cells[peer] <= since && cycle - start < limit) run_cycles(1);
    if (state_cells[peer] <= since) fail($sformatf("no state cell to peer %0d", peer));
  endtask

  // The read that answers the next repeated FREEZE entry for the peer
  task automatic wait_repeat_read(int peer, int limit, output int id);
    int repeats;
    int start;
    repeats = ice_freeze_repeat[peer];
    start = cycle;
    while (ice_freeze_repeat[peer] == repeats && cycle - start < limit) run_cycles(1);
    if (ice_freeze_repeat[peer] == repeats)
      fail($sformatf("no repeated FREEZE entry for peer %0d", peer));
    id = last_read_of[peer];
  endtask

  task automatic wait_thaw(int peer, int since, int limit);
    int start;
    start = cycle;
    while (thaw_cycle[peer] == since && cycle - start < limit) run_cycles(1);
    if (thaw_cycle[peer] == since) fail($sformatf("relation with peer %0d did not thaw", peer));
  endtask

  // Requests and returns are dropped while their relation is frozen, so a
  // freeze is sent only once every one offered has entered the batch
  function automatic bit credit_waiting();
    foreach (ice_q[k]) if (ice_q[k][`GSF_CE_TYPE] != `GSF_ET_STATE) return 1;
    if (s_ice_valid && s_ice[`GSF_CE_TYPE] != `GSF_ET_STATE) return 1;
    return !s_ice_ready && !last_ice_state;
  endfunction

  task automatic wait_credit_taken(int limit);
    int start;
    start = cycle;
    while (credit_waiting() && cycle - start < limit) run_cycles(1);
    if (credit_waiting()) fail("requests and returns not taken before the freeze");
  endtask

  // First state cell to the peer after `since` of them, and the read it
  // carries
  task automatic first_state_read(int peer, int since, int limit, output int id);
    wait_state_cell(peer, since, limit);
    id = (state_log_read[peer].size() > 0) ? state_log_read[peer][$] : -1;
  endtask

  // Read carried by the first state cell to the peer that started after
  // the given cycle
  function automatic int read_started_after(int peer, int at);
    foreach (state_log_start[peer][k])
      if (state_log_start[peer][k] > at) return state_log_read[peer][k];
    return -1;
  endfunction

  task automatic wait_state_after(int peer, int at, int limit, output int id);
    int start;
    start = cycle;
    while (read_started_after(peer, at) < 0 && cycle - start < limit) run_cycles(1);
    id = read_started_after(peer, at);
    if (id < 0) fail($sformatf("no state cell to peer %0d started after cycle %0d", peer, at));
  endtask

  task automatic wait_done_entry(int peer, int since, int limit);
    int start;
    start = cycle;
    while (done_entry_cycle[peer] == since && cycle - start < limit) run_cycles(1);
    if (done_entry_cycle[peer] == since) fail($sformatf("done cell to peer %0d not taken", peer));
  endtask

  // State cells to the peer that started after the given cycle
  function automatic int cells_started_after(int peer, int at);
    int n;
    n = 0;
    foreach (state_log_start[peer][k]) if (state_log_start[peer][k] > at) n++;
    return n;
  endfunction

  // Source side: a done cell is taken while the set that answers a
  // repeated FREEZE entry is still coming from the credit table, or partly
  // in the batch. Requests and returns then fill the batch, and within a
  // few hundred cycles a grant and the next freeze arrive with a new epoch.
  // Grants for the other direction keep the batch nearly full throughout.
  // The first state cell echoing the new epoch carries a set read after
  // its FREEZE entry reached the credit table.
  task automatic scenario_stale_state_freeze();
    reg [31:0] words[$];
    int peer;
    int epoch;
    int stale;
    int fresh;
    int early;
    int states;
    int thaws;
    int late_rounds;
    int split_rounds;
    peer = 14;
    establish_all();
    cfg_ctrl_gap = 8'd255;
    feed_peer = peer;
    late_rounds = 0;
    split_rounds = 0;
    for (int round = 0; round < 8; round++) begin
      epoch = 2 + 2 * round;
      grant_feed_pct = 12;
      states = state_cells[peer];
      send_op(peer, `GSF_OP_FREEZE, 0, epoch);
      wait_state_cell(peer, states, 2000);

      // Classes below `early` of the next repeated read come soon, the
      // others only after the next freeze has been taken
      early = round % CLASSES;
      for (int c = 0; c < CLASSES; c++)
        plan_delay[c] = (c < early) ? $urandom_range(10, 80) : $urandom_range(600, 700);
      plan_peer  = peer;
      plan_armed = 1;
      wait_repeat_read(peer, 4 * cfg_resync_timer, stale);
      thaws = thaw_cycle[peer];
      send_done(peer, epoch, 40);
      wait_thaw(peer, thaws, 1000);

      credit_feed_pct = 30;
      run_cycles($urandom_range(100, 250));
      credit_feed_pct = 0;
      wait_credit_taken(2000);

      // Grant of the new epoch, then the next freeze on the same link
      words.delete();
      words.push_back({`GSF_ET_GRANT, 3'(round % CLASSES), 15'(100 + round), 11'd0});
      stage_ice.push_back(make_ce(`GSF_ET_GRANT, peer, round % CLASSES, 100 + round, 0, epoch));
      receive_cell(peer, `GSF_OP_NONE, 6'h0F, 1, epoch, words);
      states = state_cells[peer];
      send_op(peer, `GSF_OP_FREEZE, 0, epoch + 1);
      first_state_read(peer, states, 3000, fresh);
      if (fresh < 0 || read_epoch[fresh] != epoch + 1 || read_issue[fresh] < ice_freeze_cycle[peer])
        fail($sformatf("round %0d: first state cell for epoch %0d not read after its FREEZE entry",
                       round, epoch + 1));
      if (read_taken_last[stale] > ice_freeze_cycle[peer]) late_rounds++;
      if (read_taken_first[stale] >= 0 && read_taken_first[stale] < ice_freeze_cycle[peer]
          && read_taken_last[stale] > ice_freeze_cycle[peer])
        split_rounds++;

      grant_feed_pct = 0;
      thaws = thaw_cycle[peer];
      send_done(peer, epoch + 1, 60);
      wait_thaw(peer, thaws, 1000);
      settle(3000);
      if (peer_resync[peer]) fail($sformatf("round %0d: still in resync", round));
    end
    $display("INFO %0d rounds with a stale set taken after the next freeze, %0d split across it",
             late_rounds, split_rounds);
    if (late_rounds == 0 || split_rounds == 0)
      fail("no stale set came from the credit table across the next freeze");
  endtask

  // Source side: a done cell is taken while the set that answers a
  // repeated FREEZE entry is still on its way. No state cell leaves after
  // the thaw, and the next freeze is answered with a set of its own.
  task automatic scenario_stale_state_thaw();
    int peer;
    int epoch;
    int stale;
    int fresh;
    int states;
    int thaws;
    int latency;
    int in_flight;
    peer = 10;
    establish_all();
    in_flight = 0;
    for (int round = 0; round < 6; round++) begin
      epoch = 2 + round;
      states = state_cells[peer];
      send_op(peer, `GSF_OP_FREEZE, 0, epoch);
      first_state_read(peer, states, 2000, fresh);
      if (fresh < 0 || read_epoch[fresh] != epoch || read_issue[fresh] < ice_freeze_cycle[peer])
        fail($sformatf("round %0d: first state cell for epoch %0d not read after its FREEZE entry",
                       round, epoch));

      latency = (round % 3 == 0) ? $urandom_range(5, 30) : $urandom_range(40, 200);
      for (int c = 0; c < CLASSES; c++) plan_delay[c] = latency + 3 * c;
      plan_peer  = peer;
      plan_armed = 1;
      wait_repeat_read(peer, 4 * cfg_resync_timer, stale);
      thaws = thaw_cycle[peer];
      send_done(peer, epoch, 40);
      wait_thaw(peer, thaws, 1000);
      run_cycles(4 * cfg_resync_timer);
      if (read_taken_last[stale] > thaw_cycle[peer]) in_flight++;
      if (read_start[stale] > thaw_cycle[peer])
        fail($sformatf("round %0d: the set read before the thaw left after it", round));
      if (cells_started_after(peer, thaw_cycle[peer]) != 0)
        fail($sformatf("round %0d: %0d state cells after the thaw", round,
                       cells_started_after(peer, thaw_cycle[peer])));
      settle(3000);
      if (peer_resync[peer]) fail($sformatf("round %0d: still in resync", round));
    end
    $display("INFO %0d rounds with the repeated set still on its way at the thaw", in_flight);
    if (in_flight == 0) fail("no repeated set was on its way at the thaw");
  endtask

  // Source side: a freeze with epoch 0 is answered, and the done cell that
  // moves the relation to the epoch after the held one is taken while a
  // repeated set for epoch 0 is on its way or partly in the batch. The done
  // cell holds the entries of classes 0 and 1 only in every other round,
  // which leaves the relation frozen in the new epoch until a whole one.
  task automatic scenario_stale_state_zero();
    reg [31:0] words[$];
    int peer;
    int held;
    int stale;
    int fresh;
    int early;
    int states;
    int thaws;
    int dones;
    int done_at;
    int after_done;
    peer = 15;
    establish_all();
    held = 1;
    after_done = 0;
    for (int round = 0; round < 6; round++) begin
      states = state_cells[peer];
      send_op(peer, `GSF_OP_FREEZE, 0, 0);
      first_state_read(peer, states, 2000, fresh);
      if (state_word0[peer][23:16] != held || state_word0[peer][7:0] != 0)
        fail($sformatf("round %0d: state cell word 0 %h", round, state_word0[peer]));

      early = round % 3;
      for (int c = 0; c < CLASSES; c++)
        plan_delay[c] = (c < early) ? c : $urandom_range(80, 160);
      plan_peer  = peer;
      plan_armed = 1;
      wait_repeat_read(peer, 4 * cfg_resync_timer, stale);
      dones = done_entry_cycle[peer];
      thaws = thaw_cycle[peer];
      if (round % 2 == 0) begin
        words.delete();
        words.push_back({`GSF_ET_DONE, 3'd0, 15'd0, 11'd80});
        words.push_back({`GSF_ET_DONE, 3'd1, 15'd0, 11'd81});
        receive_cell(peer, `GSF_OP_DONE, 6'h0F, 0, held + 1, words);
        wait_done_entry(peer, dones, 1000);
        done_at = done_entry_cycle[peer];
        // Still frozen in the new epoch: the next state cell carries a set
        // read for it
        wait_state_after(peer, done_at, 3 * cfg_resync_timer, fresh);
        if (fresh < 0 || read_epoch[fresh] != held + 1)
          fail($sformatf("round %0d: state cell after the split done not read for epoch %0d",
                         round, held + 1));
        send_done(peer, held + 1, 90);
      end else begin
        send_done(peer, held + 1, 90);
        wait_done_entry(peer, dones, 1000);
        done_at = done_entry_cycle[peer];
      end
      if (read_taken_last[stale] > done_at) after_done++;
      wait_thaw(peer, thaws, 2000);
      run_cycles(3 * cfg_resync_timer);
      if (read_start[stale] > done_at)
        fail($sformatf("round %0d: the set read for epoch 0 left after the done", round));
      if (cells_started_after(peer, thaw_cycle[peer]) != 0)
        fail($sformatf("round %0d: state cell after the thaw", round));
      settle(3000);
      if (peer_resync[peer]) fail($sformatf("round %0d: still in resync", round));
      held++;
    end
    $display("INFO %0d rounds with the epoch 0 set taken after the done", after_done);
    if (after_done == 0) fail("no set for epoch 0 was on its way at the done");
  endtask

  // Every trigger of the specification starts both directions
  task automatic scenario_triggers();
    int freezes_before[NODES];
    int asks[NODES];
    establish_all();
    // Own link down
    for (int p = 0; p < NODES; p++) begin
      freezes_before[p] = freeze_cells[p];
      asks[p]   = ask_cells[p];
    end
    resync_all = 1;
    run_cycles(1);
    resync_all = 0;
    run_cycles(4000);
    for (int p = 0; p < NODES; p++)
      if (cfg_peer_present[p] && (freeze_cells[p] == freezes_before[p] || ask_cells[p] == asks[p]))
        fail($sformatf("link failure: peer %0d not resynced", p));
    // A peer becoming present while enabled
    cfg_peer_present[1] = 1;
    run_cycles(800);
    if (freeze_cells[1] == 0 || ask_cells[1] == 0) fail("new peer not resynced");
  endtask

  // Source side: an own link failure while frozen toward one peer asks the
  // other peers only, and nothing is asked of that peer after its DONE
  task automatic scenario_ask_while_frozen();
    int peer;
    int other;
    int asks;
    int other_asks;
    peer  = 5;
    other = 2;
    establish_all();
    send_op(peer, `GSF_OP_FREEZE, 0, 2);
    run_cycles(400);
    if (!peer_resync[peer]) fail("FREEZE not taken");
    asks       = ask_cells[peer];
    other_asks = ask_cells[other];
    resync_all = 1;
    run_cycles(1);
    resync_all = 0;
    run_cycles(4000);
    if (ask_cells[other] == other_asks) fail("link failure: no resync request to a running peer");
    if (ask_cells[peer] != asks) fail("resync request to a peer the node is frozen toward");
    send_done(peer, 2, 50);
    run_cycles(4 * cfg_resync_timer);
    if (ask_cells[peer] != asks)
      fail($sformatf("%0d resync requests to the peer after its DONE", ask_cells[peer] - asks));
  endtask

  // CTRL.ENABLE cleared while both directions with one peer are in resync:
  // the STATE answer, the DONE after the drain and later entries still leave
  task automatic scenario_enable_low();
    int peer;
    int freezes;
    int states;
    int dones;
    int at;
    peer = 12;
    establish_all();
    for (int c = 0; c < CLASSES; c++) a_of_flow[peer*CLASSES+c] = 120 + c;
    freezes = freeze_cells[peer];
    dones   = done_cells[peer];
    send_op(peer, `GSF_OP_RESYNC_REQ, 0, 0);
    wait_freeze(peer, 2, freezes, 4000);
    cfg_enable = 0;
    run_cycles(50);

    // Source side frozen by the peer
    states = state_cells[peer];
    send_op(peer, `GSF_OP_FREEZE, 0, 2);
    run_cycles(400);
    if (state_cells[peer] == states) fail("FREEZE not answered while disabled");
    if (state_word0[peer][7:0] != 2) fail($sformatf("STATE cell echoes epoch %0d", state_word0[peer][7:0]));

    // Owner side drains and sends DONE
    send_state(peer, 2, 1, 1, 120);
    at = cycle;
    wait_done_cell(peer, dones, 4000);
    if (done_rev[peer] != 2) fail($sformatf("DONE epoch %0d", done_rev[peer]));
    if (done_time[peer] - at < cfg_loss_timeout) fail("drain shorter than LOSS_TIMEOUT");
    for (int c = 0; c < CLASSES; c++)
      if (done_seq_out[peer][c] != 120 + c) fail("DONE entry A");
    send_done(peer, 2, 40);
    run_cycles(400);
    if (peer_resync[peer]) fail("resync not finished while disabled");

    // Credit entries handed in while disabled
    repeat (30) begin
      push_random_entry(peer);
      run_cycles(5);
    end
    settle(3000);
  endtask

  task automatic send_request(int peer, int fwd);
    reg [31:0] words[$];
    words.delete();
    words.push_back({`GSF_ET_REQUEST, 3'd0, 15'd16, 11'd3});
    receive_cell(peer, `GSF_OP_NONE, 6'h0F, fwd, 1, words);
    while (slot_busy.size() > 24) run_cycles(1);
  endtask


  // Reset in mid-traffic, with cells being built and read, then an entry
  // in the first cycle after reset and a normal exchange
  task automatic scenario_reset();
    reg [31:0] words[$];
    int p;
    repeat (400) begin
      if ($urandom_range(99) < 10) push_random_entry($urandom_range(NODES - 1));
      run_cycles(1);
    end
    @(negedge clk);
    rst_n = 0;
    s_ice_valid = 0;
    s_ece_valid = 0;
    s_ctrl_valid = '0;
    buf_rsp_valid = 0;
    nxt_rsp_valid = 0;
    ice_q.delete();
    ece_q.delete();
    model_q.delete();
    model_due_q.delete();
    for (int k = 0; k < NODES; k++) begin
      exp_word[k].delete();
      exp_time[k].delete();
    end
    for (int l = 0; l < LINKS; l++) rx_q[l].delete();
    ibuf_l.delete();
    ibuf_r.delete();
    slot_busy.delete();
    rsp_delay_q.delete();
    rsp_data_q.delete();
    rsp_uncorr_q.delete();
    exp_ice_ce.delete();
    exp_ece_ce.delete();
    arm_exp_q.delete();
    nxt_flow_q.delete();
    repeat (3) @(negedge clk);
    rst_n = 1;
    // Entry in the first cycle after reset
    s_ice = make_ce(`GSF_ET_REQUEST, 7, 2, 55, 3, 0);
    s_ice_valid = 1;
    ice_taken = 0;
    @(posedge clk);
    #1;
    run_cycles(1);
    settle(3000);
    p = cells_per_peer[7];
    if (p == 0) fail("entry offered after reset never sent");
    // Relations start reset after reset: a request of any epoch is stale
    words.delete();
    words.push_back({`GSF_ET_REQUEST, 3'd0, 15'd12, 11'd4});
    stale_expected = stale_seen + 1;
    receive_cell(9, `GSF_OP_NONE, 6'h0F, 0, 0, words);
    settle(2000);
    if (stale_seen != stale_expected) fail("request taken by a reset relation");
  endtask

  // First outputs from random initial state: no cell, entry or request
  // leaves before anything is received or offered
  task automatic scenario_first_outputs();
    int cells;
    cells = cells_out;
    run_cycles(3000);
    if (resync_events != 0) fail("resync without a trigger");
    if (m_ece_count != 0 || m_ice_count != 0) fail("entry to a credit unit without an input");
  endtask
  // ----------------------------------------------------------------------------
  // Main
  // ----------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "compose";
    cycle = 0;
    failures = 0;
    rst_n = 0;
    cfg_enable = 1;
    cfg_node_id = 6'd2;
    cfg_peer_present = 16'hF7FD;
    cfg_resync_timer = 16'd100;
    cfg_loss_timeout = 16'd300;
    credit_model = 0;
    arm_strict = 1;
    strict_done = 0;
    resync_events = 0;
    m_ice_count = 0;
    m_ece_count = 0;
    seta_ready = 0;
    drop_ready = 0;
    mark_valid = 0;
    mark_flow = 0;
    mark_cells = 0;
    for (int p = 0; p < NODES; p++) begin
      freeze_cells[p] = 0;
      done_cells[p] = 0;
      state_cells[p] = 0;
      ask_cells[p] = 0;
      freeze_rev[p] = -1;
      done_rev[p] = -1;
      done_time[p] = 0;
    end
    cfg_ctrl_gap = 8'd64;
    local_mask = 6'h0F;
    resync_all = 0;
    s_ice_valid = 0;
    s_ice = '0;
    s_ece_valid = 0;
    s_ece = '0;
    s_ctrl_valid = '0;
    s_ctrl_desc = '0;
    buf_rsp_valid = 0;
    buf_rsp_uncorr = 0;
    buf_rsp_data = '0;
    nxt_rsp_valid = 0;
    nxt_rsp_seq = 0;
    nxt_rsp_idle = 0;
    next_slot = 0;
    wr_ready_pct = 70;
    cell_ready_pct = 60;
    spray_wait_max = 2;
    discard_pct = 0;
    spray_cell = 0;
    spray_drop = 0;
    spray_left = 0;
    spray_drops = 0;
    spray_held = 0;
    spray_discard = 0;
    max_wait = 0;
    cells_out = 0;
    entries_out = 0;
    cells_in = 0;
    freed = 0;
    rx_slot = 0;
    stale_expected = 0;
    resyncs_expected = 0;
    for (int p = 0; p < NODES; p++) begin
      ice_freeze_seen[p] = 0;
      ice_freeze_repeat[p] = 0;
      ece_freeze_seen[p] = 0;
      owner_busy[p] = 0;
    end
    stale_seen = 0;
    arms_seen  = 0;
    ice_taken  = 0;
    ece_taken  = 0;
    for (int p = 0; p < NODES; p++) begin
      cells_per_peer[p]   = 0;
      done_entries_out[p] = 0;
    end
    for (int k = 0; k < 8; k++) opcode_count[k] = 0;
    set_errors = 0;
    sets_whole_out = 0;
    for (int p = 0; p < NODES; p++) begin
      grant_free[p]   = 0;
      resync_open[p]  = 0;
      resync_cycle[p] = 0;
      empties_out[p]  = 0;
      grants_late[p]  = 0;
      grants_ahead[p] = 0;
    end
    for (int f = 0; f < 64; f++) begin
      a_of_flow[f] = 0;
      flow_idle[f] = 0;
    end
    for (int p = 0; p < NODES; p++) begin
      reads_of[p]         = 0;
      last_read_of[p]     = -1;
      last_read_out[p]    = -1;
      thaw_cycle[p]       = -1;
      done_entry_cycle[p] = -1;
      ice_freeze_cycle[p] = -1;
      ice_freeze_stamp[p] = 0;
    end
    state_base = 300;
    model_last_due = 0;
    plan_armed = 0;
    plan_peer = -1;
    last_ice_state = 0;
    feed_peer = -1;
    grant_feed_pct = 0;
    credit_feed_pct = 0;
    feed_count = 0;
    repeat (5) @(negedge clk);
    rst_n = 1;
    run_cycles(20);
    // The first mask advertisement is answered for every present peer
    begin
      reg [31:0] words[$];
      for (int p = 0; p < NODES; p++) begin
        if (!cfg_peer_present[p]) continue;
        words.delete();
        words.push_back({`GSF_ET_MASK_ACK, 3'd0, 20'd0, 6'h0F});
        receive_cell(p, `GSF_OP_NONE, 6'h0F, 0, 0, words);
      end
      settle(3000);
      // Let the advertisements from reset finish
      run_cycles(NODES * 50);
      for (int p = 0; p < NODES; p++) mask_acks_out[p].delete();
    end
    case (scenario)
      "compose": scenario_compose();
      "counts":  scenario_counts();
      "pair":    scenario_pair();
      "receive": scenario_receive();
      "mask":    scenario_mask();
      "reset":   scenario_reset();
      "resync_egress_reset_same_epoch": scenario_egress_reset_same_epoch();
      "resync_lost_last_cell": scenario_lost_last_cell();
      "resync_no_state": scenario_no_state();
      "resync_double_ask": scenario_double_ask();
      "resync_redone": scenario_redone();
      "resync_stale_freeze": scenario_stale_freeze();
      "resync_epoch_wrap": scenario_epoch_wrap();
      "resync_carry_before_request": scenario_carry_before_request();
      "resync_triggers": scenario_triggers();
      "resync_partial_done": scenario_partial_done();
      "resync_start_during_redone": scenario_start_during_redone();
      "resync_missing_state": scenario_missing_state();
      "first_outputs": scenario_first_outputs();
      "enable_low": scenario_enable_low();
      "sets_whole": scenario_sets_whole();
      "resync_stale_grants": scenario_stale_grants();
      "resync_redone_grants": scenario_redone_grants();
      "resync_ask_while_frozen": scenario_ask_while_frozen();
      "resync_thaw_state_room": scenario_thaw_state_room();
      "resync_redone_thaw": scenario_redone_thaw();
      "resync_stale_state_freeze": scenario_stale_state_freeze();
      "resync_stale_state_thaw": scenario_stale_state_thaw();
      "resync_stale_state_zero": scenario_stale_state_zero();
      default:   fail({"unknown scenario ", scenario});
    endcase
    if (failures == 0) $display("TEST PASS peer_ctl_%s", scenario);
    else $display("TEST FAIL peer_ctl_%s: %s", scenario, first_error);
    $finish;
  end

endmodule
