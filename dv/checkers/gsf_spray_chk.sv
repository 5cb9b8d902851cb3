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
    input logic [          LINKS*5-1:0] tx_start_wait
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
