// ============================================================================
// gsf_link_tx_chk.sv
// Bound checker for gsf_link_tx
// ============================================================================
`include "gsf_defs.vh"

module gsf_link_tx_chk (
    input logic                    clk,
    input logic                    rst_n,
    input logic [             2:0] link_state,
    input logic                    s_desc_valid,
    input logic                    s_desc_ready,
    input logic [             4:0] start_wait,
    input logic                    m_back_valid,
    input logic                    m_back_ready,
    input logic [`GSF_IDESC_W-1:0] m_back_desc,
    input logic                    buf_rd_valid,
    input logic                    buf_rsp_valid,
    input logic                    rp_req,
    input logic                    rp_we,
    input logic [             4:0] rp_addr,
    input logic                    rp_gnt,
    input logic                    rp_rvalid,
    input logic                    lcw_tx_req,
    input logic                    lcw_tx_done,
    input logic                    rel_valid,
    input logic                    rel_ready,
    input logic [ `GSF_SLOT_W-1:0] rel_slot,
    input logic                    rel_ctrl,
    input logic [            31:0] pcs_tx_data,
    input logic                    pcs_tx_ctl,
    input logic                    pcs_tx_ready,
    input logic                    ev_cell_tx,
    input logic                    ev_replay,
    input logic                    ev_replay_limit,
    input logic                    ev_cell_lost,
    input logic                    ev_underrun,
    input logic [ `GSF_LSEQ_W-1:0] next_seq,
    input logic [ `GSF_LSEQ_W-1:0] ack_seq,
    input logic [ `GSF_LSEQ_W-1:0] rel_seq,
    input logic                    releasing_all,
    input logic                    waiting,
    input logic                    replay_active,
    input logic                    launch_replay,
    input logic                    credit_ok
);

  localparam integer READ_DEADLINE = `GSF_TX_READ_DEADLINE;

  // ----------------------------------------------------------------------------
  // Outputs known
  // ----------------------------------------------------------------------------
  outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({s_desc_ready, m_back_valid, buf_rd_valid, rp_req, lcw_tx_done, rel_valid, pcs_tx_ctl,
                   ev_cell_tx, ev_replay, ev_replay_limit, ev_cell_lost, ev_underrun, start_wait}))
  else $error("gsf_link_tx_chk: output is X");

  request_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(s_desc_valid))
  else $error("gsf_link_tx_chk: descriptor valid is X");

  word_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(pcs_tx_data))
  else $error("gsf_link_tx_chk: link word is X");

  // ----------------------------------------------------------------------------
  // Handshakes
  // ----------------------------------------------------------------------------
  back_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_back_valid && !m_back_ready |=> m_back_valid && $stable(m_back_desc))
  else $error("gsf_link_tx_chk: hand-back dropped or changed before ready");

  release_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rel_valid && !rel_ready |=> rel_valid && $stable(rel_slot) && $stable(rel_ctrl))
  else $error("gsf_link_tx_chk: release dropped or changed before ready");

  release_known :
  assert property (@(posedge clk) disable iff (!rst_n) rel_valid |-> !$isunknown({rel_slot, rel_ctrl}))
  else $error("gsf_link_tx_chk: release slot is X");

  // The write data may pick up a late uncorrectable mark while it waits,
  // so only the request, direction and address are held
  replay_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rp_req && !rp_gnt |=> rp_req && $stable(rp_we) && $stable(rp_addr))
  else $error("gsf_link_tx_chk: replay RAM request withdrawn before grant");

  replay_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) rp_gnt |-> rp_req)
  else $error("gsf_link_tx_chk: replay RAM grant without a request");

  replay_read_return :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && $past(rst_n, 2) |-> rp_rvalid == $past(rp_req && rp_gnt && !rp_we, 2))
  else $error("gsf_link_tx_chk: replay RAM data not two cycles after a granted read");

  accept_only_up :
  assert property (@(posedge clk) disable iff (!rst_n) s_desc_ready |-> link_state == `GSF_LINK_UP)
  else $error("gsf_link_tx_chk: descriptor accepted while the link is not up");

  // The ready is loaded from next-state terms and must match the state it
  // stands for in every cycle
  ready_matches_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_desc_ready == (!releasing_all && (link_state == `GSF_LINK_UP) && !waiting))
  else $error("gsf_link_tx_chk: descriptor ready differs from the state");

  link_word_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && !$past(pcs_tx_ready) |-> $stable(pcs_tx_data) && $stable(pcs_tx_ctl))
  else $error("gsf_link_tx_chk: link word changed while the PCS held it");

  lcw_done_requested :
  assert property (@(posedge clk) disable iff (!rst_n) lcw_tx_done |-> lcw_tx_req)
  else $error("gsf_link_tx_chk: link control word sent without a request");

  // Done comes from a flop in the cycle the LCW is on the link, and the
  // request still standing then is not taken as a new one
  lcw_done_with_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) |-> lcw_tx_done == ($past(pcs_tx_ready) && pcs_tx_ctl && (pcs_tx_data[7:0] == `GSF_K_LCW)))
  else $error("gsf_link_tx_chk: done does not match the link control word sent");

  lcw_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) lcw_tx_done |=> !lcw_tx_done)
  else $error("gsf_link_tx_chk: link control word sent twice for one request");

  wait_when_down :
  assert property (@(posedge clk) disable iff (!rst_n) link_state != `GSF_LINK_UP |-> start_wait == 5'd31)
  else $error("gsf_link_tx_chk: start wait below 31 on a link that is not up");

  // ----------------------------------------------------------------------------
  // Buffer reads: at most two outstanding, each answered in time
  // ----------------------------------------------------------------------------
  int outstanding;
  int age_first;
  int age_second;

  always @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= 0;
      age_first   <= 0;
      age_second  <= 0;
    end else begin
      outstanding <= outstanding + (buf_rd_valid ? 1 : 0) - (buf_rsp_valid ? 1 : 0);
      if (buf_rsp_valid) begin
        age_first  <= (outstanding > 1) ? age_second + 1 : (buf_rd_valid ? 1 : 0);
        age_second <= (outstanding > 1 && buf_rd_valid) ? 1 : 0;
      end else begin
        age_first  <= (outstanding > 0) ? age_first + 1 : (buf_rd_valid ? 1 : 0);
        age_second <= (outstanding > 1) ? age_second + 1 : ((outstanding == 1 && buf_rd_valid) ? 1 : 0);
      end
    end
  end

  reads_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding + (buf_rd_valid ? 1 : 0) -
      (buf_rsp_valid ? 1 : 0) <= 2)
  else $error("gsf_link_tx_chk: more than two buffer reads outstanding");

  response_expected :
  assert property (@(posedge clk) disable iff (!rst_n) buf_rsp_valid |-> outstanding > 0)
  else $error("gsf_link_tx_chk: buffer response with no read outstanding");

  read_deadline :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding > 0 |-> age_first <= READ_DEADLINE)
  else $error("gsf_link_tx_chk: buffer read not answered within %0d cycles", READ_DEADLINE);

  no_underrun :
  assert property (@(posedge clk) disable iff (!rst_n) !ev_underrun)
  else $error("gsf_link_tx_chk: payload word due with its half missing");

  // ----------------------------------------------------------------------------
  // Replay list accounting
  // ----------------------------------------------------------------------------
  wire [`GSF_LSEQ_W-1:0] unacked = next_seq - ack_seq;
  wire [`GSF_LSEQ_W-1:0] listed = next_seq - rel_seq;
  wire [`GSF_LSEQ_W-1:0] acked = ack_seq - rel_seq;

  list_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) listed <= `GSF_REPLAY_DEPTH)
  else $error("gsf_link_tx_chk: %0d cells in the replay list", listed);

  // After a link failure every listed cell is released, so the release
  // pointer passes the acknowledged one
  ack_inside_list :
  assert property (@(posedge clk) disable iff (!rst_n) !releasing_all |-> acked <= listed && unacked <= listed)
  else $error("gsf_link_tx_chk: acknowledged sequence outside the replay list");

  // ----------------------------------------------------------------------------
  // Cells freed by a link failure
  // ----------------------------------------------------------------------------
  drop_cell_lost :
  cover property (@(posedge clk) disable iff (!rst_n) ev_cell_lost);

  // ----------------------------------------------------------------------------
  // Replay under backpressure
  // ----------------------------------------------------------------------------
  replay_while_pcs_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) replay_active && !pcs_tx_ready);

  // A replayed cell needs no new credit, so it starts while new cells wait
  replay_while_credit_held :
  cover property (@(posedge clk) disable iff (!rst_n) launch_replay && !credit_ok);

endmodule
