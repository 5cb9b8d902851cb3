// ============================================================================
// gsf_spray_chk.sv
// Bound checker for the spray unit
// ============================================================================
`include "gsf_defs.vh"

module gsf_spray_chk #(
    parameter NODES = 16,
    parameter LINKS = 4
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic [            LINKS-1:0] link_admit,
    input logic [NODES*`GSF_MASK_W-1:0] peer_mask,
    input logic                         s_data_valid,
    input logic                         s_data_ready,
    input logic [     `GSF_IDESC_W-1:0] s_data_desc,
    input logic                         s_ctrl_valid,
    input logic                         s_ctrl_ready,
    input logic [     `GSF_IDESC_W-1:0] s_ctrl_desc,
    input logic                         s_back_valid,
    input logic                         s_back_ready,
    input logic [     `GSF_IDESC_W-1:0] s_back_desc,
    input logic [            LINKS-1:0] m_tx_valid,
    input logic [            LINKS-1:0] m_tx_ready,
    input logic [     `GSF_IDESC_W-1:0] m_tx_desc,
    input logic                         m_free_valid,
    input logic                         m_free_ready,
    input logic [      `GSF_SLOT_W-1:0] m_free_slot,
    input logic                         m_free_ctrl,
    input logic [          LINKS*5-1:0] tx_start_wait,
    input logic [     `GSF_IDESC_W-1:0] out_desc,
    input logic                         out_valid,
    input logic                         data_held,
    input logic [     `GSF_IDESC_W-1:0] data_held_desc,
    input logic                         ctrl_waiting,
    input logic                         back_waiting
);

  localparam MW = `GSF_MASK_W;

  wire [`GSF_NODE_W-1:0] tx_dest = m_tx_desc[`GSF_ID_DEST];
  logic [NODES*MW-1:0] mask_before;

  always_ff @(posedge clk) mask_before <= peer_mask;

  // ----------------------------------------------------------------------------
  // Handshakes
  // ----------------------------------------------------------------------------
  controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        s_data_valid,
        s_data_ready,
        s_ctrl_valid,
        s_ctrl_ready,
        s_back_valid,
        s_back_ready,
        m_tx_valid,
        m_tx_ready
      }
  ))
  else $error("gsf_spray_chk: control signal is X");

  one_link :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(m_tx_valid))
  else $error("gsf_spray_chk: descriptor offered to several links");

  tx_desc_known :
  assert property (@(posedge clk) disable iff (!rst_n) (m_tx_valid != 0) |-> !$isunknown(m_tx_desc))
  else $error("gsf_spray_chk: m_tx_desc is X");

  // A descriptor is only withdrawn from a link that left admission
  tx_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((m_tx_valid & ~m_tx_ready & link_admit) != 0)
      |=> (m_tx_valid == $past(
      m_tx_valid
  )) && $stable(
      m_tx_desc
  ))
  else $error("gsf_spray_chk: m_tx dropped or changed before ready");

  data_in_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_data_valid && !s_data_ready |=> s_data_valid && $stable(
      s_data_desc
  ))
  else $error("gsf_spray_chk: s_data dropped or changed before ready");

  ctrl_in_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_ctrl_valid && !s_ctrl_ready |=> s_ctrl_valid && $stable(
      s_ctrl_desc
  ))
  else $error("gsf_spray_chk: s_ctrl dropped or changed before ready");

  back_in_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_back_valid && !s_back_ready |=> s_back_valid && $stable(
      s_back_desc
  ))
  else $error("gsf_spray_chk: s_back dropped or changed before ready");

  free_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_free_valid && !m_free_ready |=> m_free_valid && $stable(
      {m_free_slot, m_free_ctrl}
  ))
  else $error("gsf_spray_chk: m_free dropped or changed before ready");

  free_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({m_free_valid, m_free_ready}))
  else $error("gsf_spray_chk: m_free handshake is X");

  // ----------------------------------------------------------------------------
  // Discards
  // ----------------------------------------------------------------------------
  // A descriptor may use the planes of its destination's mask, and a control
  // cell every plane while that mask is zero
  function automatic logic [LINKS-1:0] planes_of(input logic [NODES*MW-1:0] masks,
                                                 input logic [`GSF_IDESC_W-1:0] desc);
    logic [MW-1:0] row;
    row = masks[desc[`GSF_ID_DEST]*MW+:MW];
    if (desc[`GSF_ID_CTRL] && row[LINKS-1:0] == '0) return '1;
    return row[LINKS-1:0];
  endfunction

  function automatic logic dead(input logic [NODES*MW-1:0] masks, input logic [LINKS-1:0] admit,
                                input logic [`GSF_IDESC_W-1:0] desc);
    return ((planes_of(masks, desc) & admit) == '0) && (!desc[`GSF_ID_CTRL] || admit != '0);
  endfunction

  // A discard follows a cycle in which no admitted link could carry the cell
  logic [LINKS-1:0] admit_before;
  logic             free_before;
  logic             freed_before;

  always_ff @(posedge clk) begin
    admit_before <= link_admit;
    free_before  <= m_free_valid;
    freed_before <= m_free_valid && m_free_ready;
  end

  free_only_dead :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_free_valid && (!free_before || freed_before) |-> dead(
      mask_before, admit_before, out_desc
  ))
  else $error("gsf_spray_chk: descriptor discarded while a link could carry it");

  free_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_free_valid |-> out_valid && (m_free_slot == out_desc[`GSF_ID_SLOT]) &&
      (m_free_ctrl == out_desc[`GSF_ID_CTRL]))
  else $error("gsf_spray_chk: discarded slot is not the held descriptor's");

  // A held data cell whose destination no link reaches never waits while the
  // choice is free, so the data cells behind it are not held up
  dead_not_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      data_held && dead(
      peer_mask, link_admit, data_held_desc
  ) && !out_valid && !ctrl_waiting && !back_waiting |=> !data_held)
  else $error("gsf_spray_chk: data cell for an unreachable destination held");

  discard_data :
  cover property (@(posedge clk) disable iff (!rst_n) m_free_valid && !m_free_ctrl);

  discard_ctrl :
  cover property (@(posedge clk) disable iff (!rst_n) m_free_valid && m_free_ctrl);

  // ----------------------------------------------------------------------------
  // Link choice
  // ----------------------------------------------------------------------------
  genvar i;
  generate
    for (i = 0; i < LINKS; i = i + 1) begin : g_link
      // The offer appears the cycle after the choice, made on a link that
      // was admitted, reachable and able to start within the horizon
      chosen_usable :
      assert property (@(posedge clk) disable iff (!rst_n) m_tx_valid[i] && !($past(
          m_tx_valid[i]
      ) && !$past(
          m_tx_ready[i]
      )) |-> $past(
          link_admit[i]
      ) && $past(
          tx_start_wait[i*5+:5]
      ) <=
      `GSF_SPRAY_HORIZON
      && (mask_before[tx_dest*MW+i] || m_tx_desc[`GSF_ID_CTRL]))
      else $error("gsf_spray_chk: link %0d chosen while unusable", i);
    end
  endgenerate

endmodule
