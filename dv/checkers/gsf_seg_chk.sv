// ============================================================================
// gsf_seg_chk.sv
// Bound checker for the ingress segmenter
// ============================================================================
`include "gsf_defs.vh"

module gsf_seg_chk #(
    parameter VOQ_W = 6
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 cfg_enable,
    input logic                                 init_done,
    input logic                                 s_axis_tvalid,
    input logic                                 s_axis_tready,
    input logic [                         63:0] s_axis_tdata,
    input logic [                          7:0] s_axis_tkeep,
    input logic                                 s_axis_tlast,
    input logic                                 adm_req_valid,
    input logic                                 adm_req_ready,
    input logic [                    VOQ_W-1:0] adm_req_voq,
    input logic                                 free_valid,
    input logic                                 free_pop,
    input logic                                 lnk_wr_valid,
    input logic                                 lnk_wr_ready,
    input logic [              `GSF_SLOT_W-1:0] lnk_wr_slot,
    input logic [              `GSF_SLOT_W-1:0] lnk_wr_next,
    input logic [              `GSF_BCNT_W-1:0] lnk_wr_bcnt,
    input logic [             `GSF_CRC16_W-1:0] lnk_wr_crc,
    input logic                                 buf_wr_valid,
    input logic                                 buf_wr_ready,
    input logic [              `GSF_SLOT_W-1:0] buf_wr_slot,
    input logic                                 buf_wr_half,
    input logic [              `GSF_HALF_W-1:0] buf_wr_data,
    input logic                                 spl_valid,
    input logic                                 spl_ready,
    input logic [                    VOQ_W-1:0] spl_voq,
    input logic [              `GSF_SLOT_W-1:0] spl_head,
    input logic [              `GSF_SLOT_W-1:0] spl_tail,
    input logic [                          7:0] spl_cells,
    input logic                                 drop_valid,
    input logic                                 drop_ready,
    input logic [              `GSF_SLOT_W-1:0] drop_head,
    input logic [              `GSF_SLOT_W-1:0] drop_tail,
    input logic [                          7:0] drop_cells,
    input logic                                 adm_wait,
    input logic [                          1:0] adm_stale,
    input logic                                 slot_parked,
    input logic                                 park_now,
    input logic                                 in_pkt,
    input logic                                 in_valid,
    input logic                                 skid_valid,
    input logic                                 core_ready,
    input logic [`GSF_NODE_W+`GSF_CLASS_W+68:0] skid_beat,
    input logic                                 ev_drop_runt,
    input logic                                 ev_drop_giant,
    input logic                                 ev_drop_refused,
    input logic                                 ev_drop_nobuf,
    input logic                                 ev_drop_dest
);

  // ----------------------------------------------------------------------------
  // Packet port
  // ----------------------------------------------------------------------------
  axis_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_tvalid && !s_axis_tready |=> s_axis_tvalid &&
      $stable(
      {s_axis_tdata, s_axis_tkeep, s_axis_tlast}
  ))
  else $error("gsf_seg_chk: AXI beat changed before tready");

  axis_keep_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_tvalid && !s_axis_tlast |-> s_axis_tkeep == 8'hFF)
  else $error("gsf_seg_chk: partial beat before the last");

  no_ready_before_init :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> !s_axis_tready)
  else $error("gsf_seg_chk: tready before init_done");

  // cfg_enable is the next value of CTRL.ENABLE and in_pkt the packet state
  // at the port, ahead of the input skid buffer
  no_start_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      cfg_enable
  ) && !in_pkt |-> !s_axis_tready)
  else $error("gsf_seg_chk: packet started while disabled");

  // ----------------------------------------------------------------------------
  // Input skid buffer
  // ----------------------------------------------------------------------------
  skid_ready_empty :
  assert property (@(posedge clk) disable iff (!rst_n) s_axis_tready |-> !skid_valid)
  else $error("gsf_seg_chk: tready with the skid register full");

  skid_behind_main :
  assert property (@(posedge clk) disable iff (!rst_n) skid_valid |-> in_valid)
  else $error("gsf_seg_chk: skid register full with the main register empty");

  skid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      skid_valid && !core_ready |=> skid_valid && $stable(
      skid_beat
  ))
  else $error("gsf_seg_chk: skid register changed while the main register was held");

  // ----------------------------------------------------------------------------
  // Outputs held until taken
  // ----------------------------------------------------------------------------
  adm_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      adm_req_valid && !adm_req_ready |=> adm_req_valid && $stable(
      adm_req_voq
  ))
  else $error("gsf_seg_chk: adm_req changed before ready");

  lnk_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      lnk_wr_valid && !lnk_wr_ready |=> lnk_wr_valid &&
      $stable(
      {lnk_wr_slot, lnk_wr_next, lnk_wr_bcnt, lnk_wr_crc}
  ))
  else $error("gsf_seg_chk: lnk_wr changed before ready");

  buf_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      buf_wr_valid && !buf_wr_ready |=> buf_wr_valid &&
      $stable(
      {buf_wr_slot, buf_wr_half, buf_wr_data}
  ))
  else $error("gsf_seg_chk: buf_wr changed before ready");

  spl_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      spl_valid && !spl_ready |=> spl_valid && $stable(
      {spl_voq, spl_head, spl_tail, spl_cells}
  ))
  else $error("gsf_seg_chk: spl changed before ready");

  drop_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      drop_valid && !drop_ready |=> drop_valid && $stable(
      {drop_head, drop_tail, drop_cells}
  ))
  else $error("gsf_seg_chk: drop changed before ready");

  outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {s_axis_tready, adm_req_valid, free_pop, lnk_wr_valid, buf_wr_valid, spl_valid, drop_valid}
  ))
  else $error("gsf_seg_chk: X on a handshake output");

  // ----------------------------------------------------------------------------
  // Protocol rules
  // ----------------------------------------------------------------------------
  pop_with_slot :
  assert property (@(posedge clk) disable iff (!rst_n) free_pop |-> free_valid)
  else $error("gsf_seg_chk: pop without a free slot");

  one_admission :
  assert property (@(posedge clk) disable iff (!rst_n) adm_req_valid |-> !adm_wait)
  else $error("gsf_seg_chk: request shown while an earlier packet's answer is due");

  // The VOQ manager holds at most three requests, so the count of answers
  // still due to ended runts never wraps
  stale_bound :
  assert property (@(posedge clk) disable iff (!rst_n) adm_stale == 2'd3 |=> adm_stale >= 2'd2)
  else $error("gsf_seg_chk: count of stale admission answers wrapped");

  one_parked_slot :
  assert property (@(posedge clk) disable iff (!rst_n) park_now |-> !slot_parked)
  else $error("gsf_seg_chk: runt parked a slot over another");

  entry_bytes :
  assert property (@(posedge clk) disable iff (!rst_n)
      lnk_wr_valid |-> (lnk_wr_bcnt >= 1) && (lnk_wr_bcnt <= `GSF_PAYLOAD_BYTES))
  else $error("gsf_seg_chk: cell byte count out of range");

  splice_cells :
  assert property (@(posedge clk) disable iff (!rst_n)
      spl_valid |-> (spl_cells >= 2) && (spl_cells <= `GSF_PKT_MAX_CELLS))
  else $error("gsf_seg_chk: splice cell count out of range");

  drop_cells_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      drop_valid |-> (drop_cells >= 1) && (drop_cells <= `GSF_PKT_MAX_CELLS))
  else $error("gsf_seg_chk: drop cell count out of range");

  // ----------------------------------------------------------------------------
  // Drop causes
  // ----------------------------------------------------------------------------
  drop_runt :
  cover property (@(posedge clk) disable iff (!rst_n) ev_drop_runt);

  drop_giant :
  cover property (@(posedge clk) disable iff (!rst_n) ev_drop_giant);

  drop_refused :
  cover property (@(posedge clk) disable iff (!rst_n) ev_drop_refused);

  drop_nobuf :
  cover property (@(posedge clk) disable iff (!rst_n) ev_drop_nobuf);

  drop_dest :
  cover property (@(posedge clk) disable iff (!rst_n) ev_drop_dest);

  stale_answer :
  cover property (@(posedge clk) disable iff (!rst_n) adm_stale != 2'd0);

  parked_slot :
  cover property (@(posedge clk) disable iff (!rst_n) park_now);

endmodule
