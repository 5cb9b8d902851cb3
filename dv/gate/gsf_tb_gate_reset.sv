// ============================================================================
// gsf_tb_gate_reset.sv
// Netlist reset from unknown state
// ============================================================================
`timescale 1ns / 1ps

module gsf_tb_gate_reset;

  localparam int LINKS        = 4;
  localparam int RESET_CYCLES = 16;
  localparam int SETTLE       = 2;
  localparam int WATCH_CYCLES = 3000;

  logic                clk;
  logic                rst_n;
  logic                s_axis_tready;
  logic                m_axis_tvalid;
  logic [        63:0] m_axis_tdata;
  logic [         7:0] m_axis_tkeep;
  logic                m_axis_tlast;
  logic [         5:0] m_axis_tid;
  logic [         2:0] m_axis_tuser;
  logic [        31:0] s_apb_prdata;
  logic                s_apb_pready;
  logic                s_apb_pslverr;
  logic                irq;
  logic [LINKS*32-1:0] pcs_tx_data;
  logic [   LINKS-1:0] pcs_tx_ctl;

  int                  cycle;
  int                  errors;
  int                  error_lines;
  int                  valid_checked;

  // ----------------------------------------------------------------------------
  // Netlist under test
  // ----------------------------------------------------------------------------
  // Every input is held at a known idle value, so an unknown output can only
  // come from a flop or a RAM that reset does not set
  gsf_top_small u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(1'b0),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (64'd0),
      .s_axis_tkeep (8'd0),
      .s_axis_tlast (1'b0),
      .s_axis_tdest (6'd0),
      .s_axis_tuser (3'd0),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(1'b1),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tid   (m_axis_tid),
      .m_axis_tuser (m_axis_tuser),
      .s_apb_psel   (1'b0),
      .s_apb_penable(1'b0),
      .s_apb_pwrite (1'b0),
      .s_apb_paddr  (12'd0),
      .s_apb_pwdata (32'd0),
      .s_apb_pstrb  (4'd0),
      .s_apb_pprot  (3'd0),
      .s_apb_prdata (s_apb_prdata),
      .s_apb_pready (s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .irq          (irq),
      .pcs_tx_data  (pcs_tx_data),
      .pcs_tx_ctl   (pcs_tx_ctl),
      .pcs_tx_ready ({LINKS{1'b1}}),
      .pcs_rx_data  ({LINKS * 32{1'b0}}),
      .pcs_rx_ctl   ({LINKS{1'b0}}),
      .pcs_rx_valid ({LINKS{1'b0}}),
      .pcs_lane_up  ({LINKS{1'b0}})
  );

  // ----------------------------------------------------------------------------
  // Clock
  // ----------------------------------------------------------------------------
  initial clk = 1'b0;
  always #8 clk = ~clk;

  // ----------------------------------------------------------------------------
  // Checks
  // ----------------------------------------------------------------------------
  task automatic expect_known(input string name, input logic value);
    if ($isunknown(value)) begin
      if (errors < error_lines) $display("ERROR cycle %0d: %0s unknown", cycle, name);
      errors++;
    end
  endtask

  task automatic check_ports();
    expect_known("s_axis_tready", s_axis_tready);
    expect_known("m_axis_tvalid", m_axis_tvalid);
    expect_known("m_axis_tlast", m_axis_tlast);
    expect_known("s_apb_pready", s_apb_pready);
    expect_known("s_apb_pslverr", s_apb_pslverr);
    expect_known("irq", irq);
    for (int link = 0; link < LINKS; link++)
      expect_known($sformatf("pcs_tx_ctl[%0d]", link), pcs_tx_ctl[link]);
  endtask

  // Valid flops of the unit interfaces, listed from the netlist by the runner
  task automatic check_valids();
    valid_checked = 0;
`include "gsf_gate_valids.svh"
  endtask

  // ----------------------------------------------------------------------------
  // Sequence
  // ----------------------------------------------------------------------------
  initial begin
    errors = 0;
    if (!$value$plusargs("error_lines=%d", error_lines)) error_lines = 20;
    rst_n = 1'b0;
    for (cycle = 0; cycle < RESET_CYCLES; cycle++) begin
      @(posedge clk);
      #1;
      if (cycle >= SETTLE) begin
        check_ports();
        check_valids();
      end
    end

    rst_n = 1'b1;
    for (cycle = RESET_CYCLES; cycle < RESET_CYCLES + WATCH_CYCLES; cycle++) begin
      @(posedge clk);
      #1;
      check_ports();
      check_valids();
    end

    $display("gate reset: %0d valid flops and %0d port bits checked for %0d cycles", valid_checked,
             6 + LINKS, WATCH_CYCLES + RESET_CYCLES - SETTLE);
    if (errors == 0) $display("TEST PASS gate_reset");
    else $display("TEST FAIL gate_reset: %0d unknown values", errors);
    $finish;
  end

endmodule
