// ============================================================================
// gsf_top_port_chk.sv
// Bound checker for the top-level port protocols
// ============================================================================
`include "gsf_defs.vh"

module gsf_top_port_chk #(
    parameter LINKS = 4
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    s_axis_tvalid,
    input logic                    s_axis_tready,
    input logic [            63:0] s_axis_tdata,
    input logic [             7:0] s_axis_tkeep,
    input logic                    s_axis_tlast,
    input logic [ `GSF_NODE_W-1:0] s_axis_tdest,
    input logic [`GSF_CLASS_W-1:0] s_axis_tuser,
    input logic                    m_axis_tvalid,
    input logic                    m_axis_tready,
    input logic [            63:0] m_axis_tdata,
    input logic [             7:0] m_axis_tkeep,
    input logic                    m_axis_tlast,
    input logic [ `GSF_NODE_W-1:0] m_axis_tid,
    input logic [`GSF_CLASS_W-1:0] m_axis_tuser,
    input logic                    s_apb_psel,
    input logic                    s_apb_penable,
    input logic                    s_apb_pwrite,
    input logic [            11:0] s_apb_paddr,
    input logic [            31:0] s_apb_pwdata,
    input logic [             3:0] s_apb_pstrb,
    input logic [            31:0] s_apb_prdata,
    input logic                    s_apb_pready,
    input logic                    s_apb_pslverr,
    input logic                    irq,
    input logic [    LINKS*32-1:0] pcs_tx_data,
    input logic [       LINKS-1:0] pcs_tx_ctl,
    input logic [       LINKS-1:0] pcs_tx_ready
);

  localparam logic [11:0] REG_CTRL = 12'h010;
  localparam logic [11:0] REG_STATUS = 12'h018;
  localparam logic [11:0] REG_LINK_ENABLE = 12'h040;

  // ----------------------------------------------------------------------------
  // State seen at the ports
  // ----------------------------------------------------------------------------
  logic             in_reset_reg = 1'b0;
  logic             enable_reg;
  logic             s_packet_reg;
  logic             m_packet_reg;
  logic [      5:0] m_tid_reg;
  logic [      2:0] m_tuser_reg;
  logic             ready_seen_reg;
  logic             valid_seen_reg;
  logic [LINKS-1:0] link_enabled_reg;
  logic             apb_done;
  logic             apb_write_done;
  logic             status_read;

  assign apb_done = s_apb_psel && s_apb_penable && s_apb_pready;
  assign apb_write_done = apb_done && s_apb_pwrite;
  assign status_read = apb_done && !s_apb_pwrite && s_apb_paddr[11:2] == REG_STATUS[11:2];

  always_ff @(posedge clk) begin
    in_reset_reg <= !rst_n;
    if (!rst_n) begin
      enable_reg <= 1'b0;
      s_packet_reg <= 1'b0;
      m_packet_reg <= 1'b0;
      ready_seen_reg <= 1'b0;
      valid_seen_reg <= 1'b0;
      link_enabled_reg <= '0;
    end else begin
      if (apb_write_done && s_apb_paddr[11:2] == REG_CTRL[11:2] && s_apb_pstrb[0])
        enable_reg <= s_apb_pwdata[0];
      if (apb_write_done && s_apb_paddr[11:2] == REG_LINK_ENABLE[11:2] && s_apb_pstrb[0])
        link_enabled_reg <= link_enabled_reg | s_apb_pwdata[LINKS-1:0];
      if (s_axis_tvalid && s_axis_tready) s_packet_reg <= !s_axis_tlast;
      if (m_axis_tvalid && m_axis_tready) begin
        m_packet_reg <= !m_axis_tlast;
        m_tid_reg <= m_axis_tid;
        m_tuser_reg <= m_axis_tuser;
      end
      if (s_axis_tready) ready_seen_reg <= 1'b1;
      if (m_axis_tvalid) valid_seen_reg <= 1'b1;
    end
  end

  // ----------------------------------------------------------------------------
  // Outputs held in reset
  // ----------------------------------------------------------------------------
  // Every output flop takes rst_n itself, so the outputs are checked at
  // every edge after one that samples rst_n low. The packet and link
  // outputs are checked at the first edge after reset as well, because their
  // units are still in reset there. The initial value keeps the first edge
  // of a run unchecked.
  reset_s_axis_quiet :
  assert property (@(posedge clk) in_reset_reg |-> !s_axis_tready)
  else $error("gsf_top_port_chk: s_axis_tready high during reset or at its end");

  reset_m_axis_quiet :
  assert property (@(posedge clk) in_reset_reg |-> !m_axis_tvalid)
  else $error("gsf_top_port_chk: m_axis_tvalid high during reset or at its end");

  reset_apb_quiet :
  assert property (@(posedge clk)
      !rst_n && in_reset_reg |-> !s_apb_pready && !s_apb_pslverr && s_apb_prdata == 32'd0)
  else $error("gsf_top_port_chk: APB outputs active during reset");

  reset_irq_quiet :
  assert property (@(posedge clk) !rst_n && in_reset_reg |-> !irq)
  else $error("gsf_top_port_chk: irq high during reset");

  reset_pcs_quiet :
  assert property (@(posedge clk) in_reset_reg |-> pcs_tx_data == '0 && pcs_tx_ctl == '0)
  else
    $error(
        "gsf_top_port_chk: pcs transmit word not zero during reset or at its end (ctl %b data %h)",
        pcs_tx_ctl,
        pcs_tx_data
    );

  // ----------------------------------------------------------------------------
  // Packet input
  // ----------------------------------------------------------------------------
  s_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(s_axis_tvalid))
  else $error("gsf_top_port_chk: s_axis_tvalid unknown");

  s_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(s_axis_tready))
  else $error("gsf_top_port_chk: s_axis_tready unknown");

  s_beat_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_tvalid && !s_axis_tready |=> s_axis_tvalid && $stable(
      s_axis_tdata
  ) && $stable(
      s_axis_tkeep
  ) && $stable(
      s_axis_tlast
  ) && $stable(
      s_axis_tdest
  ) && $stable(
      s_axis_tuser
  ))
  else $error("gsf_top_port_chk: s_axis beat changed before it was taken");

  s_ready_needs_enable :
  assert property (@(posedge clk) disable iff (!rst_n) s_axis_tready |-> enable_reg || s_packet_reg)
  else $error("gsf_top_port_chk: s_axis_tready high with CTRL.ENABLE clear outside a packet");

  s_ready_after_init :
  assert property (@(posedge clk) disable iff (!rst_n)
      status_read && !s_apb_prdata[0] |-> !ready_seen_reg && !s_axis_tready)
  else $error("gsf_top_port_chk: s_axis_tready was high while STATUS.INIT_DONE reads 0");

  // ----------------------------------------------------------------------------
  // Packet output
  // ----------------------------------------------------------------------------
  m_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(m_axis_tvalid))
  else $error("gsf_top_port_chk: m_axis_tvalid unknown");

  m_payload_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |-> !$isunknown(
      {m_axis_tdata, m_axis_tkeep, m_axis_tlast, m_axis_tid, m_axis_tuser}
  ))
  else $error("gsf_top_port_chk: m_axis payload unknown while valid");

  m_beat_held :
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
  else $error("gsf_top_port_chk: m_axis beat changed before it was taken");

  m_keep_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tlast |-> m_axis_tkeep == 8'hFF)
  else $error("gsf_top_port_chk: m_axis_tkeep not all ones before the last beat");

  m_keep_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && m_axis_tlast |->
      m_axis_tkeep != 8'd0 && ((m_axis_tkeep + 8'd1) & m_axis_tkeep) == 8'd0)
  else $error("gsf_top_port_chk: m_axis_tkeep not contiguous on the last beat");

  m_packet_constant :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && m_packet_reg |-> m_axis_tid == m_tid_reg && m_axis_tuser == m_tuser_reg)
  else $error("gsf_top_port_chk: m_axis_tid or m_axis_tuser changed inside a packet");

  m_valid_after_init :
  assert property (@(posedge clk) disable iff (!rst_n)
      status_read && !s_apb_prdata[0] |-> !valid_seen_reg && !m_axis_tvalid)
  else $error("gsf_top_port_chk: m_axis_tvalid was high while STATUS.INIT_DONE reads 0");

  // ----------------------------------------------------------------------------
  // Control port
  // ----------------------------------------------------------------------------
  apb_enable_needs_select :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_penable |-> s_apb_psel)
  else $error("gsf_top_port_chk: penable without psel");

  apb_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_apb_psel && !s_apb_penable |=> s_apb_psel && s_apb_penable)
  else $error("gsf_top_port_chk: setup phase not followed by an access phase");

  apb_access_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_apb_psel && !(s_apb_penable && s_apb_pready) |=> $stable(
      s_apb_paddr
  ) && $stable(
      s_apb_pwrite
  ) && $stable(
      s_apb_pwdata
  ) && $stable(
      s_apb_pstrb
  ))
  else $error("gsf_top_port_chk: APB address or data changed inside a transfer");

  apb_access_ends :
  assert property (@(posedge clk) disable iff (!rst_n) apb_done |=> !s_apb_penable)
  else $error("gsf_top_port_chk: penable held after the transfer completed");

  apb_write_no_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_apb_psel && s_apb_penable && s_apb_pwrite |-> s_apb_pready)
  else $error("gsf_top_port_chk: APB write with a wait state");

  apb_read_two_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_apb_psel && !s_apb_penable && !s_apb_pwrite |=> !s_apb_pready ##1 !s_apb_pready ##1
      s_apb_pready)
  else $error("gsf_top_port_chk: APB read without exactly two wait states");

  apb_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_psel |-> !$isunknown(
      {s_apb_pready, s_apb_pslverr}
  ))
  else $error("gsf_top_port_chk: pready or pslverr unknown");

  apb_rdata_known :
  assert property (@(posedge clk) disable iff (!rst_n) apb_done && !s_apb_pwrite |-> !$isunknown(
      s_apb_prdata
  ))
  else $error("gsf_top_port_chk: prdata unknown in a read access phase");

  irq_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(irq))
  else $error("gsf_top_port_chk: irq unknown");

  // ----------------------------------------------------------------------------
  // Fabric links
  // ----------------------------------------------------------------------------
  for (genvar link = 0; link < LINKS; link++) begin : g_link
    pcs_known :
    assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
        {pcs_tx_ctl[link], pcs_tx_data[32*link+:32]}
    ))
    else $error("gsf_top_port_chk: link %0d transmit word unknown", link);

    pcs_idle_until_enabled :
    assert property (@(posedge clk) disable iff (!rst_n)
        !link_enabled_reg[link] |-> (pcs_tx_ctl[link] ?
        pcs_tx_data[32*link+:8] == `GSF_K_IDLE &&
        pcs_tx_data[32*link+`GSF_IDLE_STATE_LSB+:2] == `GSF_TRAIN_RESET :
        pcs_tx_data[32*link+:32] == 32'd0))
    else $error("gsf_top_port_chk: link %0d left idle reset before LINK_ENABLE", link);

    pcs_word_held :
    assert property (@(posedge clk) disable iff (!rst_n) !pcs_tx_ready[link] |=> $stable(
        pcs_tx_ctl[link]
    ) && $stable(
        pcs_tx_data[32*link+:32]
    ))
    else $error("gsf_top_port_chk: link %0d transmit word changed while not taken", link);
  end

endmodule
