// ============================================================================
// gsf_reseq_chk.sv
// Bound checker for gsf_reseq
// ============================================================================
`include "gsf_defs.vh"

module gsf_reseq_chk #(
    parameter FLOWS        = 64,
    parameter LINKS        = 4,
    parameter FLOW_W       = 6,
    parameter WINDOW_CLEAR = 1
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          init_done,
    input logic [             LINKS-1:0] s_data_valid,
    input logic [             LINKS-1:0] s_data_ready,
    input logic [LINKS*`GSF_EDESC_W-1:0] s_data_desc,
    input logic                          m_rel_valid,
    input logic                          m_rel_ready,
    input logic [      `GSF_RDESC_W-1:0] m_rel_desc,
    input logic                          free_valid,
    input logic                          free_ready,
    input logic [       `GSF_SLOT_W-1:0] free_slot,
    input logic                          acct_valid,
    input logic                          leave_valid,
    input logic                          arm_valid,
    input logic                          arm_ready,
    input logic [            FLOW_W-1:0] arm_flow,
    input logic [       `GSF_FSEQ_W-1:0] arm_seq,
    input logic                          nxt_req_valid,
    input logic                          nxt_req_ready,
    input logic [            FLOW_W-1:0] nxt_req_flow,
    input logic                          nxt_rsp_valid,
    input logic                          seta_valid,
    input logic                          seta_ready,
    input logic [            FLOW_W-1:0] seta_flow,
    input logic [       `GSF_FSEQ_W-1:0] seta_seq,
    input logic                          issue_conflict,
    input logic                          seta_update,
    input logic                          seta_flow_idle,
    input logic                          ev_duplicate,
    input logic                          ev_stale,
    input logic                          ev_beyond,
    input logic                          ev_lost,
    input logic                          stage_acct,
    input logic                          release_declared,
    input logic [              FLOW_W:0] timer_count,
    input logic                          timer_head,
    input logic                          timer_fetch,
    input logic                          store_wrapped,
    input logic                          repair_due,
    input logic                          repair_done,
    input logic                          win_write,
    input logic [            FLOW_W-1:0] win_write_flow,
    input logic [                   5:0] win_write_index,
    input logic                          win_read,
    input logic [            FLOW_W-1:0] win_read_flow,
    input logic [                   5:0] win_read_index,
    input logic                          flow_let_go,
    input logic [            FLOW_W-1:0] let_go_flow,
    input logic                          owed_clash,
    input logic                          ecc_corr,
    input logic                          ecc_uncorr,
    input logic                          ecc_repair
);

  // ----------------------------------------------------------------------------
  // Outputs known
  // ----------------------------------------------------------------------------
  outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        init_done,
        s_data_ready,
        m_rel_valid,
        free_valid,
        acct_valid,
        leave_valid,
        arm_ready,
        nxt_req_ready,
        nxt_rsp_valid,
        seta_ready,
        ev_duplicate,
        ev_stale,
        ev_beyond,
        ev_lost
      }
  ))
  else $error("gsf_reseq_chk: output is X");

  payload_known :
  assert property (@(posedge clk) disable iff (!rst_n) (!m_rel_valid || !$isunknown(
      m_rel_desc
  )) && (!free_valid || !$isunknown(
      free_slot
  )))
  else $error("gsf_reseq_chk: payload is X");

  // ----------------------------------------------------------------------------
  // Handshakes
  // ----------------------------------------------------------------------------
  release_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rel_valid && !m_rel_ready |=> m_rel_valid && $stable(
      m_rel_desc
  ))
  else $error("gsf_reseq_chk: release dropped or changed before ready");

  free_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_valid && !free_ready |=> free_valid && $stable(
      free_slot
  ))
  else $error("gsf_reseq_chk: freed slot dropped or changed before ready");

  ready_with_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((s_data_ready & ~s_data_valid) == '0) && (!arm_ready || arm_valid) &&
      (!nxt_req_ready || nxt_req_valid) && (!seta_ready || seta_valid))
  else $error("gsf_reseq_chk: ready without a request");

  one_take :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      {s_data_ready, arm_ready, nxt_req_ready, seta_ready}
  ) <= 1)
  else $error("gsf_reseq_chk: more than one operation taken in a cycle");

  closed_until_init :
  assert property (@(posedge clk) disable iff (!rst_n)
      !init_done |-> (s_data_ready == '0) && !arm_ready && !nxt_req_ready && !seta_ready &&
      !m_rel_valid && !free_valid)
  else $error("gsf_reseq_chk: transfer before initialization ended");

  // Readies come from turns given a cycle ahead, so a request must stay up
  // and unchanged until it is taken
  for (genvar link = 0; link < LINKS; link++) begin : g_held
    data_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        s_data_valid[link] && !s_data_ready[link] |=> s_data_valid[link] &&
        $stable(
        s_data_desc[link*`GSF_EDESC_W+:`GSF_EDESC_W]
    ))
    else $error("gsf_reseq_chk: link %0d descriptor dropped or changed before ready", link);
  end

  seta_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      seta_valid && !seta_ready |=> seta_valid && $stable(
      {seta_flow, seta_seq}
  ))
  else $error("gsf_reseq_chk: set request dropped or changed before ready");

  arm_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      arm_valid && !arm_ready |=> arm_valid && $stable(
      {arm_flow, arm_seq}
  ))
  else $error("gsf_reseq_chk: arm request dropped or changed before ready");

  query_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      nxt_req_valid && !nxt_req_ready |=> nxt_req_valid && $stable(
      nxt_req_flow
  ))
  else $error("gsf_reseq_chk: next-expected query dropped or changed before ready");

  issue_beside_write :
  assert property (@(posedge clk) disable iff (!rst_n) !issue_conflict)
  else $error("gsf_reseq_chk: operation issued in a write-back cycle");

  init_stays :
  assert property (@(posedge clk) disable iff (!rst_n) init_done |=> init_done)
  else $error("gsf_reseq_chk: init_done fell");

  // ----------------------------------------------------------------------------
  // RAM errors
  // ----------------------------------------------------------------------------
  // Initialization writes every word, so any SECDED report means a read of
  // a word never written. Tests that flip RAM bits pass +ecc_inject, and a
  // harness with WINDOW_CLEAR at 0 leaves the window banks unwritten.
  bit ecc_quiet;

  initial ecc_quiet = (WINDOW_CLEAR != 0) && !$test$plusargs("ecc_inject");

  ecc_silent :
  assert property (@(posedge clk) disable iff (!rst_n || !ecc_quiet)
      !(ecc_corr || ecc_uncorr || ecc_repair))
  else $error("gsf_reseq_chk: SECDED error reported without injection");

  // A reset of any length between a request and its answer cancels the
  // answer, so the latencies count only cycles out of reset
  logic [2:0] since_reset = '0;

  always @(posedge clk) begin
    if (!rst_n) since_reset <= '0;
    else if (since_reset != 3'd7) since_reset <= since_reset + 3'd1;
  end

  next_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      nxt_rsp_valid == ($past(nxt_req_valid && nxt_req_ready, 4) && since_reset >= 3'd4))
  else $error("gsf_reseq_chk: next response not four cycles after its request");

  // ----------------------------------------------------------------------------
  // Hand-off bound
  // ----------------------------------------------------------------------------
  // A receiver shows a descriptor 2 to 11 cycles after its cell ends and must
  // hand it over before the second cell behind it ends, 32 cycles later
  localparam CELL_CYCLES = 16;
  localparam SHOW_LATEST = 11;
  localparam HANDOFF_WAIT = 2 * CELL_CYCLES - SHOW_LATEST;
  localparam HELD_CELLS = 3;

  // The bound only holds while the links deliver at their cell rate. Each
  // link earns one descriptor per cell time and can bank up to the three
  // cells its receiver holds. A testbench that offers faster overdrives the
  // links, and the bound is not checked again until reset. Waits start to
  // count when initialization ends.
  logic [3:0] cell_phase;
  logic [1:0] banked_cells[LINKS];
  logic [LINKS-1:0] valid_last;
  logic [LINKS-1:0] taken_last;
  logic overdriven;
  logic [5:0] wait_cycles[LINKS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cell_phase <= '0;
      valid_last <= '0;
      taken_last <= '0;
      overdriven <= 1'b0;
      for (int link = 0; link < LINKS; link++) banked_cells[link] <= 2'(HELD_CELLS);
    end else begin
      cell_phase <= cell_phase + 1'b1;
      valid_last <= s_data_valid;
      taken_last <= s_data_valid & s_data_ready;
      for (int link = 0; link < LINKS; link++) begin
        automatic logic earn = (cell_phase == '0) && (banked_cells[link] != 2'(HELD_CELLS));
        automatic logic shown = s_data_valid[link] && (!valid_last[link] || taken_last[link]);
        if (shown && (banked_cells[link] == '0) && !earn) overdriven <= 1'b1;
        if (earn && !shown) banked_cells[link] <= banked_cells[link] + 1'b1;
        else if (shown && !earn && (banked_cells[link] != '0))
          banked_cells[link] <= banked_cells[link] - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int link = 0; link < LINKS; link++) begin
      if (!rst_n || !init_done || !s_data_valid[link] || s_data_ready[link]) begin
        wait_cycles[link] <= '0;
      end else if (wait_cycles[link] != '1) begin
        wait_cycles[link] <= wait_cycles[link] + 1'b1;
      end
    end
  end

  for (genvar link = 0; link < LINKS; link++) begin : g_handoff
    handoff_bound :
    assert property (@(posedge clk) disable iff (!rst_n || !init_done || overdriven)
        s_data_valid[link] && !s_data_ready[link] |-> wait_cycles[link] < HANDOFF_WAIT)
    else $error("gsf_reseq_chk: link %0d descriptor waited past the hand-off bound", link);
  end

  // ----------------------------------------------------------------------------
  // Repair of a lost queue word or run end
  // ----------------------------------------------------------------------------
  // A repair is due from the cycle after the read that found a lost run end,
  // or once the flows of a lost queue word are known, and while no other
  // repair is under way. Its run must be queued or the flow let go within
  // REPAIR_CYCLES, whatever the links offer.
  localparam REPAIR_CYCLES = 16;

  logic [4:0] repair_cycles;

  always_ff @(posedge clk) begin
    if (!rst_n || !repair_due || repair_done) begin
      repair_cycles <= '0;
    end else if (repair_cycles != '1) begin
      repair_cycles <= repair_cycles + 1'b1;
    end
  end

  repair_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      repair_due |-> repair_cycles < REPAIR_CYCLES)
  else $error("gsf_reseq_chk: repair not queued within %0d cycles", REPAIR_CYCLES);

  repair_made :
  cover property (@(posedge clk) disable iff (!rst_n) repair_done);

  // ----------------------------------------------------------------------------
  // Window entries owed to a release
  // ----------------------------------------------------------------------------
  // An entry is held from its write until a release run reads it. A write
  // to a held entry would replace a cell still owed. A flow let go after
  // its run start was lost keeps its entries, which leak, so they are
  // forgotten here.
  logic [63:0] held[FLOWS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int flow = 0; flow < FLOWS; flow++) held[flow] <= '0;
    end else begin
      if (win_read) held[win_read_flow][win_read_index] <= 1'b0;
      if (win_write) held[win_write_flow][win_write_index] <= 1'b1;
      if (flow_let_go) held[let_go_flow] <= '0;
    end
  end

  no_owed_overwrite :
  assert property (@(posedge clk) disable iff (!rst_n)
      win_write |-> !held[win_write_flow][win_write_index])
  else $error("gsf_reseq_chk: flow %0d entry %0d written while owed", win_write_flow, win_write_index);

  owed_entry_kept :
  cover property (@(posedge clk) disable iff (!rst_n) owed_clash);

  // ----------------------------------------------------------------------------
  // Resync of the next expected sequence
  // ----------------------------------------------------------------------------
  // Checked on the flow word the update stage works on, so a cell stored or
  // a timer armed by an operation still in flight is seen as well
  seta_on_idle_flow :
  assert property (@(posedge clk) disable iff (!rst_n) seta_update |-> seta_flow_idle)
  else $error("gsf_reseq_chk: next sequence set on a flow with a cell held or a timer running");

  seta_taken_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      seta_update == ($past(seta_valid && seta_ready, 3) && since_reset >= 3'd3))
  else $error("gsf_reseq_chk: next sequence update not three cycles after its request");

  // ----------------------------------------------------------------------------
  // Releases and events
  // ----------------------------------------------------------------------------
  lost_has_no_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rel_valid && m_rel_desc[`GSF_RD_LOST] |-> m_rel_desc[`GSF_RD_SLOT] == '0)
  else $error("gsf_reseq_chk: lost marker carries a slot");

  one_drop_event :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      {ev_duplicate, ev_stale, ev_beyond}
  ) <= 1)
  else $error("gsf_reseq_chk: one arrival raised two drop events");

  acct_single_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(stage_acct && release_declared))
  else $error("gsf_reseq_chk: arrival and declared loss raised acct together");

  lost_counted :
  assert property (@(posedge clk) disable iff (!rst_n) ev_lost == release_declared)
  else $error("gsf_reseq_chk: declared loss without its event");

  // ----------------------------------------------------------------------------
  // Loss timer FIFO
  // ----------------------------------------------------------------------------
  timers_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      timer_count + (timer_head ? 1 : 0) + (timer_fetch ? 1 : 0) <= FLOWS)
  else $error("gsf_reseq_chk: more loss timers than flows");

  // ----------------------------------------------------------------------------
  // Drop causes
  // ----------------------------------------------------------------------------
  drop_duplicate :
  cover property (@(posedge clk) disable iff (!rst_n) ev_duplicate);

  drop_stale :
  cover property (@(posedge clk) disable iff (!rst_n) ev_stale);

  drop_beyond :
  cover property (@(posedge clk) disable iff (!rst_n) ev_beyond);

  drop_lost :
  cover property (@(posedge clk) disable iff (!rst_n) ev_lost);

  // ----------------------------------------------------------------------------
  // Sequence wrap under skew
  // ----------------------------------------------------------------------------
  // A cell stored ahead of A whose sequence has already passed 2,047 to 0
  seq_wrap_stored_ahead :
  cover property (@(posedge clk) disable iff (!rst_n) store_wrapped);

endmodule
