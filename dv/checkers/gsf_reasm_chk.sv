// ============================================================================
// gsf_reasm_chk.sv
// Bound checker for gsf_reasm
// ============================================================================
`include "gsf_defs.vh"

module gsf_reasm_chk #(
    parameter LINKS      = 4,
    parameter EBUF_CELLS = 1024
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         init_done,
    input logic                         s_rel_valid,
    input logic                         s_rel_ready,
    input logic                         drop_valid,
    input logic                         drop_ready,
    input logic [                  1:0] crc_rd_valid,
    input logic [                  1:0] crc_rd_ready,
    input logic [    2*`GSF_SLOT_W-1:0] crc_rd_slot,
    input logic                         out_rd_valid,
    input logic                         out_rd_ready,
    input logic [      `GSF_SLOT_W-1:0] out_rd_slot,
    input logic                         out_rd_half,
    input logic                         m_axis_tvalid,
    input logic                         m_axis_tready,
    input logic [                 63:0] m_axis_tdata,
    input logic [                  7:0] m_axis_tkeep,
    input logic                         m_axis_tlast,
    input logic [      `GSF_NODE_W-1:0] m_axis_tid,
    input logic [     `GSF_CLASS_W-1:0] m_axis_tuser,
    input logic [            LINKS-1:0] dslot_req,
    input logic [            LINKS-1:0] dslot_valid,
    input logic [            LINKS-1:0] cslot_valid,
    input logic [            LINKS-1:0] cslot_pop,
    input logic [LINKS*`GSF_SLOT_W-1:0] dslot,
    input logic [LINKS*`GSF_SLOT_W-1:0] cslot,
    input logic [                  1:0] space_cells,
    input logic [        `GSF_SLOT_W:0] free_count,
    input logic                         ev_pkt_out,
    input logic                         ev_crc_bad,
    input logic                         ev_incomplete,
    input logic                         ev_headless,
    input logic [ $clog2(EBUF_CELLS):0] list_count,
    input logic [                  1:0] queue_valid,
    input logic                         link_rd_req,
    input logic [      `GSF_SLOT_W-1:0] link_rd_slot,
    input logic                         link_wr_req,
    input logic [      `GSF_SLOT_W-1:0] link_wr_slot,
    input logic                         splice_push,
    input logic                         splice_full,
    input logic                         disc_push,
    input logic                         disc_full,
    input logic                         head_fresh,
    input logic                         beat_valid,
    input logic                         beat_ready,
    input logic                         skid_full,
    input logic                         row_valid,
    input logic                         row_lost,
    input logic                         row_drop,
    input logic                         row_first,
    input logic [                  1:0] row_state,
    input logic [                  1:0] row_new_state,
    input logic                         row_merge
);

  localparam integer DATA_SLOTS = EBUF_CELLS - `GSF_CTRL_SLOTS;

  // ----------------------------------------------------------------------------
  // Outputs known
  // ----------------------------------------------------------------------------
  outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        init_done,
        s_rel_ready,
        drop_ready,
        crc_rd_valid,
        out_rd_valid,
        m_axis_tvalid,
        dslot_valid,
        cslot_valid,
        space_cells,
        free_count,
        ev_pkt_out,
        ev_crc_bad,
        ev_incomplete,
        ev_headless
      }
  ))
  else $error("gsf_reasm_chk: output is X");

  beat_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |-> !$isunknown(
      {m_axis_tdata, m_axis_tkeep, m_axis_tlast, m_axis_tid, m_axis_tuser}
  ))
  else $error("gsf_reasm_chk: beat is X");

  // ----------------------------------------------------------------------------
  // Handshakes
  // ----------------------------------------------------------------------------
  beat_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tkeep
  ) && $stable(
      m_axis_tlast
  ) && $stable(
      m_axis_tid
  ) && $stable(
      m_axis_tuser
  ))
  else $error("gsf_reasm_chk: beat dropped or changed before tready");

  generate
    for (genvar bank = 0; bank < 2; bank++) begin : g_bank
      crc_read_stable :
      assert property (@(posedge clk) disable iff (!rst_n)
          crc_rd_valid[bank] && !crc_rd_ready[bank] |=> crc_rd_valid[bank] && $stable(
          crc_rd_slot[bank*`GSF_SLOT_W+:`GSF_SLOT_W]
      ))
      else $error("gsf_reasm_chk: CRC read on bank %0d withdrawn or changed", bank);
    end
  endgenerate

  // Writes, six cycles of patience and one rival reader bound every wait
  localparam integer READ_WAIT_MAX = 24;

  int crc_wait[2];
  int out_wait;

  always @(posedge clk) begin
    if (!rst_n) begin
      crc_wait <= '{0, 0};
      out_wait <= 0;
    end else begin
      for (int bank = 0; bank < 2; bank++)
        crc_wait[bank] <= (crc_rd_valid[bank] && !crc_rd_ready[bank]) ? crc_wait[bank] + 1 : 0;
      out_wait <= (out_rd_valid && !out_rd_ready) ? out_wait + 1 : 0;
    end
  end

  read_wait_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      (crc_wait[0] <= READ_WAIT_MAX) && (crc_wait[1] <= READ_WAIT_MAX) && (out_wait <= READ_WAIT_MAX))
  else $error("gsf_reasm_chk: a buffer read waited more than %0d cycles", READ_WAIT_MAX);

  out_read_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_rd_valid && !out_rd_ready |=> out_rd_valid && $stable(
      out_rd_slot
  ) && $stable(
      out_rd_half
  ))
  else $error("gsf_reasm_chk: output read withdrawn or changed");

  closed_until_init :
  assert property (@(posedge clk) disable iff (!rst_n)
      !init_done |-> !s_rel_ready && !drop_ready && !m_axis_tvalid && (dslot_valid == '0) &&
      (cslot_valid == '0))
  else $error("gsf_reasm_chk: transfer before initialization ended");

  // A data slot is given only in the cycle after its request, and the
  // receiver takes it without a reply
  dslot_answer_asked :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |->
      (dslot_valid & ~$past(dslot_req)) == '0)
  else $error("gsf_reasm_chk: data slot given without a request");

  cslot_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (cslot_pop & ~cslot_valid) == '0)
  else $error("gsf_reasm_chk: control slot popped while none offered");

  // ----------------------------------------------------------------------------
  // Beats
  // ----------------------------------------------------------------------------
  keep_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid |-> m_axis_tkeep != 8'h00 && ((m_axis_tkeep & (m_axis_tkeep + 8'h01)) == 8'h00))
  else $error("gsf_reasm_chk: tkeep %h not contiguous from bit 0", m_axis_tkeep);

  keep_full_inside :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && !m_axis_tlast |-> m_axis_tkeep == 8'hFF)
  else $error("gsf_reasm_chk: partial beat before tlast");

  logic       in_packet;
  logic [8:0] packet_flow;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_packet <= 1'b0;
    end else if (m_axis_tvalid && m_axis_tready) begin
      in_packet   <= !m_axis_tlast;
      packet_flow <= {m_axis_tid, m_axis_tuser};
    end
  end

  flow_constant :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && in_packet |-> {m_axis_tid, m_axis_tuser} == packet_flow)
  else $error("gsf_reasm_chk: tid or tuser changed inside a packet");

  // The event is registered and follows the last beat by one cycle
  packet_counted :
  assert property (@(posedge clk) disable iff (!rst_n) ev_pkt_out == $past(
      m_axis_tvalid && m_axis_tready && m_axis_tlast
  ))
  else $error("gsf_reasm_chk: PKT_OUT not one cycle after the last beat");

  // The output read request is chosen a cycle ahead on the assumption that a
  // cell entering the head of an empty queue has no beat in its first cycle
  fresh_head_no_beat :
  assert property (@(posedge clk) disable iff (!rst_n) head_fresh |=> !beat_valid)
  else $error("gsf_reasm_chk: beat from a cell in its first cycle at the queue head");

  // ----------------------------------------------------------------------------
  // Output skid buffer
  // ----------------------------------------------------------------------------
  int skid_held;

  always @(posedge clk) begin
    if (!rst_n) begin
      skid_held <= 0;
    end else begin
      skid_held <= skid_held + int'(beat_valid && beat_ready) - int'(m_axis_tvalid && m_axis_tready);
    end
  end

  // Every beat taken from the cell logic is held until the port takes it
  skid_no_loss :
  assert property (@(posedge clk) disable iff (!rst_n)
      skid_held == int'(m_axis_tvalid) + int'(skid_full) && skid_held <= 2)
  else $error("gsf_reasm_chk: output holds %0d beats, flags show otherwise", skid_held);

  skid_ready_registered :
  assert property (@(posedge clk) disable iff (!rst_n) beat_ready == !skid_full)
  else $error("gsf_reasm_chk: beat ready not from the skid flag");

  skid_full_behind_output :
  assert property (@(posedge clk) disable iff (!rst_n) skid_full |-> m_axis_tvalid)
  else $error("gsf_reasm_chk: skid entry held while the output is empty");

  // ----------------------------------------------------------------------------
  // Slots
  // ----------------------------------------------------------------------------
  free_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) init_done |-> free_count <= DATA_SLOTS)
  else $error("gsf_reasm_chk: %0d free data slots, more than exist", free_count);

  space_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) space_cells <= 2'd2)
  else $error("gsf_reasm_chk: space_cells above two");

  list_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) list_count <= DATA_SLOTS)
  else $error("gsf_reasm_chk: output list longer than the data pool");

  generate
    for (genvar link = 0; link < LINKS; link++) begin : g_link
      data_slot_range :
      assert property (@(posedge clk) disable iff (!rst_n)
          dslot_valid[link] |-> dslot[link*`GSF_SLOT_W+:`GSF_SLOT_W] >= `GSF_CTRL_SLOTS &&
          dslot[link*`GSF_SLOT_W+:`GSF_SLOT_W] < EBUF_CELLS)
      else $error("gsf_reasm_chk: data slot outside the data pool");

      ctrl_slot_range :
      assert property (@(posedge clk) disable iff (!rst_n)
          cslot_valid[link] |-> cslot[link*`GSF_SLOT_W+:`GSF_SLOT_W] < `GSF_CTRL_SLOTS)
      else $error("gsf_reasm_chk: control slot outside the control pool");

      for (genvar other = link + 1; other < LINKS; other++) begin : g_other
        data_slot_unique :
        assert property (@(posedge clk) disable iff (!rst_n)
            dslot_valid[link] && dslot_valid[other] |->
            dslot[link*`GSF_SLOT_W+:`GSF_SLOT_W] != dslot[other*`GSF_SLOT_W+:`GSF_SLOT_W])
        else $error("gsf_reasm_chk: one data slot offered to two links");

        ctrl_slot_unique :
        assert property (@(posedge clk) disable iff (!rst_n)
            cslot_valid[link] && cslot_valid[other] |->
            cslot[link*`GSF_SLOT_W+:`GSF_SLOT_W] != cslot[other*`GSF_SLOT_W+:`GSF_SLOT_W])
        else $error("gsf_reasm_chk: one control slot offered to two links");
      end
    end
  endgenerate

  // The link RAM macro returns undefined data for a read of the address
  // written in the same cycle
  link_read_write_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_rd_req && link_wr_req |-> link_rd_slot != link_wr_slot)
  else $error("gsf_reasm_chk: link RAM slot %0d read and written in one cycle", link_rd_slot);

  splice_room :
  assert property (@(posedge clk) disable iff (!rst_n) !(splice_push && splice_full))
  else $error("gsf_reasm_chk: completed packet pushed into a full splice FIFO");

  discard_room :
  assert property (@(posedge clk) disable iff (!rst_n) !(disc_push && disc_full))
  else $error("gsf_reasm_chk: discard pushed into a full discard FIFO");

  queue_order :
  assert property (@(posedge clk) disable iff (!rst_n) queue_valid != 2'b10)
  else $error("gsf_reasm_chk: output cell queue has a hole");

  // ----------------------------------------------------------------------------
  // Discards
  // ----------------------------------------------------------------------------
  drop_crc_bad :
  cover property (@(posedge clk) disable iff (!rst_n) ev_crc_bad);

  drop_incomplete :
  cover property (@(posedge clk) disable iff (!rst_n) ev_incomplete);

  drop_headless :
  cover property (@(posedge clk) disable iff (!rst_n) ev_headless);

  // ----------------------------------------------------------------------------
  // Reassembly table rows
  // ----------------------------------------------------------------------------
  // Flow states as held in the reassembly RAM word: a tainted packet is open
  localparam logic [1:0] FLOW_IDLE = 2'd0;
  localparam logic [1:0] FLOW_DISCARD = 2'd2;

  logic row_cell;
  logic row_marker;
  logic flow_open;
  logic flow_idle;
  logic flow_discard;

  assign row_cell     = row_valid && !row_lost && !row_drop;
  assign row_marker   = row_valid && row_lost;
  assign flow_open    = row_state[0];
  assign flow_idle    = (row_state == FLOW_IDLE);
  assign flow_discard = (row_state == FLOW_DISCARD);

  reasm_first_no_packet :
  cover property (@(posedge clk) disable iff (!rst_n) row_cell && row_first && flow_idle);

  reasm_first_packet_open :
  cover property (@(posedge clk) disable iff (!rst_n) row_cell && row_first && flow_open && !row_merge);

  reasm_other_packet_open :
  cover property (@(posedge clk) disable iff (!rst_n) row_cell && !row_first && flow_open);

  reasm_other_no_packet :
  cover property (@(posedge clk) disable iff (!rst_n) row_cell && !row_first && flow_idle);

  reasm_other_discarding :
  cover property (@(posedge clk) disable iff (!rst_n) row_cell && !row_first && flow_discard);

  reasm_first_discarding :
  cover property (@(posedge clk) disable iff (!rst_n) row_cell && row_first && flow_discard);

  reasm_lost_packet_open :
  cover property (@(posedge clk) disable iff (!rst_n) row_marker && flow_open);

  reasm_lost_no_packet :
  cover property (@(posedge clk) disable iff (!rst_n) row_marker && flow_idle);

  reasm_lost_discarding :
  cover property (@(posedge clk) disable iff (!rst_n) row_marker && flow_discard);

  reasm_broken_first_packet_open :
  cover property (@(posedge clk) disable iff (!rst_n) row_merge);

  reasm_drop_discarding :
  cover property (@(posedge clk) disable iff (!rst_n) row_valid && row_drop && flow_discard);

  // A lost marker behind a resync discard of its run must count nothing
  drop_keeps_discarding :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_valid && row_drop && flow_discard |-> (row_new_state == FLOW_DISCARD))
  else $error("gsf_reasm_chk: a resync discard ended the discard of a lost run");

endmodule
