// ============================================================================
// gsf_credit_tbl_chk.sv
// Bound checker for the credit table
// ============================================================================
`include "gsf_defs.vh"

module gsf_credit_tbl_chk #(
    parameter NODES     = 16,
    parameter CLASSES   = 4,
    parameter VOQ_W     = 6,
    parameter EVQ_DEPTH = 4,
    parameter RSP_DEPTH = 2,
    parameter CUR_W     = 45
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    init_done,
    input logic                    pkt_valid,
    input logic                    flush_done_valid,
    input logic                    cdq_valid,
    input logic                    cdq_rsp_valid,
    input logic                    cur_req_valid,
    input logic                    cur_req_ready,
    input logic [            22:0] cur_req_payload,
    input logic                    cur_rsp_valid,
    input logic                    ce_out_valid,
    input logic                    ce_out_ready,
    input logic [ `GSF_CENT_W-1:0] ce_out,
    input logic                    ce_in_valid,
    input logic                    ce_in_ready,
    input logic [ `GSF_CENT_W-1:0] ce_in,
    input logic                    bal_valid,
    input logic                    bal_clr_valid,
    input logic [             3:0] evq_count,
    input logic [             2:0] reads_out,
    input logic                    s2_valid,
    input logic [             3:0] s2_op,
    input logic [`GSF_COUNT_W-1:0] s2_balance,
    input logic                    s3_valid,
    input logic [       CUR_W-1:0] s3_cur
);

  localparam SW = `GSF_SLOT_W;
  localparam OP_DEQ = 4'd0;

  wire s3_at_end = s3_cur[0];
  wire s3_known = s3_cur[1];
  wire s3_next_ok = s3_cur[3];
  wire [SW-1:0] s3_slot = s3_cur[4+:SW];
  wire [SW-1:0] s3_last = s3_cur[4+2*SW+:SW];

  // ----------------------------------------------------------------------------
  // Handshakes
  // ----------------------------------------------------------------------------
  controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        pkt_valid,
        flush_done_valid,
        cdq_valid,
        cur_req_valid,
        cur_rsp_valid,
        ce_out_valid,
        ce_in_valid,
        ce_in_ready,
        cdq_rsp_valid,
        bal_valid,
        bal_clr_valid
      }
  ))
  else $error("gsf_credit_tbl_chk: control signal is X");

  ce_out_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      ce_out_valid && !ce_out_ready |=> ce_out_valid && $stable(
      ce_out
  ))
  else $error("gsf_credit_tbl_chk: ce_out dropped or changed before ready");

  ce_out_payload_known :
  assert property (@(posedge clk) disable iff (!rst_n) ce_out_valid |-> !$isunknown(ce_out))
  else $error("gsf_credit_tbl_chk: ce_out payload is X");

  cur_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      cur_req_valid && !cur_req_ready |=> cur_req_valid && $stable(
      cur_req_payload
  ))
  else $error("gsf_credit_tbl_chk: cur_req dropped or changed before ready");

  ce_in_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      ce_in_valid && !ce_in_ready |=> ce_in_valid && $stable(
      ce_in
  ))
  else $error("gsf_credit_tbl_chk: ce_in dropped or changed before ready");

  // ----------------------------------------------------------------------------
  // Initialization and fixed latency
  // ----------------------------------------------------------------------------
  nothing_before_init :
  assert property (@(posedge clk) disable iff (!rst_n)
      !init_done |-> !pkt_valid && !flush_done_valid && !cdq_valid && !ce_in_ready)
  else $error("gsf_credit_tbl_chk: transfer before init_done");

  cdq_rsp_latency :
  assert property (@(posedge clk) disable iff (!rst_n) init_done && $past(
      init_done, 3
  ) |-> cdq_rsp_valid == $past(
      cdq_valid, 3
  ))
  else $error("gsf_credit_tbl_chk: cdq_rsp not exactly 3 cycles after cdq");

  // ----------------------------------------------------------------------------
  // Queues and invariants
  // ----------------------------------------------------------------------------
  event_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) evq_count <= EVQ_DEPTH)
  else $error("gsf_credit_tbl_chk: pkt or flush_done event lost");

  read_bound :
  assert property (@(posedge clk) disable iff (!rst_n) reads_out <= RSP_DEPTH)
  else $error("gsf_credit_tbl_chk: more cursor reads outstanding than response room");

  response_expected :
  assert property (@(posedge clk) disable iff (!rst_n) cur_rsp_valid |-> reads_out != 0)
  else $error("gsf_credit_tbl_chk: cursor response with no read outstanding");

  dequeue_with_balance :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_valid && (s2_op == OP_DEQ) |-> s2_balance != 0)
  else $error("gsf_credit_tbl_chk: dequeue of a VOQ with no balance");

  cursor_next_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      s3_valid && s3_known && !s3_at_end && (s3_slot != s3_last) |-> s3_next_ok)
  else $error("gsf_credit_tbl_chk: cursor packet has a successor but no link");

  balance_events_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(bal_valid && bal_clr_valid))
  else $error("gsf_credit_tbl_chk: balance set and cleared together");

endmodule
