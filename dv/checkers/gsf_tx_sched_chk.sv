// ============================================================================
// gsf_tx_sched_chk.sv
// Bound checker for the transmit scheduler
// ============================================================================
`include "gsf_defs.vh"

module gsf_tx_sched_chk #(
    parameter NODES     = 16,
    parameter CLASSES   = 4,
    parameter VOQ_W     = 6,
    parameter OUT_DEPTH = 4
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       cfg_enable,
    input logic [          NODES-1:0] dest_blocked,
    input logic                       deq_valid,
    input logic [          VOQ_W-1:0] deq_voq,
    input logic                       cdq_valid,
    input logic [          VOQ_W-1:0] cdq_voq,
    input logic                       deq_cnt_valid,
    input logic                       deq_rsp_valid,
    input logic                       cdq_rsp_valid,
    input logic                       m_desc_valid,
    input logic                       m_desc_ready,
    input logic [   `GSF_IDESC_W-1:0] m_desc,
    input logic [  NODES*CLASSES-1:0] cells_bits,
    input logic [  NODES*CLASSES-1:0] bal_bits,
    input logic [                2:0] allocated,
    input logic                       visit_found,
    input logic [$clog2(CLASSES)-1:0] visit_class,
    input logic                       visit_held,
    input logic [$clog2(CLASSES)-1:0] visit_class_held,
    input logic [      CLASSES*8-1:0] quantum_bits,
    input logic [      CLASSES*8-1:0] borrowed_bits,
    input logic [        CLASSES-1:0] may_borrow_held
);

  localparam CLASS_IW = $clog2(CLASSES);

  wire [VOQ_W-CLASS_IW-1:0] deq_dest = deq_voq[VOQ_W-1:CLASS_IW];

  // ----------------------------------------------------------------------------
  // Handshakes and pulses
  // ----------------------------------------------------------------------------
  controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        deq_valid,
        cdq_valid,
        deq_cnt_valid,
        deq_rsp_valid,
        cdq_rsp_valid,
        m_desc_valid,
        m_desc_ready
      }
  ))
  else $error("gsf_tx_sched_chk: control signal is X");

  desc_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_desc_valid && !m_desc_ready |=> m_desc_valid && $stable(
      m_desc
  ))
  else $error("gsf_tx_sched_chk: m_desc dropped or changed before ready");

  desc_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_desc_valid |-> !$isunknown(m_desc))
  else $error("gsf_tx_sched_chk: m_desc payload is X");

  pick_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      (deq_valid == cdq_valid) && (!deq_valid || (deq_voq == cdq_voq)))
  else $error("gsf_tx_sched_chk: deq and cdq differ");

  // A reset of any length between a request and its answer cancels the
  // answer, so the latencies count only cycles out of reset
  logic [2:0] since_reset = '0;

  always @(posedge clk) begin
    if (!rst_n) since_reset <= '0;
    else if (since_reset != 3'd7) since_reset <= since_reset + 3'd1;
  end

  deq_cnt_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      deq_cnt_valid == ($past(deq_valid, 2) && since_reset >= 3'd2))
  else $error("gsf_tx_sched_chk: deq_cnt not exactly 2 cycles after deq");

  cdq_rsp_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      cdq_rsp_valid == ($past(cdq_valid, 3) && since_reset >= 3'd3))
  else $error("gsf_tx_sched_chk: cdq_rsp not exactly 3 cycles after cdq");

  // ----------------------------------------------------------------------------
  // Picks
  // ----------------------------------------------------------------------------
  // Enable and blocking reach the pick through the scheduler's own registers
  logic [NODES-1:0] blocked_before;

  always @(posedge clk) blocked_before <= dest_blocked;

  pick_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) deq_valid |-> $past(cfg_enable))
  else $error("gsf_tx_sched_chk: pick while disabled");

  pick_eligible :
  assert property (@(posedge clk) disable iff (!rst_n)
      deq_valid |-> cells_bits[deq_voq] && bal_bits[deq_voq] && !blocked_before[deq_dest])
  else $error("gsf_tx_sched_chk: pick of a VOQ without cells, balance or reachable destination");

  repick_1 :
  assert property (@(posedge clk) disable iff (!rst_n) deq_valid && $past(
      deq_valid, 1
  ) |-> deq_voq != $past(
      deq_voq, 1
  ))
  else $error("gsf_tx_sched_chk: VOQ picked again after 1 cycle");

  repick_2 :
  assert property (@(posedge clk) disable iff (!rst_n) deq_valid && $past(
      deq_valid, 2
  ) |-> deq_voq != $past(
      deq_voq, 2
  ))
  else $error("gsf_tx_sched_chk: VOQ picked again after 2 cycles");

  repick_3 :
  assert property (@(posedge clk) disable iff (!rst_n) deq_valid && $past(
      deq_valid, 3
  ) |-> deq_voq != $past(
      deq_voq, 3
  ))
  else $error("gsf_tx_sched_chk: VOQ picked again after 3 cycles");

  // The visit flops are loaded from the next turn, one cycle ahead of the
  // search on the turn registers, and must agree with it in every cycle
  visit_registered :
  assert property (@(posedge clk) disable iff (!rst_n)
      (visit_held == visit_found) && (visit_class_held == visit_class))
  else $error("gsf_tx_sched_chk: registered visit differs from the visit search");

  logic [CLASSES-1:0] may_borrow_now;

  always_comb begin
    for (int c = 0; c < CLASSES; c++) begin
      logic [7:0] quantum;
      quantum = (quantum_bits[c*8+:8] == 8'd0) ? 8'd1 : quantum_bits[c*8+:8];
      may_borrow_now[c] = borrowed_bits[c*8+:8] < quantum - 8'd1;
    end
  end

  borrow_registered :
  assert property (@(posedge clk) disable iff (!rst_n) may_borrow_held == may_borrow_now)
  else $error("gsf_tx_sched_chk: registered borrow flags differ from the quanta and debts");

  room_kept :
  assert property (@(posedge clk) disable iff (!rst_n) allocated <= OUT_DEPTH)
  else $error("gsf_tx_sched_chk: more descriptors in flight than output room");

endmodule
