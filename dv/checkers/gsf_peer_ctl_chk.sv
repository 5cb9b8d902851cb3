// ============================================================================
// gsf_peer_ctl_chk.sv
// Bound checker for the peer controller
// ============================================================================
`include "gsf_defs.vh"

module gsf_peer_ctl_chk #(
    parameter NODES   = 16,
    parameter CLASSES = 4,
    parameter LINKS   = 4,
    parameter FLOW_W  = 6,
    parameter PEER_W  = (NODES > 1) ? $clog2(NODES) : 1
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    s_ice_valid,
    input logic [ `GSF_CENT_W-1:0] s_ice,
    input logic                    s_ece_valid,
    input logic [ `GSF_CENT_W-1:0] s_ece,
    input logic                    m_ice_valid,
    input logic                    m_ice_ready,
    input logic [ `GSF_CENT_W-1:0] m_ice,
    input logic                    m_ece_valid,
    input logic                    m_ece_ready,
    input logic [ `GSF_CENT_W-1:0] m_ece,
    input logic                    cpool_valid,
    input logic                    cpool_pop,
    input logic                    buf_wr_valid,
    input logic                    buf_wr_ready,
    input logic [ `GSF_SLOT_W-1:0] buf_wr_slot,
    input logic                    buf_wr_half,
    input logic [ `GSF_HALF_W-1:0] buf_wr_data,
    input logic                    m_cell_valid,
    input logic                    m_cell_ready,
    input logic [`GSF_IDESC_W-1:0] m_cell_desc,
    input logic [       LINKS-1:0] s_ctrl_valid,
    input logic [       LINKS-1:0] s_ctrl_ready,
    input logic                    buf_rd_valid,
    input logic                    buf_rd_ready,
    input logic [ `GSF_SLOT_W-1:0] buf_rd_slot,
    input logic                    buf_rd_half,
    input logic                    free_valid,
    input logic                    free_ready,
    input logic [ `GSF_SLOT_W-1:0] free_slot,
    input logic                    arm_valid,
    input logic                    arm_ready,
    input logic [      FLOW_W-1:0] arm_flow,
    input logic [ `GSF_FSEQ_W-1:0] arm_seq,
    input logic                    nxt_req_valid,
    input logic                    nxt_req_ready,
    input logic [      FLOW_W-1:0] nxt_req_flow,
    input logic                    seta_valid,
    input logic                    seta_ready,
    input logic [      FLOW_W-1:0] seta_flow,
    input logic [ `GSF_FSEQ_W-1:0] seta_seq,
    input logic                    drop_valid,
    input logic                    drop_ready,
    input logic [      FLOW_W-1:0] drop_flow,
    input logic [       NODES-1:0] drop_source,
    input logic [       NODES-1:0] peer_resync,
    input logic                    init_done,
    input logic [       NODES-1:0] done_cell_due,
    input logic [       NODES-1:0] state_due,
    input logic [       NODES-1:0] freeze_cell_due,
    input logic [       NODES-1:0] ask_due,
    input logic [       NODES-1:0] advert_due,
    input logic                    tx_start,
    input logic [      PEER_W-1:0] tx_peer,
    input logic [             2:0] tx_opcode,
    input logic [       NODES-1:0] owner_busy,
    input logic [       NODES-1:0] idle_present,
    input logic [       NODES-1:0] owner_idle,
    input logic [       NODES-1:0] frozen,
    input logic                    done_whole,
    input logic                    trigger_link,
    input logic                    trigger_enable,
    input logic [       NODES-1:0] trigger_present,
    input logic                    trigger_request,
    input logic                    trigger_epoch,
    input logic                    ev_ctrl_drop,
    input logic                    ev_stale_epoch,
    input logic                    entry_take,
    input logic [      PEER_W-1:0] entry_peer,
    input logic [       NODES-1:0] entry_room,
    input logic                    entry_wr_valid,
    input logic                    entry_wr_set,
    input logic [      PEER_W+3:0] entry_wr_addr,
    input logic                    entry_rd_req,
    input logic [      PEER_W+3:0] entry_rd_addr,
    input logic [       NODES-1:0] state_open,
    input logic                    ice_waiting,
    input logic                    ece_waiting,
    input logic                    build_idle,
    input logic                    count_busy,
    input logic                    cells_opened,
    input logic                    done_busy,
    input logic                    done_entry_due
);

  // ----------------------------------------------------------------------------
  // Inputs known
  // ----------------------------------------------------------------------------
  inputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {s_ice_valid, s_ece_valid, s_ctrl_valid, cpool_valid}
  ) && (!s_ice_valid || !$isunknown(
      s_ice
  )) && (!s_ece_valid || !$isunknown(
      s_ece
  )))
  else $error("gsf_peer_ctl_chk: input valid or entry X");

  // ----------------------------------------------------------------------------
  // Output handshakes: known and stable until taken
  // ----------------------------------------------------------------------------
  outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        m_ice_valid,
        m_ece_valid,
        buf_wr_valid,
        m_cell_valid,
        buf_rd_valid,
        free_valid,
        arm_valid,
        nxt_req_valid,
        s_ctrl_ready,
        cpool_pop
      }
  ))
  else $error("gsf_peer_ctl_chk: output valid X");

  m_ice_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_ice_valid && !m_ice_ready |=> m_ice_valid && $stable(
      m_ice
  ))
  else $error("gsf_peer_ctl_chk: m_ice changed before ready");

  m_ece_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_ece_valid && !m_ece_ready |=> m_ece_valid && $stable(
      m_ece
  ))
  else $error("gsf_peer_ctl_chk: m_ece changed before ready");

  buf_wr_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      buf_wr_valid && !buf_wr_ready |=> buf_wr_valid && $stable(
      {buf_wr_slot, buf_wr_half, buf_wr_data}
  ))
  else $error("gsf_peer_ctl_chk: buf_wr changed before ready");

  m_cell_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_cell_valid && !m_cell_ready |=> m_cell_valid && $stable(
      m_cell_desc
  ))
  else $error("gsf_peer_ctl_chk: m_cell changed before ready");

  buf_rd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      buf_rd_valid && !buf_rd_ready |=> buf_rd_valid && $stable(
      {buf_rd_slot, buf_rd_half}
  ))
  else $error("gsf_peer_ctl_chk: buf_rd changed before ready");

  free_stable :
  assert property (@(posedge clk) disable iff (!rst_n) free_valid && !free_ready |=> free_valid && $stable(
      free_slot
  ))
  else $error("gsf_peer_ctl_chk: free changed before ready");

  arm_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      arm_valid && !arm_ready |=> arm_valid && $stable(
      {arm_flow, arm_seq}
  ))
  else $error("gsf_peer_ctl_chk: arm changed before ready");

  nxt_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      nxt_req_valid && !nxt_req_ready |=> nxt_req_valid && $stable(
      nxt_req_flow
  ))
  else $error("gsf_peer_ctl_chk: nxt_req changed before ready");

  seta_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      seta_valid && !seta_ready |=> seta_valid && $stable(
      {seta_flow, seta_seq}
  ))
  else $error("gsf_peer_ctl_chk: seta changed before ready");

  drop_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      drop_valid && !drop_ready |=> drop_valid && $stable(
      drop_flow
  ))
  else $error("gsf_peer_ctl_chk: drop changed before ready");

  // ----------------------------------------------------------------------------
  // Resync
  // ----------------------------------------------------------------------------
  // A reset mark only clears, and only at the end of a resync
  drop_source_clears_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      ($past(rst_n) && init_done) |-> ((drop_source & ~$past(drop_source)) == '0))
  else $error("gsf_peer_ctl_chk: a drop mark was set again without a reset");

  drop_source_ends_resync :
  assert property (@(posedge clk) disable iff (!rst_n)
      ($past(rst_n) && init_done) |-> ((~drop_source & $past(drop_source) & ~$past(peer_resync)) == '0))
  else $error("gsf_peer_ctl_chk: a drop mark cleared outside a resync");

  // A DONE cell leaves only for a relation whose resync has ended, so none
  // of an earlier resync follows the start of the next
  done_cell_after_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_start && (tx_opcode == `GSF_OP_DONE) |-> owner_idle[tx_peer])
  else $error("gsf_peer_ctl_chk: DONE cell started for a relation in resync");

  // A source leaves the frozen state only at the done entry that completes
  // the classes of its DONE cell
  frozen_ends_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && ((~frozen & $past(frozen)) != '0) |-> $past(done_whole))
  else $error("gsf_peer_ctl_chk: a relation left the frozen state without every done entry");

  no_jobs_before_init :
  assert property (@(posedge clk) disable iff (!rst_n)
      !init_done |-> !(arm_valid || nxt_req_valid || seta_valid))
  else $error("gsf_peer_ctl_chk: resequencer request before the mark RAM is initialized");

  // ----------------------------------------------------------------------------
  // Message bound
  // ----------------------------------------------------------------------------
  // A waiting message lets at most four cells of other opcodes go to its
  // peer first, one for each other opcode of the round.
  localparam int MESSAGES = 5;
  localparam int MAX_PASSED = 4;
  localparam logic [2:0] MESSAGE_OPCODE[MESSAGES] = '{
      `GSF_OP_DONE,
      `GSF_OP_STATE,
      `GSF_OP_FREEZE,
      `GSF_OP_RESYNC_REQ,
      `GSF_OP_MASK
  };

  logic [NODES-1:0] message_due[MESSAGES];
  int unsigned passed[NODES][MESSAGES];
  logic passed_over;

  assign message_due[0] = done_cell_due;
  assign message_due[1] = state_due;
  assign message_due[2] = freeze_cell_due;
  assign message_due[3] = ask_due;
  assign message_due[4] = advert_due;

  always_ff @(posedge clk) begin
    for (int p = 0; p < NODES; p++) begin
      for (int m = 0; m < MESSAGES; m++) begin
        if (!rst_n || !message_due[m][p]) begin
          passed[p][m] <= 0;
        end else if (tx_start && (tx_peer == PEER_W'(p)) && (tx_opcode != MESSAGE_OPCODE[m])) begin
          passed[p][m] <= passed[p][m] + 1;
        end
      end
    end
  end

  always_comb begin
    passed_over = 1'b0;
    for (int p = 0; p < NODES; p++) begin
      for (int m = 0; m < MESSAGES; m++) begin
        if (passed[p][m] > MAX_PASSED) passed_over = 1'b1;
      end
    end
  end

  message_within_bound :
  assert property (@(posedge clk) disable iff (!rst_n) !passed_over)
  else $error("gsf_peer_ctl_chk: a due control message passed over by more than %0d cells",
              MAX_PASSED);

  // ----------------------------------------------------------------------------
  // Cells and slots
  // ----------------------------------------------------------------------------
  cell_is_control :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_cell_valid |-> m_cell_desc[`GSF_ID_CTRL] && (m_cell_desc[`GSF_ID_BCNT] <= `GSF_CTRL_ENTRIES))
  else $error("gsf_peer_ctl_chk: control descriptor without ctrl flag or over 13 entries");

  pool_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) cpool_pop |-> cpool_valid)
  else $error("gsf_peer_ctl_chk: control pool popped while empty");

  one_link_taken :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(s_ctrl_ready & s_ctrl_valid))
  else $error("gsf_peer_ctl_chk: two control descriptors taken at once");

  // ----------------------------------------------------------------------------
  // Cell contents
  // ----------------------------------------------------------------------------
  // The entries are read from the two halves written to the ingress buffer.
  // A state or done cell holds exactly one whole set of its own entries,
  // and no other cell holds any. A cell started while its relation is in
  // resync carries no grant, and a done cell none ahead of its last done
  // entry.
  localparam int HALF_WORDS = `GSF_HALF_W / 32;
  localparam logic [7:0] ALL_CLASSES = 8'((1 << CLASSES) - 1);

  int unsigned state_count;
  int unsigned done_count;
  logic [7:0] state_classes;
  logic [7:0] done_classes;
  logic grant_seen;
  logic grant_early;
  logic busy_at_start;

  always_ff @(posedge clk) begin
    if (!rst_n || (m_cell_valid && m_cell_ready)) begin
      state_count   <= 0;
      done_count    <= 0;
      state_classes <= '0;
      done_classes  <= '0;
      grant_seen    <= 1'b0;
      grant_early   <= 1'b0;
    end else if (buf_wr_valid && buf_wr_ready) begin
      automatic int unsigned states = state_count;
      automatic int unsigned dones = done_count;
      automatic logic [7:0] state_mask = state_classes;
      automatic logic [7:0] done_mask = done_classes;
      automatic logic grant = grant_seen;
      automatic logic early = grant_early;
      for (int w = (buf_wr_half ? 0 : 1); w < HALF_WORDS; w++) begin
        automatic logic [31:0] word = buf_wr_data[w*32+:32];
        case (word[`GSF_ENT_TYPE])
          `GSF_ET_STATE: begin
            states++;
            state_mask[word[`GSF_ENT_CLASS]] = 1'b1;
          end
          `GSF_ET_DONE: begin
            dones++;
            done_mask[word[`GSF_ENT_CLASS]] = 1'b1;
          end
          `GSF_ET_GRANT: begin
            grant = 1'b1;
            if (dones < CLASSES) early = 1'b1;
          end
          default: ;
        endcase
      end
      state_count   <= states;
      done_count    <= dones;
      state_classes <= state_mask;
      done_classes  <= done_mask;
      grant_seen    <= grant;
      grant_early   <= early;
    end
    if (!rst_n) begin
      busy_at_start <= 1'b0;
    end else if (tx_start) begin
      busy_at_start <= owner_busy[tx_peer];
    end
  end

  wire [2:0] cell_opcode = m_cell_desc[`GSF_ID_CLASS];
  wire cell_state_whole = (state_count == CLASSES) && (state_classes == ALL_CLASSES);
  wire cell_done_whole = (done_count == CLASSES) && (done_classes == ALL_CLASSES);

  state_set_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_cell_valid && m_cell_ready |->
      ((cell_opcode == `GSF_OP_STATE) ? cell_state_whole : (state_count == 0)))
  else $error("gsf_peer_ctl_chk: opcode %0d cell with %0d state entries (classes %b)",
              cell_opcode, state_count, state_classes);

  done_set_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_cell_valid && m_cell_ready |->
      ((cell_opcode == `GSF_OP_DONE) ? cell_done_whole : (done_count == 0)))
  else $error("gsf_peer_ctl_chk: opcode %0d cell with %0d done entries (classes %b)",
              cell_opcode, done_count, done_classes);

  no_grant_in_resync :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_cell_valid && m_cell_ready |-> !(busy_at_start && grant_seen))
  else $error("gsf_peer_ctl_chk: grant sent in a cell started during a resync of its relation");

  no_grant_ahead_of_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_cell_valid && m_cell_ready && (cell_opcode == `GSF_OP_DONE) |-> !grant_early)
  else $error("gsf_peer_ctl_chk: grant ahead of the last done entry of a done cell");

  // ----------------------------------------------------------------------------
  // Entry RAM write register
  // ----------------------------------------------------------------------------
  entry_take_room :
  assert property (@(posedge clk) disable iff (!rst_n) entry_take |-> entry_room[entry_peer])
  else $error("gsf_peer_ctl_chk: entry taken for a full batch or the peer being built");

  // State entries take the top words of a batch, one per class, and the
  // other entries stay below them while a state set is open
  localparam int SET_BASE = 16 - CLASSES;

  wire [PEER_W-1:0] entry_wr_peer = entry_wr_addr[PEER_W+3:4];

  entry_write_in_batch :
  assert property (@(posedge clk) disable iff (!rst_n)
      entry_wr_valid |-> (entry_wr_set ? (entry_wr_addr[3:0] >= SET_BASE)
                                       : (entry_wr_addr[3:0] < `GSF_CTRL_ENTRIES)))
  else $error("gsf_peer_ctl_chk: entry word written past the batch");

  entry_write_beside_set :
  assert property (@(posedge clk) disable iff (!rst_n)
      entry_wr_valid && !entry_wr_set && state_open[entry_wr_peer]
      |-> (entry_wr_addr[3:0] < `GSF_CTRL_ENTRIES - CLASSES))
  else $error("gsf_peer_ctl_chk: entry word written into the room of an open state set");

  entry_read_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(entry_wr_valid && entry_rd_req && (entry_rd_addr == entry_wr_addr)))
  else $error("gsf_peer_ctl_chk: entry word read in the cycle of its write");

  // ----------------------------------------------------------------------------
  // Progress of the credit entry ports
  // ----------------------------------------------------------------------------
  // An entry held at a port waits for its own peer's batch, which is built
  // at once when forced or full, or leaves after CTRL_GAP (at most 255
  // cycles, stretched by up to 13 entries that join it). Cycles with the
  // builder busy, no pool slot, no cell sent yet, the last cell still in
  // the spray unit or its counts not yet reported, or the DONE sequence
  // waiting on the resequencer, the egress scheduler or reassembly do not
  // count. The spray unit holds a control cell for as long as no link is
  // up.
  localparam int STALL_BOUND = 256 + 16;

  wire stall_counts = build_idle && !count_busy && cpool_valid && cells_opened
                    && !(done_busy && !done_entry_due);
  int unsigned ice_stall;
  int unsigned ece_stall;

  always_ff @(posedge clk) begin
    if (!rst_n || !stall_counts || !ice_waiting) ice_stall <= 0;
    else ice_stall <= ice_stall + 1;
    if (!rst_n || !stall_counts || !ece_waiting) ece_stall <= 0;
    else ece_stall <= ece_stall + 1;
  end

  entry_port_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ice_stall <= STALL_BOUND) && (ece_stall <= STALL_BOUND))
  else $error("gsf_peer_ctl_chk: a credit entry held at its port for %0d idle cycles",
              (ice_stall > ece_stall) ? ice_stall : ece_stall);

  // ----------------------------------------------------------------------------
  // Dropped control cells and entries
  // ----------------------------------------------------------------------------
  drop_ctrl :
  cover property (@(posedge clk) disable iff (!rst_n) ev_ctrl_drop);

  drop_stale_epoch :
  cover property (@(posedge clk) disable iff (!rst_n) ev_stale_epoch);

  // ----------------------------------------------------------------------------
  // Resync triggers that reach an idle relation
  // ----------------------------------------------------------------------------
  resync_on_link_failure :
  cover property (@(posedge clk) disable iff (!rst_n) trigger_link && (idle_present != '0));

  resync_on_enable :
  cover property (@(posedge clk) disable iff (!rst_n) trigger_enable && (idle_present != '0));

  resync_on_peer_present :
  cover property (@(posedge clk) disable iff (!rst_n) (trigger_present & idle_present) != '0);

  resync_on_request :
  cover property (@(posedge clk) disable iff (!rst_n) trigger_request);

  resync_on_wrong_epoch :
  cover property (@(posedge clk) disable iff (!rst_n) trigger_epoch);

endmodule
