// ============================================================================
// gsf_voq_mgr_chk.sv
// Bound checker for the VOQ manager
// ============================================================================
`include "gsf_defs.vh"

module gsf_voq_mgr_chk #(
    parameter LINKS      = 4,
    parameter IBUF_CELLS = 1024,
    parameter CTRL_SLOTS = `GSF_CTRL_SLOTS,
    parameter VOQ_W      = 6,
    parameter SIW        = 10
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    // Handshakes seen at the ports
    input logic                         adm_req_valid,
    input logic                         adm_req_ready,
    input logic [            VOQ_W-1:0] adm_req_voq,
    input logic                         free_valid,
    input logic [      `GSF_SLOT_W-1:0] free_slot,
    input logic                         free_pop,
    input logic                         lnk_wr_valid,
    input logic                         lnk_wr_ready,
    input logic [      `GSF_SLOT_W-1:0] lnk_wr_slot,
    input logic [      `GSF_SLOT_W-1:0] lnk_wr_next,
    input logic                         spl_valid,
    input logic                         spl_ready,
    input logic [            VOQ_W-1:0] spl_voq,
    input logic [      `GSF_SLOT_W-1:0] spl_head,
    input logic [      `GSF_SLOT_W-1:0] spl_tail,
    input logic [                  7:0] spl_cells,
    input logic                         drop_valid,
    input logic                         drop_ready,
    input logic [      `GSF_SLOT_W-1:0] drop_head,
    input logic [      `GSF_SLOT_W-1:0] drop_tail,
    input logic [                  7:0] drop_cells,
    input logic                         cur_req_valid,
    input logic                         cur_req_ready,
    input logic                         cur_req_write,
    input logic [      `GSF_SLOT_W-1:0] cur_req_slot,
    input logic                         deq_valid,
    input logic [            VOQ_W-1:0] deq_voq,
    input logic                         deq_cnt_valid,
    input logic                         deq_rsp_valid,
    input logic [      `GSF_BCNT_W-1:0] deq_rsp_bcnt,
    input logic                         flush_valid,
    input logic                         flush_ready,
    input logic [            VOQ_W-1:0] flush_voq,
    input logic                         ind_req_valid,
    input logic                         ind_req_ready,
    input logic [            VOQ_W-1:0] ind_req_voq,
    input logic [            LINKS-1:0] rel_valid,
    input logic [            LINKS-1:0] rel_ready,
    input logic [LINKS*`GSF_SLOT_W-1:0] rel_slot,
    input logic [            LINKS-1:0] rel_ctrl,
    input logic                         cpool_valid,
    input logic                         cpool_pop,
    input logic [        `GSF_SLOT_W:0] free_count,

    // Internal state
    input logic             s1_valid,
    input logic [      2:0] s1_op,
    input logic [VOQ_W-1:0] s1_voq,
    input logic             s2_valid,
    input logic [      2:0] s2_op,
    input logic [VOQ_W-1:0] s2_voq,
    input logic             lnk_pending,
    input logic             drop_load,
    input logic             flush_load,
    input logic             flush_link_push,
    input logic             flush_link_full,
    input logic             drop_append_link,
    input logic             drop_link_write,
    input logic             deq_real,
    input logic             deq_last,
    input logic             flush_done_valid,
    input logic [    SIW:0] ram_count,
    input logic [     31:0] cpool_free,
    input logic             push_go,
    input logic [  SIW-1:0] push_slot
);

  localparam DATA_SLOTS = IBUF_CELLS - CTRL_SLOTS;
  localparam [2:0] OP_SPL = 3'd1;
  localparam [2:0] OP_DEQ = 3'd2;

  // ----------------------------------------------------------------------------
  // Inputs held stable until taken
  // ----------------------------------------------------------------------------
  adm_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      adm_req_valid && !adm_req_ready |=> adm_req_valid && $stable(
      adm_req_voq
  ))
  else $error("gsf_voq_mgr_chk: adm_req changed before ready");

  lnk_wr_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      lnk_wr_valid && !lnk_wr_ready |=> lnk_wr_valid && $stable(
      {lnk_wr_slot, lnk_wr_next}
  ))
  else $error("gsf_voq_mgr_chk: lnk_wr changed before ready");

  spl_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      spl_valid && !spl_ready |=> spl_valid && $stable(
      {spl_voq, spl_head, spl_tail, spl_cells}
  ))
  else $error("gsf_voq_mgr_chk: spl changed before ready");

  drop_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      drop_valid && !drop_ready |=> drop_valid && $stable(
      {drop_head, drop_tail, drop_cells}
  ))
  else $error("gsf_voq_mgr_chk: drop changed before ready");

  cur_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      cur_req_valid && !cur_req_ready |=> cur_req_valid && $stable(
      {cur_req_write, cur_req_slot}
  ))
  else $error("gsf_voq_mgr_chk: cur_req changed before ready");

  flush_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      flush_valid && !flush_ready |=> flush_valid && $stable(
      flush_voq
  ))
  else $error("gsf_voq_mgr_chk: flush changed before ready");

  ind_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      ind_req_valid && !ind_req_ready |=> ind_req_valid && $stable(
      ind_req_voq
  ))
  else $error("gsf_voq_mgr_chk: ind_req changed before ready");

  genvar link;
  generate
    for (link = 0; link < LINKS; link = link + 1) begin : gen_rel
      rel_stable :
      assert property (@(posedge clk) disable iff (!rst_n)
          rel_valid[link] && !rel_ready[link] |=> rel_valid[link] &&
          $stable(
          rel_slot[link*`GSF_SLOT_W+:`GSF_SLOT_W]
      ))
      else $error("gsf_voq_mgr_chk: rel %0d changed before ready", link);

      rel_slot_pool :
      assert property (@(posedge clk) disable iff (!rst_n)
          rel_valid[link] |-> rel_ctrl[link] ==
          (rel_slot[link*`GSF_SLOT_W+:`GSF_SLOT_W] < CTRL_SLOTS))
      else $error("gsf_voq_mgr_chk: rel %0d slot in the wrong pool", link);

      // A control slot comes back only while it is out of the pool
      rel_ctrl_out :
      assert property (@(posedge clk) disable iff (!rst_n)
          rel_valid[link] && rel_ready[link] && rel_ctrl[link] |->
          !cpool_free[rel_slot[link*`GSF_SLOT_W+:5]])
      else $error("gsf_voq_mgr_chk: control slot released twice");
    end
  endgenerate

  // ----------------------------------------------------------------------------
  // Port behavior
  // ----------------------------------------------------------------------------
  no_ready_before_init :
  assert property (@(posedge clk) disable iff (!rst_n)
      !init_done |-> !(adm_req_ready || lnk_wr_ready || spl_ready || drop_ready || cur_req_ready ||
      flush_ready || ind_req_ready || free_valid || cpool_valid || (rel_ready != '0)))
  else $error("gsf_voq_mgr_chk: transfer before init_done");

  ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        adm_req_ready,
        lnk_wr_ready,
        spl_ready,
        drop_ready,
        cur_req_ready,
        flush_ready,
        ind_req_ready,
        free_valid,
        cpool_valid,
        rel_ready
      }
  ))
  else $error("gsf_voq_mgr_chk: X on a handshake output");

  // A dequeue never waits, so its answers keep their fixed latency
  deq_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
      init_done && deq_valid |=> s1_valid && (s1_op == OP_DEQ) && (s1_voq == $past(
      deq_voq
  )))
  else $error("gsf_voq_mgr_chk: dequeue not issued at once");

  // The scheduler never picks one VOQ in two consecutive cycles
  deq_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) deq_valid && $past(
      deq_valid
  ) |-> deq_voq != $past(
      deq_voq
  ))
  else $error("gsf_voq_mgr_chk: back-to-back dequeue of one VOQ");

  deq_cnt_latency :
  assert property (@(posedge clk) disable iff (!rst_n) init_done && $past(
      init_done, 2
  ) |-> deq_cnt_valid == $past(
      deq_valid, 2
  ))
  else $error("gsf_voq_mgr_chk: deq_cnt not two cycles after deq");

  deq_rsp_latency :
  assert property (@(posedge clk) disable iff (!rst_n) init_done && $past(
      init_done, 4
  ) |-> deq_rsp_valid == $past(
      deq_valid, 4
  ))
  else $error("gsf_voq_mgr_chk: deq_rsp not four cycles after deq");

  deq_rsp_bcnt_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      deq_rsp_valid |-> deq_rsp_bcnt <= `GSF_PAYLOAD_BYTES)
  else $error("gsf_voq_mgr_chk: descriptor byte count out of range");

  // A splice or drop issues only once every link entry offered before it is
  // written, buffered or still at the port
  splice_after_entries :
  assert property (@(posedge clk) disable iff (!rst_n)
      s1_valid && (s1_op == OP_SPL) |-> $past(
      !lnk_wr_valid && !lnk_pending
  ))
  else $error("gsf_voq_mgr_chk: splice issued with a link entry pending");

  drop_after_entries :
  assert property (@(posedge clk) disable iff (!rst_n) drop_load |-> !lnk_wr_valid && !lnk_pending)
  else $error("gsf_voq_mgr_chk: drop taken with a link entry pending");

  // ----------------------------------------------------------------------------
  // Pipeline and accounting invariants
  // ----------------------------------------------------------------------------
  // Only a dequeue may follow a dequeue of its VOQ at once, because the new
  // head and the position are known only in S3
  behind_deq :
  assert property (@(posedge clk) disable iff (!rst_n)
      s1_valid && s2_valid && (s2_op == OP_DEQ) && (s1_voq == s2_voq) |-> s1_op == OP_DEQ)
  else $error("gsf_voq_mgr_chk: operation directly behind a dequeue of its VOQ");

  flush_link_room :
  assert property (@(posedge clk) disable iff (!rst_n) flush_link_push |-> !flush_link_full)
  else $error("gsf_voq_mgr_chk: flush walker link queue overflow");

  // A chain appended to a running walk is linked from its tail in the same
  // cycle, before the walk can read that tail's pointer
  drop_append_linked :
  assert property (@(posedge clk) disable iff (!rst_n) drop_append_link |-> drop_link_write)
  else $error("gsf_voq_mgr_chk: dropped chain appended without its link");

  drop_append :
  cover property (@(posedge clk) disable iff (!rst_n) drop_append_link);

  flush_done_walk :
  assert property (@(posedge clk) disable iff (!rst_n) flush_done_valid == flush_load)
  else $error("gsf_voq_mgr_chk: flush completion without a walker load");

  deq_last_real :
  assert property (@(posedge clk) disable iff (!rst_n) deq_last |-> $past(deq_real))
  else $error("gsf_voq_mgr_chk: packet end for a cancelled dequeue");

  free_ram_bound :
  assert property (@(posedge clk) disable iff (!rst_n) ram_count <= DATA_SLOTS)
  else $error("gsf_voq_mgr_chk: free FIFO above the data pool");

  free_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) free_count <= DATA_SLOTS)
  else $error("gsf_voq_mgr_chk: free count above the data pool");

  free_slot_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_valid |-> (free_slot >= CTRL_SLOTS) && (free_slot < IBUF_CELLS))
  else $error("gsf_voq_mgr_chk: control slot in the data free FIFO");

  free_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) free_pop |-> free_valid)
  else $error("gsf_voq_mgr_chk: free pop without a slot");

  cpool_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) cpool_pop |-> cpool_valid)
  else $error("gsf_voq_mgr_chk: control pop without a slot");

  // ----------------------------------------------------------------------------
  // Free FIFO membership: a slot enters only when out and leaves only when in
  // ----------------------------------------------------------------------------
  logic [IBUF_CELLS-1:0] in_free;
  logic                  init_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_seen <= 1'b0;
    end else if (init_done && !init_seen) begin
      init_seen <= 1'b1;
      for (int slot = 0; slot < IBUF_CELLS; slot++) in_free[slot] <= (slot >= CTRL_SLOTS);
    end else if (init_seen) begin
      if (push_go) in_free[push_slot] <= 1'b1;
      if (free_pop && free_valid) in_free[free_slot[SIW-1:0]] <= 1'b0;
    end
  end

  free_push_once :
  assert property (@(posedge clk) disable iff (!rst_n) init_seen && push_go |-> !in_free[push_slot])
  else $error("gsf_voq_mgr_chk: slot %0d returned to the free FIFO twice", push_slot);

  free_pop_member :
  assert property (@(posedge clk) disable iff (!rst_n)
      init_seen && free_pop && free_valid |-> in_free[free_slot[SIW-1:0]])
  else $error("gsf_voq_mgr_chk: free FIFO gave slot %0d that it does not hold", free_slot);

  free_push_data :
  assert property (@(posedge clk) disable iff (!rst_n) push_go |-> push_slot >= CTRL_SLOTS)
  else $error("gsf_voq_mgr_chk: control slot pushed to the data free FIFO");

endmodule
