// ============================================================================
// gsf_link_rx_chk.sv
// Bound checker for gsf_link_rx
// ============================================================================
`include "gsf_defs.vh"

module gsf_link_rx_chk (
    input logic                      clk,
    input logic                      rst_n,
    input logic [               2:0] link_state,
    input logic                      lcw_rx_valid,
    input logic                      lcw_tx_req,
    input logic                      lcw_tx_done,
    input logic                      dslot_req,
    input logic                      dslot_valid,
    input logic [  `GSF_SLOT_W-1:0]  dslot,
    input logic                      cslot_valid,
    input logic                      cslot_pop,
    input logic [  `GSF_SLOT_W-1:0]  cslot,
    input logic                      buf_wr_valid,
    input logic                      buf_wr_ready,
    input logic [  `GSF_SLOT_W-1:0]  buf_wr_slot,
    input logic                      buf_wr_half,
    input logic [  `GSF_HALF_W-1:0]  buf_wr_data,
    input logic                      ret_valid,
    input logic                      ret_ready,
    input logic [  `GSF_SLOT_W-1:0]  ret_slot,
    input logic                      ret_ctrl,
    input logic                      m_data_valid,
    input logic                      m_data_ready,
    input logic [ `GSF_EDESC_W-1:0]  m_data_desc,
    input logic                      m_ctrl_valid,
    input logic                      m_ctrl_ready,
    input logic [`GSF_ECDESC_W-1:0]  m_ctrl_desc,
    input logic                      ev_cell_rx,
    input logic                      ev_crc_err,
    input logic                      ev_seq_err,
    input logic                      ev_no_slot,
    input logic                      ev_lcw_err,
    input logic                      l_pend,
    input logic                      r_pend,
    input logic                      r_older,
    input logic                      overrun,
    input logic                      cell_start,
    input logic                      start_ctrl,
    input logic [               2:0] start_fate,
    input logic                      hdr_free,
    input logic                      slot_wait,
    input logic                      fin_valid,
    input logic                      fin_shed
);

  localparam integer WRITE_DEADLINE = `GSF_RX_WRITE_DEADLINE;
  localparam logic [2:0] FATE_STORE = 3'd1;
  localparam logic [2:0] FATE_NO_SLOT = 3'd2;

  // ----------------------------------------------------------------------------
  // Outputs known
  // ----------------------------------------------------------------------------
  outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({lcw_rx_valid, lcw_tx_req, dslot_req, cslot_pop, buf_wr_valid, ret_valid, m_data_valid,
                   m_ctrl_valid, ev_cell_rx, ev_crc_err, ev_seq_err, ev_no_slot, ev_lcw_err}))
  else $error("gsf_link_rx_chk: output is X");

  // ----------------------------------------------------------------------------
  // Handshakes
  // ----------------------------------------------------------------------------
  write_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      buf_wr_valid && !buf_wr_ready |=> buf_wr_valid && $stable(buf_wr_slot) && $stable(buf_wr_half) &&
      $stable(buf_wr_data))
  else $error("gsf_link_rx_chk: half write dropped or changed before ready");

  write_known :
  assert property (@(posedge clk) disable iff (!rst_n) buf_wr_valid |-> !$isunknown({buf_wr_slot, buf_wr_half}))
  else $error("gsf_link_rx_chk: half write address is X");

  ret_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      ret_valid && !ret_ready |=> ret_valid && $stable(ret_slot) && $stable(ret_ctrl))
  else $error("gsf_link_rx_chk: slot return dropped or changed before ready");

  data_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_data_valid && !m_data_ready |=> m_data_valid && $stable(m_data_desc))
  else $error("gsf_link_rx_chk: data descriptor dropped or changed before ready");

  // A control descriptor is offered once, and a refused one is shed
  ctrl_refused_shed :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_ctrl_valid && !m_ctrl_ready |=> !m_ctrl_valid && ret_valid && ret_ctrl &&
      (ret_slot == $past(m_ctrl_desc[`GSF_EC_SLOT])))
  else $error("gsf_link_rx_chk: refused control cell not returned at once");

  shed_only_ctrl :
  assert property (@(posedge clk) disable iff (!rst_n) fin_shed |-> fin_valid && ret_valid && ret_ctrl)
  else $error("gsf_link_rx_chk: shed state without a control cell to return");

  one_hand_off :
  assert property (@(posedge clk) disable iff (!rst_n)
      $countones({m_data_valid, m_ctrl_valid, ret_valid}) <= 1)
  else $error("gsf_link_rx_chk: more than one hand-off at once");

  // The request leaves from a flop the cycle after a data cell start, and
  // the answer is due the cycle after that
  data_request_start :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |->
      dslot_req == $past(cell_start && !start_ctrl && start_fate == FATE_STORE))
  else $error("gsf_link_rx_chk: data slot request not from a stored data cell start");

  data_answer_asked :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |->
      slot_wait == $past(dslot_req) && (slot_wait || !dslot_valid))
  else $error("gsf_link_rx_chk: data slot answer outside its cycle");

  ctrl_slot_present :
  assert property (@(posedge clk) disable iff (!rst_n) cslot_pop |-> cslot_valid)
  else $error("gsf_link_rx_chk: control slot popped while none is offered");

  lcw_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      lcw_tx_req && !lcw_tx_done && (link_state == `GSF_LINK_UP) && $past(link_state == `GSF_LINK_UP) |=>
      lcw_tx_req || (link_state != `GSF_LINK_UP))
  else $error("gsf_link_rx_chk: link control request withdrawn before it was sent");

  // ----------------------------------------------------------------------------
  // Pools and hand-off
  // ----------------------------------------------------------------------------
  localparam integer ORDER_DEPTH = 8;
  localparam integer ORDER_W = 3;

  // A data cell is refused at its start only when the hand-off is full,
  // and otherwise only by the shared stage's answer. A full hand-off would
  // mean that the resequencer missed its bound, because a control cell
  // never waits in it.
  data_no_slot_pool_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      cell_start && !start_ctrl && (start_fate == FATE_NO_SLOT) |-> !hdr_free)
  else $error("gsf_link_rx_chk: data cell dropped as NO_SLOT before the stage answered");

  // Every slot taken leaves the hand-off exactly once, in the order taken
  logic [  `GSF_SLOT_W-1:0] order_slot [ORDER_DEPTH];
  logic                     order_ctrl [ORDER_DEPTH];
  logic [      ORDER_W-1:0] order_head;
  logic [        ORDER_W:0] order_used;
  logic                     hand_off;
  logic [  `GSF_SLOT_W-1:0] hand_off_slot;
  logic                     hand_off_ctrl;

  always_comb begin
    hand_off      = 1'b1;
    hand_off_slot = ret_slot;
    hand_off_ctrl = ret_ctrl;
    if (m_data_valid && m_data_ready) begin
      hand_off_slot = m_data_desc[`GSF_ED_SLOT];
      hand_off_ctrl = 1'b0;
    end else if (m_ctrl_valid && m_ctrl_ready) begin
      hand_off_slot = m_ctrl_desc[`GSF_EC_SLOT];
      hand_off_ctrl = 1'b1;
    end else if (!(ret_valid && ret_ready)) begin
      hand_off = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      order_head <= '0;
      order_used <= '0;
    end else begin
      if (dslot_valid || cslot_pop) begin
        order_slot[order_head+order_used[ORDER_W-1:0]] <= cslot_pop ? cslot : dslot;
        order_ctrl[order_head+order_used[ORDER_W-1:0]] <= cslot_pop;
      end
      if (hand_off) begin
        order_head <= order_head + 1'b1;
      end
      order_used <= order_used + (dslot_valid || cslot_pop) - hand_off;
    end
  end

  hand_off_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      hand_off |-> (order_used != 0) && (hand_off_slot == order_slot[order_head]) &&
      (hand_off_ctrl == order_ctrl[order_head]))
  else $error("gsf_link_rx_chk: hand-off of a slot out of the order taken");

  hand_off_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) order_used <= 3)
  else $error("gsf_link_rx_chk: more than three cells held between slot and hand-off");

  // ----------------------------------------------------------------------------
  // Half write deadline
  // ----------------------------------------------------------------------------
  int l_age;
  int r_age;

  always @(posedge clk) begin
    if (!rst_n) begin
      l_age <= 0;
      r_age <= 0;
    end else begin
      l_age <= l_pend ? l_age + 1 : 0;
      r_age <= r_pend ? r_age + 1 : 0;
    end
  end

  write_deadline :
  assert property (@(posedge clk) disable iff (!rst_n) l_age <= WRITE_DEADLINE && r_age <= WRITE_DEADLINE)
  else $error("gsf_link_rx_chk: half write waited more than %0d cycles", WRITE_DEADLINE);

  // The half on the write port is chosen a cycle ahead, oldest first
  write_half_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
      buf_wr_valid |-> buf_wr_half == (r_pend && (!l_pend || r_older)))
  else $error("gsf_link_rx_chk: write port shows the younger half");

  no_overrun :
  assert property (@(posedge clk) disable iff (!rst_n) !overrun)
  else $error("gsf_link_rx_chk: half buffer needed again before its write");

  // ----------------------------------------------------------------------------
  // Drop causes
  // ----------------------------------------------------------------------------
  drop_link_crc :
  cover property (@(posedge clk) disable iff (!rst_n) ev_crc_err);

  drop_link_seq :
  cover property (@(posedge clk) disable iff (!rst_n) ev_seq_err);

  drop_lcw_crc :
  cover property (@(posedge clk) disable iff (!rst_n) ev_lcw_err);

  drop_no_slot :
  cover property (@(posedge clk) disable iff (!rst_n) ev_no_slot);

endmodule
