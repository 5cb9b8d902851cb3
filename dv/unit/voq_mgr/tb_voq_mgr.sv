// ============================================================================
// tb_voq_mgr.sv
// VOQ manager unit test against a list model
// ============================================================================
`include "gsf_defs.vh"

module tb_voq_mgr #(
    parameter NODES      = 16,
    parameter CLASSES    = 4,
    parameter LINKS      = 4,
    parameter IBUF_CELLS = 1024,
    parameter NAME       = "voq_mgr"
);

  localparam VOQS = NODES * CLASSES;
  localparam VOQ_W = $clog2(VOQS);
  localparam SW = `GSF_SLOT_W;
  localparam CTRL_SLOTS = `GSF_CTRL_SLOTS;
  localparam DATA_SLOTS = IBUF_CELLS - CTRL_SLOTS;
  localparam WATCHDOG = 400000;

  // Slot owners in the model
  localparam OWN_FREE = 0;
  localparam OWN_OPEN = 1;
  localparam OWN_LIST = 2;
  localparam OWN_TX = 3;
  localparam OWN_BACK = 4;
  localparam OWN_CFREE = 5;
  localparam OWN_COUT = 6;

  // Directed window operations
  localparam W_NONE = 0;
  localparam W_SPL = 1;
  localparam W_DEQ = 2;
  localparam W_FLUSH = 3;

  // ----------------------------------------------------------------------------
  // Clock, reset and DUT
  // ----------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  logic                    init_done;
  logic                    scrub_en;
  logic                    adm_req_valid;
  logic                    adm_req_ready;
  logic [       VOQ_W-1:0] adm_req_voq;
  logic                    adm_rsp_valid;
  logic                    adm_rsp_accept;
  logic                    free_valid;
  logic [          SW-1:0] free_slot;
  logic                    free_pop;
  logic                    lnk_wr_valid;
  logic                    lnk_wr_ready;
  logic [          SW-1:0] lnk_wr_slot;
  logic [          SW-1:0] lnk_wr_next;
  logic [  `GSF_POS_W-1:0] lnk_wr_pos;
  logic [ `GSF_BCNT_W-1:0] lnk_wr_bcnt;
  logic [`GSF_CRC16_W-1:0] lnk_wr_crc;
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
  logic                    pkt_valid;
  logic [       VOQ_W-1:0] pkt_voq;
  logic [          SW-1:0] pkt_first;
  logic [             7:0] pkt_cells;
  logic                    cur_req_valid;
  logic                    cur_req_ready;
  logic                    cur_req_write;
  logic [          SW-1:0] cur_req_slot;
  logic [          SW-1:0] cur_req_next;
  logic                    cur_rsp_valid;
  logic [             7:0] cur_rsp_cells;
  logic [          SW-1:0] cur_rsp_next;
  logic                    deq_valid;
  logic [       VOQ_W-1:0] deq_voq;
  logic                    deq_cnt_valid;
  logic [       VOQ_W-1:0] deq_cnt_voq;
  logic                    deq_cnt_more;
  logic                    deq_real;
  logic                    deq_last;
  logic                    deq_rsp_valid;
  logic [          SW-1:0] deq_rsp_slot;
  logic [  `GSF_POS_W-1:0] deq_rsp_pos;
  logic [ `GSF_BCNT_W-1:0] deq_rsp_bcnt;
  logic [`GSF_CRC16_W-1:0] deq_rsp_crc;
  logic                    deq_rsp_uncorr;
  logic                    ne_valid;
  logic [       VOQ_W-1:0] ne_voq;
  logic                    flush_valid;
  logic                    flush_ready;
  logic [       VOQ_W-1:0] flush_voq;
  logic                    flush_done_valid;
  logic [       VOQ_W-1:0] flush_done_voq;
  logic [            15:0] flush_done_cells;
  logic [       LINKS-1:0] rel_valid;
  logic [       LINKS-1:0] rel_ready;
  logic [    LINKS*SW-1:0] rel_slot;
  logic [       LINKS-1:0] rel_ctrl;
  logic                    cpool_valid;
  logic [          SW-1:0] cpool_slot;
  logic                    cpool_pop;
  logic                    ind_req_valid;
  logic                    ind_req_ready;
  logic                    ind_req_write;
  logic [       VOQ_W-1:0] ind_req_voq;
  logic [            15:0] ind_req_wdata;
  logic                    ind_rsp_valid;
  logic [            15:0] ind_rsp_threshold;
  logic [            15:0] ind_rsp_occupancy;
  logic [            SW:0] free_count;
  logic                    ecc_corr;
  logic                    ecc_uncorr;
  logic                    ecc_repair;

  gsf_voq_mgr #(
      .NODES     (NODES),
      .CLASSES   (CLASSES),
      .LINKS     (LINKS),
      .IBUF_CELLS(IBUF_CELLS)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .init_done        (init_done),
      .scrub_en         (scrub_en),
      .adm_req_valid    (adm_req_valid),
      .adm_req_ready    (adm_req_ready),
      .adm_req_voq      (adm_req_voq),
      .adm_rsp_valid    (adm_rsp_valid),
      .adm_rsp_accept   (adm_rsp_accept),
      .free_valid       (free_valid),
      .free_slot        (free_slot),
      .free_pop         (free_pop),
      .lnk_wr_valid     (lnk_wr_valid),
      .lnk_wr_ready     (lnk_wr_ready),
      .lnk_wr_slot      (lnk_wr_slot),
      .lnk_wr_next      (lnk_wr_next),
      .lnk_wr_pos       (lnk_wr_pos),
      .lnk_wr_bcnt      (lnk_wr_bcnt),
      .lnk_wr_crc       (lnk_wr_crc),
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
      .held_valid       (1'b0),
      .held_voq         ({VOQ_W{1'b0}}),
      .held_cells       (8'd0),
      .pkt_valid        (pkt_valid),
      .pkt_voq          (pkt_voq),
      .pkt_first        (pkt_first),
      .pkt_cells        (pkt_cells),
      .cur_req_valid    (cur_req_valid),
      .cur_req_ready    (cur_req_ready),
      .cur_req_write    (cur_req_write),
      .cur_req_slot     (cur_req_slot),
      .cur_req_next     (cur_req_next),
      .cur_rsp_valid    (cur_rsp_valid),
      .cur_rsp_cells    (cur_rsp_cells),
      .cur_rsp_next     (cur_rsp_next),
      .deq_valid        (deq_valid),
      .deq_voq          (deq_voq),
      .deq_cnt_valid    (deq_cnt_valid),
      .deq_cnt_voq      (deq_cnt_voq),
      .deq_cnt_more     (deq_cnt_more),
      .deq_real         (deq_real),
      .deq_last         (deq_last),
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
      .ind_req_valid    (ind_req_valid),
      .ind_req_ready    (ind_req_ready),
      .ind_req_write    (ind_req_write),
      .ind_req_voq      (ind_req_voq),
      .ind_req_wdata    (ind_req_wdata),
      .ind_rsp_valid    (ind_rsp_valid),
      .ind_rsp_threshold(ind_rsp_threshold),
      .ind_rsp_occupancy(ind_rsp_occupancy),
      .free_count       (free_count),
      .ecc_corr         (ecc_corr),
      .ecc_uncorr       (ecc_uncorr),
      .ecc_repair       (ecc_repair)
  );

  // ----------------------------------------------------------------------------
  // Model state
  // ----------------------------------------------------------------------------
  int owner     [IBUF_CELLS];
  int vlist     [      VOQS] [$];
  int thr       [      VOQS];
  int d_pos     [IBUF_CELLS];
  int d_bcnt    [IBUF_CELLS];
  int d_crc     [IBUF_CELLS];
  int pcl_model [IBUF_CELLS];
  int pnx_model [IBUF_CELLS];
  bit first_live[IBUF_CELLS];
  bit pkt_seen  [IBUF_CELLS];
  int last_deq  [      VOQS];

  typedef struct {
    int voq;
    int more;
    int cyc;
    int slot;
    int pos;
    int bcnt;
    int crc;
    bit uncorr;
    bit last;
  } deq_exp_t;

  // A flush of a VOQ inside a packet waits for the packet's last cell
  bit       mid           [      VOQS];
  bit       pend          [      VOQS];
  int       exp_last      [         $];
  int       flush_waits;
  int       flush_removes_deq;
  int       last_skip;

  deq_exp_t exp_cnt       [         $];
  deq_exp_t exp_rsp       [         $];
  int       exp_adm       [         $];
  int       exp_ind_thr   [         $];
  int       exp_ind_occ   [         $];
  int       exp_ne        [         $];
  int       exp_pkt_voq   [         $];
  int       exp_pkt_first [         $];
  int       exp_pkt_cells [         $];
  int       exp_fl_voq    [         $];
  int       exp_fl_cells  [         $];
  int       exp_cur_cells [         $];
  int       exp_cur_next  [         $];

  // Descriptor words with an injected double-bit error
  bit       dsc_bad       [IBUF_CELLS];
  bit       uncorr_ok;
  int       uncorr_flags;

  // Requests taken in this cycle, dropped after the clock edge
  bit       done_spl;
  bit       done_adm_req;
  bit       done_flush;
  bit       done_ind_req;
  bit       done_drop;
  bit       done_cur_req;

  int       cyc;
  int       errors;
  int       repairs;
  string    first_error;

  // Coverage of the directed window
  int       window_hits;
  int       window_ops;
  int       appends;
  int       tail_appends;
  int       ops_deq;
  int       ops_spl;
  int       ops_flush;
  int       ops_drop;
  int       ops_empty_deq;
  int       ops_refused;

  function automatic void fail(input string msg);
    if (errors == 0) first_error = msg;
    errors++;
    $display("ERROR cycle %0d: %s", cyc, msg);
  endfunction

  // ----------------------------------------------------------------------------
  // Segmenter role: build a chain, write entries, then splice or drop
  // ----------------------------------------------------------------------------
  localparam SEG_IDLE = 0;
  localparam SEG_POP = 1;
  localparam SEG_WR = 2;
  localparam SEG_FIN = 3;
  localparam SEG_READY = 4;

  int seg_state;
  int seg_n;
  int seg_voq;
  bit seg_drop;
  int seg_chain                                                  [$];
  int seg_wr_index;
  bit seg_hold;  // park the written chain instead of splicing it
  int spl_chain                                                  [$];
  // Chains of splices taken by the port and not yet issued, flattened
  int spl_wait_cells                                             [$];
  int spl_wait_voq                                               [$];
  int spl_wait_slots                                             [$];
  int prep                                                       [3] [$];
  int prep_count;

  task automatic seg_start(input int voq, input int n, input bit drop, input bit hold);
    seg_state = SEG_POP;
    seg_n = n;
    seg_voq = voq;
    seg_drop = drop;
    seg_hold = hold;
    seg_chain.delete();
    seg_wr_index = 0;
  endtask

  // Entries for a dropped chain skip the last cell half of the time
  function automatic int seg_entries();
    if (seg_drop && (seg_n > 0) && (($urandom % 2) == 0)) return seg_n - 1;
    return seg_n;
  endfunction

  int seg_entry_target;
  int cyc_base;

  task automatic seg_drive();
    free_pop     = 1'b0;
    lnk_wr_valid = 1'b0;
    case (seg_state)
      SEG_POP: free_pop = free_valid;
      SEG_WR: begin
        if (seg_wr_index < seg_entry_target) begin
          lnk_wr_valid = 1'b1;
          lnk_wr_slot = SW'(seg_chain[seg_wr_index]);
          lnk_wr_next  = (seg_wr_index + 1 < seg_n) ? SW'(seg_chain[seg_wr_index+1]) :
              SW'((cyc_base * 13) % IBUF_CELLS);
          lnk_wr_pos = {(seg_wr_index == seg_n - 1), (seg_wr_index == 0)};
          lnk_wr_bcnt = 6'(1 + (seg_chain[seg_wr_index] * 7 + seg_n) % 56);
          lnk_wr_crc = 16'(seg_chain[seg_wr_index] * 40503 + cyc_base);
        end
      end
      SEG_FIN: begin
        if (seg_drop) begin
          drop_valid = 1'b1;
          drop_head  = SW'(seg_chain[0]);
          drop_tail  = SW'(seg_chain[seg_n-1]);
          drop_cells = 8'(seg_n);
        end else begin
          spl_chain = seg_chain;
          spl_valid = 1'b1;
          spl_voq   = VOQ_W'(seg_voq);
          spl_head  = SW'(seg_chain[0]);
          spl_tail  = SW'(seg_chain[seg_n-1]);
          spl_cells = 8'(seg_n);
        end
      end
      default: begin
      end
    endcase
  endtask

  // ----------------------------------------------------------------------------
  // Link transmitter role: release dequeued and control slots later
  // ----------------------------------------------------------------------------
  int tx_slot[$];
  int tx_due[$];
  bit tx_ctrl[$];
  bit rel_busy[LINKS];
  int rel_slot_v[LINKS];
  bit rel_ctrl_v[LINKS];
  int rel_delay_max;

  task automatic rel_drive();
    for (int link = 0; link < LINKS; link++) begin
      if (!rel_busy[link] && (tx_slot.size() > 0) && (($urandom % 3) == 0)) begin
        int pick;
        pick = $urandom % tx_slot.size();
        if (tx_due[pick] <= cyc) begin
          rel_busy[link]   = 1'b1;
          rel_slot_v[link] = tx_slot[pick];
          rel_ctrl_v[link] = tx_ctrl[pick];
          tx_slot.delete(pick);
          tx_due.delete(pick);
          tx_ctrl.delete(pick);
        end
      end
      rel_valid[link]       = rel_busy[link];
      rel_slot[link*SW+:SW] = SW'(rel_slot_v[link]);
      rel_ctrl[link]        = rel_ctrl_v[link];
    end
  endtask

  // ----------------------------------------------------------------------------
  // Observation and model update, once per cycle after the inputs settle
  // ----------------------------------------------------------------------------
  // Every cell still on the list goes back, and one completion is expected
  function automatic void remove_list(input int v);
    exp_fl_voq.push_back(v);
    exp_fl_cells.push_back(vlist[v].size());
    foreach (vlist[v][i]) begin
      owner[vlist[v][i]] = OWN_BACK;
      first_live[vlist[v][i]] = 1'b0;
      pkt_seen[vlist[v][i]] = 1'b0;
    end
    vlist[v].delete();
  endfunction

  task automatic observe();
    deq_exp_t e;
    int       fires;

    // Coverage of chains appended to a running flush walk
    if (dut.u_link.u_flush_walk.load_append) begin
      appends++;
      if (dut.u_link.u_flush_walk.at_tail) tail_appends++;
    end

    // Valid-only outputs of this cycle
    if (deq_cnt_valid) begin
      if (exp_cnt.size() == 0) fail("deq_cnt without dequeue");
      else begin
        e = exp_cnt.pop_front();
        if (e.cyc + 2 != cyc) fail($sformatf("deq_cnt latency %0d", cyc - e.cyc));
        if (deq_real != (e.slot >= CTRL_SLOTS)) fail("deq_real mismatch");
        if (deq_cnt_voq != VOQ_W'(e.voq) || deq_cnt_more != e.more[0])
          fail(
              $sformatf(
              "deq_cnt voq %0d more %0d, expected %0d %0d", deq_cnt_voq, deq_cnt_more, e.voq, e.more
              ));
      end
    end
    if (deq_last && cyc != last_skip) begin
      if (exp_last.size() == 0 || exp_last[0] + 3 != cyc) fail("deq_last not expected");
      else void'(exp_last.pop_front());
    end
    if (exp_last.size() > 0 && exp_last[0] + 3 < cyc) fail("deq_last missing");
    if (deq_rsp_valid) begin
      if (exp_rsp.size() == 0) fail("deq_rsp without dequeue");
      else begin
        e = exp_rsp.pop_front();
        if (cyc - e.cyc > 4) fail($sformatf("deq_rsp latency %0d", cyc - e.cyc));
        // A descriptor read with a double-bit error carries the slot and the flag only
        if (deq_rsp_slot != SW'(e.slot) || deq_rsp_uncorr != e.uncorr ||
            (!e.uncorr && (deq_rsp_pos != 2'(e.pos) || deq_rsp_bcnt != 6'(e.bcnt) ||
                           deq_rsp_crc != 16'(e.crc))))
          fail($sformatf(
               "deq_rsp slot %0d pos %0d bcnt %0d crc %h, expected %0d %0d %0d %h",
               deq_rsp_slot,
               deq_rsp_pos,
               deq_rsp_bcnt,
               deq_rsp_crc,
               e.slot,
               e.pos,
               e.bcnt,
               e.crc
               ));
      end
    end
    if (adm_rsp_valid) begin
      if (exp_adm.size() == 0) fail("adm_rsp without request");
      else if (adm_rsp_accept != exp_adm.pop_front() [0]) fail("adm_rsp accept mismatch");
    end
    if (ind_rsp_valid) begin
      if (exp_ind_thr.size() == 0) fail("ind_rsp without request");
      else begin
        int t;
        int o;
        t = exp_ind_thr.pop_front();
        o = exp_ind_occ.pop_front();
        if (ind_rsp_threshold != 16'(t) || ind_rsp_occupancy != 16'(o))
          fail($sformatf(
               "ind_rsp %0d/%0d, expected %0d/%0d", ind_rsp_threshold, ind_rsp_occupancy, t, o));
      end
    end
    if (ne_valid) begin
      if (exp_ne.size() == 0) fail("ne without splice on an empty VOQ");
      else if (ne_voq != VOQ_W'(exp_ne.pop_front())) fail("ne voq mismatch");
    end
    if (pkt_valid) begin
      if (exp_pkt_voq.size() == 0) fail("pkt without splice");
      else begin
        int v;
        int f;
        int c;
        v = exp_pkt_voq.pop_front();
        f = exp_pkt_first.pop_front();
        c = exp_pkt_cells.pop_front();
        if (pkt_voq != VOQ_W'(v) || pkt_first != SW'(f) || pkt_cells != 8'(c)) fail("pkt mismatch");
        if (first_live[f]) pkt_seen[f] = 1'b1;
      end
    end
    if (flush_done_valid) begin
      if (exp_fl_voq.size() == 0) fail("flush_done without flush");
      else begin
        int v;
        int c;
        v = exp_fl_voq.pop_front();
        c = exp_fl_cells.pop_front();
        if (flush_done_voq != VOQ_W'(v) || flush_done_cells != 16'(c))
          fail($sformatf(
               "flush_done %0d/%0d, expected %0d/%0d", flush_done_voq, flush_done_cells, v, c));
      end
    end
    if (cur_rsp_valid) begin
      if (exp_cur_cells.size() == 0) fail("cur_rsp without read");
      else begin
        int c;
        int n;
        c = exp_cur_cells.pop_front();
        n = exp_cur_next.pop_front();
        if (cur_rsp_cells != 8'(c) || cur_rsp_next != SW'(n))
          fail($sformatf("cur_rsp %0d/%0d, expected %0d/%0d", cur_rsp_cells, cur_rsp_next, c, n));
      end
    end
    if (ecc_repair) repairs++;
    if (ecc_uncorr && !uncorr_ok) fail("uncorrectable ECC error");
    if (deq_rsp_valid && deq_rsp_uncorr) uncorr_flags++;

    // Operations entering the state pipeline, at most one per cycle
    fires = 0;
    if (deq_valid) begin
      fires++;
      if (last_deq[deq_voq] + 2 > cyc) fail("test drove a dequeue too soon");
      last_deq[deq_voq] = cyc;
      ops_deq++;
      e.voq = deq_voq;
      e.cyc = cyc;
      if (vlist[deq_voq].size() == 0) begin
        ops_empty_deq++;
        e.more = 0;
        e.slot = 0;
        e.pos = 0;
        e.bcnt = 0;
        e.crc = 0;
        e.uncorr = 1'b0;
      end else begin
        int s;
        bit ends;
        s = vlist[deq_voq].pop_front();
        e.more = (vlist[deq_voq].size() > 0) && !pend[deq_voq];
        e.slot = s;
        // The list running out ends the packet too
        ends = d_pos[s][1] || (vlist[deq_voq].size() == 0);
        if (dsc_bad[s]) last_skip = cyc + 3;
        else if (d_pos[s][1]) exp_last.push_back(cyc);
        mid[deq_voq] = !ends;
        if (pend[deq_voq]) begin
          if (ends) begin
            flush_removes_deq++;
            remove_list(deq_voq);
            pend[deq_voq] = 1'b0;
          end else begin
            exp_ne.push_back(deq_voq);
          end
        end
        e.pos = d_pos[s];
        e.bcnt = d_bcnt[s];
        e.crc = d_crc[s];
        e.uncorr = dsc_bad[s];
        dsc_bad[s] = 1'b0;
        owner[s] = OWN_TX;
        first_live[s] = 1'b0;
        pkt_seen[s] = 1'b0;
        tx_slot.push_back(s);
        tx_due.push_back(cyc + 1 + $urandom % rel_delay_max);
        tx_ctrl.push_back(1'b0);
      end
      exp_cnt.push_back(e);
      exp_rsp.push_back(e);
    end
    // Requests other than the dequeue are buffered at their ports, so the
    // model takes them when the pipeline issues them
    if (spl_valid && spl_ready) begin
      if (spl_chain.size() != spl_cells || spl_chain[0] != spl_head) fail("test splice mismatch");
      spl_wait_cells.push_back(spl_chain.size());
      spl_wait_voq.push_back(int'(spl_voq));
      foreach (spl_chain[i]) spl_wait_slots.push_back(spl_chain[i]);
      done_spl = 1'b1;
      if (seg_state == SEG_FIN) seg_state = SEG_IDLE;
    end
    if (dut.s0_spl) begin
      int v;
      int n;
      int chain[$];
      fires++;
      ops_spl++;
      v = dut.spl_q_voq;
      if (spl_wait_cells.size() == 0) fail("splice issued without one taken");
      else begin
        n = spl_wait_cells.pop_front();
        void'(spl_wait_voq.pop_front());
        repeat (n) chain.push_back(spl_wait_slots.pop_front());
        if (vlist[v].size() == 0) begin
          exp_ne.push_back(v);
          mid[v] = 1'b0;
        end
        foreach (chain[i]) begin
          vlist[v].push_back(chain[i]);
          owner[chain[i]] = OWN_LIST;
        end
        exp_pkt_voq.push_back(v);
        exp_pkt_first.push_back(chain[0]);
        exp_pkt_cells.push_back(chain.size());
        pcl_model[chain[0]] = chain.size();
        first_live[chain[0]] = 1'b1;
        pkt_seen[chain[0]] = 1'b0;
      end
    end
    if (adm_req_valid && adm_req_ready) done_adm_req = 1'b1;
    if (dut.s0_adm) begin
      int v;
      int ahead;
      fires++;
      v = dut.adm_voq;

      // Splices taken and not yet issued count toward the check
      ahead = 0;
      foreach (spl_wait_voq[i]) if (spl_wait_voq[i] == v) ahead += spl_wait_cells[i];
      exp_adm.push_back(vlist[v].size() + ahead < thr[v]);
      if (vlist[v].size() + ahead >= thr[v]) ops_refused++;
    end
    if (flush_valid && flush_ready) done_flush = 1'b1;
    if (dut.s0_flush) begin
      int v;
      fires++;
      ops_flush++;
      v = dut.flush_voq_held;
      if (mid[v] && vlist[v].size() > 0) begin
        pend[v] = 1'b1;
        flush_waits++;
      end else begin
        remove_list(v);
      end
    end
    if (ind_req_valid && ind_req_ready) done_ind_req = 1'b1;
    if (dut.s0_ind) begin
      int v;
      fires++;
      v = dut.ind_q_voq;
      if (dut.ind_q_write) thr[v] = dut.ind_q_wdata;
      exp_ind_thr.push_back(thr[v]);
      exp_ind_occ.push_back(vlist[v].size());
    end
    if (fires > 1) fail("more than one state operation accepted in a cycle");

    // Other handshakes
    if (drop_valid && drop_ready) begin
      ops_drop++;
      foreach (seg_chain[i]) owner[seg_chain[i]] = OWN_BACK;
      done_drop = 1'b1;
      seg_state = SEG_IDLE;
    end
    if (free_pop && free_valid) begin
      int s;
      s = free_slot;
      if (s < CTRL_SLOTS) fail($sformatf("free FIFO gave control slot %0d", s));
      else if (owner[s] != OWN_FREE && owner[s] != OWN_BACK)
        fail($sformatf("free FIFO gave slot %0d held elsewhere (%0d)", s, owner[s]));
      owner[s] = OWN_OPEN;
      seg_chain.push_back(s);
      if (seg_chain.size() == seg_n) begin
        cyc_base = cyc;
        seg_state = SEG_WR;
        seg_entry_target = seg_entries();
      end
    end
    if (lnk_wr_valid && lnk_wr_ready) begin
      d_pos[lnk_wr_slot]  = lnk_wr_pos;
      d_bcnt[lnk_wr_slot] = lnk_wr_bcnt;
      d_crc[lnk_wr_slot]  = lnk_wr_crc;
      seg_wr_index++;
    end
    if (seg_state == SEG_WR && seg_wr_index >= seg_entry_target) begin
      if (seg_hold) begin
        prep[prep_count] = seg_chain;
        prep_count++;
        seg_state = SEG_IDLE;
      end else begin
        seg_state = SEG_FIN;
      end
    end
    for (int link = 0; link < LINKS; link++) begin
      if (rel_valid[link] && rel_ready[link]) begin
        int s;
        s = rel_slot_v[link];
        if (rel_ctrl_v[link]) begin
          if (owner[s] != OWN_COUT) fail("control release of a slot not out");
          owner[s] = OWN_CFREE;
        end else begin
          if (owner[s] != OWN_TX) fail("release of a slot not in transmission");
          owner[s] = OWN_FREE;
        end
        rel_busy[link] = 1'b0;
      end
    end
    if (cpool_pop && cpool_valid) begin
      int s;
      s = cpool_slot;
      if (s >= CTRL_SLOTS || owner[s] != OWN_CFREE)
        fail($sformatf("control pool gave slot %0d (%0d)", s, owner[s]));
      owner[s] = OWN_COUT;
      tx_slot.push_back(s);
      tx_due.push_back(cyc + 1 + $urandom % 20);
      tx_ctrl.push_back(1'b1);
    end
    if (cur_req_valid && cur_req_ready) begin
      if (cur_req_write) pnx_model[cur_req_slot] = cur_req_next;
      else begin
        exp_cur_cells.push_back(pcl_model[cur_req_slot]);
        exp_cur_next.push_back(pnx_model[cur_req_slot]);
      end
      done_cur_req = 1'b1;
    end
  endtask

  // ----------------------------------------------------------------------------
  // One clock cycle: drive at the falling edge, observe before the rising one
  // ----------------------------------------------------------------------------
  bit rand_on;
  int window_op;
  int voq_set[$];

  // Runs after the rising edge, so a taken request drops only then
  task automatic clear_pulses();
    deq_valid = 1'b0;
    cpool_pop = 1'b0;
    if (done_spl) spl_valid = 1'b0;
    if (done_adm_req) adm_req_valid = 1'b0;
    if (done_flush) flush_valid = 1'b0;
    if (done_ind_req) ind_req_valid = 1'b0;
    if (done_drop) drop_valid = 1'b0;
    if (done_cur_req) cur_req_valid = 1'b0;
    done_spl = 1'b0;
    done_adm_req = 1'b0;
    done_flush = 1'b0;
    done_ind_req = 1'b0;
    done_drop = 1'b0;
    done_cur_req = 1'b0;
  endtask

  function automatic int pick_voq();
    return voq_set[$urandom%voq_set.size()];
  endfunction

  task automatic random_drive();
    // Segmenter
    if (seg_state == SEG_IDLE && ($urandom % 4) == 0) begin
      int n;
      n = 1 + $urandom % 6;
      if (($urandom % 10) == 0) n = 1 + $urandom % 40;
      seg_start(pick_voq(), n, ($urandom % 5) == 0, 1'b0);
    end
    // Scheduler
    if (($urandom % 3) == 0) begin
      int v;
      v = pick_voq();
      if (last_deq[v] + 2 <= cyc && (vlist[v].size() > 0 || ($urandom % 8) == 0)) begin
        deq_valid = 1'b1;
        deq_voq   = VOQ_W'(v);
      end
    end
    // Admission, flush, indirect access
    if (!adm_req_valid && ($urandom % 6) == 0) begin
      adm_req_valid = 1'b1;
      adm_req_voq   = VOQ_W'(pick_voq());
    end
    if (!flush_valid && ($urandom % 300) == 0) begin
      flush_valid = 1'b1;
      flush_voq   = VOQ_W'(pick_voq());
    end
    if (!ind_req_valid && ($urandom % 40) == 0) begin
      ind_req_valid = 1'b1;
      ind_req_write = ($urandom % 2) == 0;
      ind_req_voq   = VOQ_W'(pick_voq());
      ind_req_wdata = (($urandom % 3) == 0) ? 16'(DATA_SLOTS) : 16'(4 + $urandom % 40);
    end
    // Control pool
    cpool_pop = cpool_valid && (($urandom % 25) == 0);
    // Cursor reads and writes of queued first cells
    if (!cur_req_valid && ($urandom % 5) == 0) begin
      int v;
      v = pick_voq();
      foreach (vlist[v][i]) begin
        if (pkt_seen[vlist[v][i]] && ($urandom % 3) == 0) begin
          cur_req_valid = 1'b1;
          cur_req_write = ($urandom % 2) == 0;
          cur_req_slot  = SW'(vlist[v][i]);
          cur_req_next  = SW'($urandom % DATA_SLOTS);
          break;
        end
      end
    end
  endtask

  task automatic cycle();
    @(negedge clk);
    if (rand_on) random_drive();
    seg_drive();
    rel_drive();
    #1;
    cyc++;
    if ((window_op == W_SPL && spl_ready) || (window_op == W_DEQ) ||
        (window_op == W_FLUSH && flush_ready))
      window_hits++;
    observe();
    @(posedge clk);
    #1;
    clear_pulses();
    if (cyc > WATCHDOG) begin
      $display("TEST FAIL %s: watchdog at cycle %0d", NAME, cyc);
      $finish;
    end
  endtask

  task automatic idle(input int n);
    repeat (n) cycle();
  endtask

  // Wait until the segmenter role has nothing in progress and expected
  // answers are all in
  task automatic settle();
    int guard;
    guard = 0;
    while ((seg_state != SEG_IDLE || drop_valid || spl_valid || adm_req_valid || flush_valid ||
            ind_req_valid || cur_req_valid || exp_fl_voq.size() > 0 || exp_rsp.size() > 0 ||
            !dut.spl_empty || !dut.adm_empty || !dut.flush_empty || !dut.ind_empty ||
            !dut.drop_empty || !dut.lnk_empty) &&
           guard < 20000) begin
      cycle();
      guard++;
    end
    if (guard >= 20000) fail("settle timed out");
  endtask

  // Dequeue everything, let every slot come back, then check the count
  task automatic drain_all();
    bit busy;
    settle();
    do begin
      busy = 1'b0;
      for (int v = 0; v < VOQS; v++) begin
        if (vlist[v].size() > 0) begin
          busy = 1'b1;
          if (last_deq[v] + 2 <= cyc + 1) begin
            deq_valid = 1'b1;
            deq_voq   = VOQ_W'(v);
            cycle();
          end
        end
      end
      if (busy) cycle();
    end while (busy);
    settle();
    while (tx_slot.size() > 0 || rel_busy.or() != 1'b0) cycle();
    // Walkers return flushed and dropped chains in the background
    begin
      int guard;
      guard = 0;
      while (free_count != DATA_SLOTS && guard < 5000) begin
        cycle();
        guard++;
      end
    end
    idle(20);
    for (int s = 0; s < IBUF_CELLS; s++) begin
      if (owner[s] == OWN_BACK) owner[s] = OWN_FREE;
    end
    if (free_count != DATA_SLOTS)
      fail($sformatf("free_count %0d after drain, expected %0d", free_count, DATA_SLOTS));
  endtask

  // ----------------------------------------------------------------------------
  // Directed window: every interleaving of splice, dequeue and flush
  // ----------------------------------------------------------------------------
  task automatic prepare_chain(input int voq, input int n);
    seg_start(voq, n, 1'b0, 1'b1);
    while (seg_state != SEG_IDLE) cycle();
  endtask

  task automatic fill_voq(input int voq, input int n);
    seg_start(voq, n, 1'b0, 1'b0);
    while (seg_state != SEG_IDLE || !dut.spl_empty) cycle();
  endtask

  task automatic run_window(input int voq, input int fill, input int a, input int b, input int c);
    int ops  [3];
    int used;
    ops[0] = a;
    ops[1] = b;
    ops[2] = c;
    if (fill > 0) fill_voq(voq, fill);
    idle(6);
    // Chains for the window are written ahead and parked
    prep_count = 0;
    foreach (ops[i]) if (ops[i] == W_SPL) prepare_chain(voq, 1 + $urandom % 3);
    used = 0;
    for (int i = 0; i < 3; i++) begin
      case (ops[i])
        W_SPL: begin
          spl_chain = prep[used];
          used++;
          spl_valid = 1'b1;
          spl_voq   = VOQ_W'(voq);
          spl_head  = SW'(spl_chain[0]);
          spl_tail  = SW'(spl_chain[spl_chain.size()-1]);
          spl_cells = 8'(spl_chain.size());
        end
        W_DEQ: begin
          deq_valid = 1'b1;
          deq_voq   = VOQ_W'(voq);
        end
        W_FLUSH: begin
          flush_valid = 1'b1;
          flush_voq   = VOQ_W'(voq);
        end
        default: begin
        end
      endcase
      window_op = ops[i];
      if (ops[i] != W_NONE) window_ops++;
      cycle();
      // A late splice keeps its place in order behind the window
      while (spl_valid) cycle();
    end
    window_op = W_NONE;
    drain_all();
  endtask

  // ----------------------------------------------------------------------------
  // Directed flushes at packet boundaries
  // ----------------------------------------------------------------------------
  task automatic deq_when_free(input int voq);
    while (last_deq[voq] + 2 > cyc + 1) cycle();
    deq_valid = 1'b1;
    deq_voq   = VOQ_W'(voq);
    cycle();
  endtask

  // Flush command, issue timed against the 16-cycle limit
  task automatic flush_timed(input int voq);
    int waited;
    flush_valid = 1'b1;
    flush_voq   = VOQ_W'(voq);
    waited      = 0;
    while (flush_valid || !dut.flush_empty) begin
      cycle();
      waited++;
    end
    if (waited > 16) fail($sformatf("flush accepted after %0d cycles", waited));
  endtask

  // A started packet is sent to its end, packets queued before the flush
  // takes effect go with it, and packets queued after it stay
  task automatic run_flush_started(input int voq, input int first, input int second);
    fill_voq(voq, first);
    fill_voq(voq, second);
    idle(6);
    deq_when_free(voq);
    idle(4);
    flush_timed(voq);
    if (!pend[voq]) fail("flush of a started packet not held");
    fill_voq(voq, 2);
    while (pend[voq]) begin
      deq_when_free(voq);
      idle(3);
    end
    settle();
    fill_voq(voq, 3);
    settle();
    if (vlist[voq].size() != 3) fail("packet queued after the flush was removed");
    drain_all();
  endtask

  // A second flush while the walker still returns a long list, and two
  // held flushes released by dequeues in consecutive cycles
  task automatic run_flush_overlap();
    fill_voq(40, 40);
    fill_voq(40, 40);
    fill_voq(41, 6);
    fill_voq(42, 5);
    fill_voq(42, 4);
    fill_voq(43, 5);
    fill_voq(43, 4);
    idle(6);
    flush_timed(40);
    flush_timed(41);
    deq_when_free(42);
    deq_when_free(43);
    idle(4);
    flush_timed(42);
    flush_timed(43);
    for (int index = 0; index < 4; index++) begin
      deq_valid = 1'b1;
      deq_voq   = VOQ_W'(42);
      cycle();
      deq_valid = 1'b1;
      deq_voq   = VOQ_W'(43);
      cycle();
      idle(2);
    end
    if (pend[42] || pend[43]) fail("held flushes not released");
    drain_all();
  endtask

  // ----------------------------------------------------------------------------
  // Correctable error in each RAM, reported alone
  // ----------------------------------------------------------------------------
  task automatic ecc_wait(input string ram);
    int seen;
    seen = 0;
    for (int index = 0; index < 30000 && seen == 0; index++) begin
      cycle();
      if (ecc_corr) seen++;
    end
    if (seen == 0) fail($sformatf("single-bit error in the %s RAM not reported", ram));
    if (ecc_uncorr) fail($sformatf("single-bit error in the %s RAM reported uncorrectable", ram));
    idle(4);
  endtask

  task automatic run_ecc_sweep();
    settle();
    idle(8);
    dut.u_hdc.u_core.u_copy0.u_model.flip_bit(3, 0);
    ecc_wait("VOQ state");
    dut.u_thr.u_core.u_copy0.u_model.flip_bit(4, 1);
    ecc_wait("threshold");
    dut.u_link.u_nxt.u_core.u_copy0.u_model.flip_bit(100, 2);
    ecc_wait("link");
    dut.u_link.u_dsc.u_core.u_copy0.u_model.flip_bit(101, 3);
    ecc_wait("descriptor");
    dut.u_link.u_pcl.u_core.u_copy0.u_model.flip_bit(102, 0);
    ecc_wait("packet cell count");
    dut.u_link.u_pnx.u_core.u_copy0.u_model.flip_bit(103, 1);
    ecc_wait("packet link");
    dut.u_free.u_ram.u_core.u_copy0.u_model.flip_bit(104, 2);
    ecc_wait("free FIFO");
  endtask

  // ----------------------------------------------------------------------------
  // Reset in mid-traffic: the model restarts with the DUT
  // ----------------------------------------------------------------------------
  task automatic model_reset();
    for (int s = 0; s < IBUF_CELLS; s++) begin
      owner[s] = (s >= CTRL_SLOTS) ? OWN_FREE : OWN_CFREE;
      pnx_model[s] = 0;
      pcl_model[s] = 0;
      first_live[s] = 1'b0;
      pkt_seen[s] = 1'b0;
      dsc_bad[s] = 1'b0;
    end
    for (int v = 0; v < VOQS; v++) begin
      thr[v] = IBUF_CELLS;
      last_deq[v] = -10;
      vlist[v].delete();
      mid[v] = 1'b0;
      pend[v] = 1'b0;
    end
    exp_last.delete();
    spl_wait_cells.delete();
    spl_wait_slots.delete();
    exp_cnt.delete();
    exp_rsp.delete();
    exp_adm.delete();
    exp_ind_thr.delete();
    exp_ind_occ.delete();
    exp_ne.delete();
    exp_pkt_voq.delete();
    exp_pkt_first.delete();
    exp_pkt_cells.delete();
    exp_fl_voq.delete();
    exp_fl_cells.delete();
    exp_cur_cells.delete();
    exp_cur_next.delete();
    tx_slot.delete();
    tx_due.delete();
    tx_ctrl.delete();
    for (int link = 0; link < LINKS; link++) rel_busy[link] = 1'b0;
    seg_state = SEG_IDLE;
    seg_chain.delete();
    spl_valid = 1'b0;
    drop_valid = 1'b0;
    adm_req_valid = 1'b0;
    flush_valid = 1'b0;
    ind_req_valid = 1'b0;
    cur_req_valid = 1'b0;
    deq_valid = 1'b0;
    rel_valid = '0;
    lnk_wr_valid = 1'b0;
    free_pop = 1'b0;
    cpool_pop = 1'b0;
  endtask

  task automatic reset_mid_traffic();
    int guard;
    bit busy_ports;
    bit was_on;
    was_on = rand_on;
    @(negedge clk);
    rst_n   = 1'b0;
    rand_on = 1'b0;
    repeat (3) @(negedge clk);
    model_reset();
    rst_n = 1'b1;
    // Requests from the first cycle after reset wait for init_done
    adm_req_valid = 1'b1;
    adm_req_voq = VOQ_W'(3);
    ind_req_valid = 1'b1;
    ind_req_write = 1'b0;
    ind_req_voq = VOQ_W'(3);
    guard = 0;
    while (!init_done && guard < 5000) begin
      cycle();
      guard++;
      busy_ports = adm_req_ready || ind_req_ready || spl_ready || lnk_wr_ready || free_valid ||
          cpool_valid;
      if (!init_done && busy_ports) fail("port accepted during initialization after reset");
    end
    if (free_count != DATA_SLOTS) fail("free_count after reset");
    settle();
    rand_on = was_on;
  endtask

  // ----------------------------------------------------------------------------
  // Test sequence
  // ----------------------------------------------------------------------------
  initial begin
    void'($urandom(32'd20261220));
    errors = 0;
    cyc = 0;
    repairs = 0;
    rand_on = 1'b0;
    rel_delay_max = 20;
    for (int s = 0; s < IBUF_CELLS; s++) begin
      owner[s] = (s >= CTRL_SLOTS) ? OWN_FREE : OWN_CFREE;
      pnx_model[s] = 0;
      pcl_model[s] = 0;
    end
    for (int v = 0; v < VOQS; v++) begin
      thr[v] = IBUF_CELLS;
      last_deq[v] = -10;
    end
    scrub_en = 1'b1;
    adm_req_valid = 1'b0;
    free_pop = 1'b0;
    lnk_wr_valid = 1'b0;
    spl_valid = 1'b0;
    drop_valid = 1'b0;
    cur_req_valid = 1'b0;
    deq_valid = 1'b0;
    flush_valid = 1'b0;
    rel_valid = '0;
    rel_ctrl = '0;
    rel_slot = '0;
    cpool_pop = 1'b0;
    ind_req_valid = 1'b0;
    adm_req_voq = '0;
    spl_voq = '0;
    spl_head = '0;
    spl_tail = '0;
    spl_cells = '0;
    drop_head = '0;
    drop_tail = '0;
    drop_cells = '0;
    cur_req_write = 1'b0;
    cur_req_slot = '0;
    cur_req_next = '0;
    deq_voq = '0;
    flush_voq = '0;
    ind_req_write = 1'b0;
    ind_req_voq = '0;
    ind_req_wdata = '0;
    lnk_wr_slot = '0;
    lnk_wr_next = '0;
    lnk_wr_pos = '0;
    lnk_wr_bcnt = '0;
    lnk_wr_crc = '0;
    seg_state = SEG_IDLE;
    for (int link = 0; link < LINKS; link++) rel_busy[link] = 1'b0;

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    while (!init_done) begin
      cycle();
      if (!init_done && (free_valid || spl_ready || adm_req_ready || lnk_wr_ready))
        fail("port accepted before init_done");
    end
    if (free_count != DATA_SLOTS) fail("free_count after init");

    // Double-bit error in one copy of a free FIFO entry read later on
    dut.u_free.u_ram.u_core.gen_mirror.u_copy1.u_model.flip_bit(40, 0);
    dut.u_free.u_ram.u_core.gen_mirror.u_copy1.u_model.flip_bit(40, 3);

    // Directed window on VOQ 5, every interleaving with fills 0, 1 and 3
    for (int fill = 0; fill < 3; fill++) begin
      for (int a = 0; a < 4; a++) begin
        for (int b = 0; b < 4; b++) begin
          for (int c = 0; c < 4; c++) begin
            // Back-to-back dequeues of one VOQ are never issued
            if (!((a == W_DEQ && b == W_DEQ) || (b == W_DEQ && c == W_DEQ))) begin
              run_window(5, (fill == 2) ? 3 : fill, a, b, c);
            end
          end
        end
      end
    end
    $display("directed window done at cycle %0d, %0d of %0d window operations on time", cyc,
             window_hits, window_ops);

    // Flushes inside packets and over a running walk
    run_flush_started(7, 4, 3);
    run_flush_started(8, 2, 6);
    run_flush_overlap();
    if (flush_removes_deq < 4) fail("flushes released by dequeues not covered");
    $display("directed flushes done at cycle %0d", cyc);

    // Random traffic on several VOQs
    voq_set = '{0, 1, 5, 17, 33, 63};
    rand_on = 1'b1;
    idle(20000);

    // Double-bit error in one copy of a VOQ head
    rand_on = 1'b0;
    settle();
    dut.u_hdc.u_core.gen_mirror.u_copy1.u_model.flip_bit(17, 1);
    dut.u_hdc.u_core.gen_mirror.u_copy1.u_model.flip_bit(17, 2);
    rand_on = 1'b1;
    idle(20000);

    // Flush storm: every VOQ of the set flushed back to back while full
    rand_on = 1'b0;
    settle();
    for (int round = 0; round < 20; round++) begin
      foreach (voq_set[i]) fill_voq(voq_set[i], 2 + $urandom % 12);
      foreach (voq_set[i]) begin
        flush_valid = 1'b1;
        flush_voq   = VOQ_W'(voq_set[i]);
        while (flush_valid) cycle();
        idle($urandom % 40);
      end
      drain_all();
    end
    if (appends == 0 || tail_appends == 0)
      fail($sformatf("flush appends not covered (%0d, %0d at the tail)", appends, tail_appends));

    // Double-bit error in a descriptor: the dequeue flags it
    settle();
    scrub_en = 1'b0;
    idle(4);
    fill_voq(9, 1);
    idle(8);
    begin
      int s;
      s = vlist[9][0];
      dut.u_link.u_dsc.u_core.u_copy0.u_model.flip_bit(s, 3);
      dut.u_link.u_dsc.u_core.u_copy0.u_model.flip_bit(s, 12);
      dsc_bad[s] = 1'b1;
      uncorr_ok  = 1'b1;
      deq_valid  = 1'b1;
      deq_voq    = VOQ_W'(9);
      cycle();
      idle(8);
      uncorr_ok = 1'b0;
      dut.u_link.u_dsc.u_core.u_copy0.u_model.flip_bit(s, 3);
      dut.u_link.u_dsc.u_core.u_copy0.u_model.flip_bit(s, 12);
    end
    if (uncorr_flags != 1) fail("descriptor error not flagged on the dequeue");
    drain_all();
    scrub_en = 1'b1;

    // Each RAM's correctable errors reach ecc_corr on their own
    run_ecc_sweep();

    // Small thresholds and many refusals
    settle();
    for (int v = 0; v < VOQS; v++) begin
      ind_req_valid = 1'b1;
      ind_req_write = 1'b1;
      ind_req_voq   = VOQ_W'(v);
      ind_req_wdata = 16'(2 + v % 7);
      while (ind_req_valid) cycle();
    end
    rand_on = 1'b1;
    rel_delay_max = 60;
    idle(15000);

    // Reset twice in mid-traffic, traffic again after each
    reset_mid_traffic();
    idle(8000);
    reset_mid_traffic();
    idle(8000);
    rand_on = 1'b0;

    // Drain and check that every slot came back exactly once
    rand_on = 1'b0;
    drain_all();
    begin
      bit seen[IBUF_CELLS];
      int got;
      got = 0;
      while (got < DATA_SLOTS) begin
        @(negedge clk);
        free_pop = free_valid;
        #1;
        cyc++;
        if (free_pop && free_valid) begin
          if (free_slot < CTRL_SLOTS || seen[free_slot])
            fail($sformatf("slot %0d twice", free_slot));
          seen[free_slot] = 1'b1;
          got++;
        end
        @(posedge clk);
        if (cyc > WATCHDOG) begin
          $display("TEST FAIL %s: watchdog in final drain", NAME);
          $finish;
        end
      end
      @(negedge clk);
      free_pop = 1'b0;
      if (free_count != 0) fail("free_count not zero after popping every slot");
      for (int s = 0; s < CTRL_SLOTS; s++) begin
        if (owner[s] != OWN_CFREE) fail("control slot not back in the pool");
      end
    end

    if (repairs < 2) fail($sformatf("expected at least 2 repairs, saw %0d", repairs));
    if (ops_empty_deq == 0 || ops_refused == 0 || ops_drop == 0 || ops_flush == 0)
      fail("random phase missed an operation kind");
    $display("cycles %0d deq %0d (empty %0d) spl %0d drop %0d flush %0d refused %0d repairs %0d",
             cyc, ops_deq, ops_empty_deq, ops_spl, ops_drop, ops_flush, ops_refused, repairs);
    $display("flush appends %0d, %0d of them onto the walker's current cell", appends,
             tail_appends);
    $display("flushes held inside a packet %0d, released by a dequeue %0d", flush_waits,
             flush_removes_deq);
    if (errors == 0) $display("TEST PASS %s", NAME);
    else $display("TEST FAIL %s: %0d errors, first: %s", NAME, errors, first_error);
    $finish;
  end

endmodule
