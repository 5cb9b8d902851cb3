// ============================================================================
// gsf_regs_chk.sv
// Bound checker for the register file and link health
// ============================================================================
`include "gsf_defs.vh"

module gsf_regs_chk #(
    parameter LINKS  = 4,
    parameter VOQ_W  = 6,
    parameter COUNT  = 89,
    parameter PEND_W = 8
) (
    input logic clk,
    input logic rst_n,
    input logic unit_rst_n,

    // APB
    input logic        s_apb_psel,
    input logic        s_apb_penable,
    input logic        s_apb_pwrite,
    input logic [11:0] s_apb_paddr,
    input logic [31:0] s_apb_prdata,
    input logic        s_apb_pready,
    input logic        s_apb_pslverr,
    input logic        irq,

    // Node enable
    input logic cfg_enable,
    input logic cfg_enable_next,

    // VOQ command handshakes
    input logic             flush_valid,
    input logic             flush_ready,
    input logic [VOQ_W-1:0] flush_voq,
    input logic             ind_req_valid,
    input logic             ind_req_ready,
    input logic             ind_req_write,
    input logic [VOQ_W-1:0] ind_req_voq,
    input logic [     15:0] ind_req_wdata,
    input logic             ind_rsp_valid,
    input logic             init_done,

    // Link health
    input logic [LINKS*3-1:0] link_state,
    input logic [  LINKS-1:0] link_admit,
    input logic [  LINKS-1:0] local_mask,
    input logic               resync_all,

    // Internal state
    input logic [             1:0] voq_state,
    input logic [            17:0] int_status,
    input logic [            17:0] int_enable,
    input logic [COUNT*PEND_W-1:0] pend,
    input logic                    cnt_rd_go,
    input logic                    cnt_clr_go
);

  localparam [1:0] VC_RSP = 2'd3;

  // ----------------------------------------------------------------------------
  // APB
  // ----------------------------------------------------------------------------
  apb_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_pready |-> s_apb_psel && s_apb_penable)
  else $error("gsf_regs_chk: pready outside the access phase");

  apb_write_no_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_apb_psel && s_apb_penable && s_apb_pwrite |-> s_apb_pready)
  else $error("gsf_regs_chk: wait state in a write");

  apb_read_two_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_apb_psel && !s_apb_penable && !s_apb_pwrite |=> !s_apb_pready ##1 !s_apb_pready ##1
      s_apb_pready)
  else $error("gsf_regs_chk: a read did not complete after exactly two wait states");

  apb_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_pslverr |-> s_apb_pready)
  else $error("gsf_regs_chk: pslverr without pready");

  apb_data_only_on_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(s_apb_psel && s_apb_penable && !s_apb_pwrite && s_apb_pready) |-> (s_apb_prdata == 32'd0))
  else $error("gsf_regs_chk: prdata not zero outside the completing cycle of a read");

  apb_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {s_apb_prdata, s_apb_pready, s_apb_pslverr, irq}
  ))
  else $error("gsf_regs_chk: unknown APB output or irq");

  // The master side: an access phase follows its setup phase with the same
  // address and direction
  apb_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_apb_psel && !s_apb_penable |=> s_apb_psel && s_apb_penable && $stable(
      s_apb_paddr
  ) && $stable(
      s_apb_pwrite
  ))
  else $error("gsf_regs_chk: APB setup phase not followed by its access phase");

  // The segmenter registers its ready from cfg_enable_next
  enable_next_leads :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> cfg_enable == $past(
      cfg_enable_next
  ))
  else $error("gsf_regs_chk: cfg_enable did not follow cfg_enable_next");

  counter_one_op :
  assert property (@(posedge clk) disable iff (!rst_n) !(cnt_rd_go && cnt_clr_go))
  else $error("gsf_regs_chk: counter read and clear in one cycle");

  // ----------------------------------------------------------------------------
  // Interrupt line
  // ----------------------------------------------------------------------------
  irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(int_status & int_enable))
  else $error("gsf_regs_chk: irq does not follow status and enable");

  // ----------------------------------------------------------------------------
  // VOQ command handshakes
  // ----------------------------------------------------------------------------
  ind_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      ind_req_valid && !ind_req_ready |=> ind_req_valid && $stable(
      {ind_req_write, ind_req_voq, ind_req_wdata}
  ))
  else $error("gsf_regs_chk: ind_req changed before ready");

  flush_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      flush_valid && !flush_ready |=> flush_valid && $stable(
      flush_voq
  ))
  else $error("gsf_regs_chk: flush changed before ready");

  valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({ind_req_valid, flush_valid}))
  else $error("gsf_regs_chk: unknown valid");

  one_command :
  assert property (@(posedge clk) disable iff (!rst_n) !(ind_req_valid && flush_valid))
  else $error("gsf_regs_chk: two VOQ commands at once");

  command_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) (ind_req_valid || flush_valid) |-> init_done)
  else $error("gsf_regs_chk: VOQ command before initialization");

  response_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      unit_rst_n && ind_rsp_valid |-> (voq_state == VC_RSP))
  else $error("gsf_regs_chk: ind_rsp without a request waiting for it");

  // ----------------------------------------------------------------------------
  // Units in reset
  // ----------------------------------------------------------------------------
  // At the first edge after reset the units still show their old state
  units_ignored :
  assert property (@(posedge clk) disable iff (!rst_n)
      !unit_rst_n |=> !init_done && (pend == '0) && (int_status == '0))
  else $error("gsf_regs_chk: a unit output was taken while the units were in reset");

  // ----------------------------------------------------------------------------
  // Link states
  // ----------------------------------------------------------------------------
  generate
    genvar l;
    for (l = 0; l < LINKS; l = l + 1) begin : gen_link
      wire [2:0] state = link_state[l*3+:3];
      logic [2:0] state_past;
      logic past_valid;

      always @(posedge clk) begin
        state_past <= state;
        past_valid <= rst_n;
      end

      state_legal :
      assert property (@(posedge clk) disable iff (!rst_n) state <= `GSF_LINK_DOWN)
      else $error("gsf_regs_chk: link %0d in state %0d", l, state);

      // Moves allowed by the transition table
      wire from_disabled = (state_past == `GSF_LINK_DISABLED) && (state == `GSF_LINK_TRAINING);
      wire from_training = (state_past == `GSF_LINK_TRAINING) && (state != `GSF_LINK_DRAINING);
      wire from_up = (state_past == `GSF_LINK_UP) &&
          ((state == `GSF_LINK_DRAINING) || (state == `GSF_LINK_DOWN));
      wire from_draining = (state_past == `GSF_LINK_DRAINING) &&
          ((state == `GSF_LINK_DISABLED) || (state == `GSF_LINK_DOWN));
      wire from_down = (state_past == `GSF_LINK_DOWN) &&
          ((state == `GSF_LINK_TRAINING) || (state == `GSF_LINK_DISABLED));
      wire move_legal = from_disabled || from_training || from_up || from_draining || from_down;

      transition_legal :
      assert property (@(posedge clk) disable iff (!rst_n)
          past_valid && (state != state_past) |-> move_legal)
      else $error("gsf_regs_chk: link %0d moved from %0d to %0d", l, state_past, state);

      admit_only_up :
      assert property (@(posedge clk) disable iff (!rst_n)
          (link_admit[l] == (state == `GSF_LINK_UP)) && (local_mask[l] == link_admit[l]))
      else $error("gsf_regs_chk: link %0d admit or mask disagrees with its state", l);

      train_needs_init :
      assert property (@(posedge clk) disable iff (!rst_n)
          (state != `GSF_LINK_DISABLED) |-> init_done)
      else $error("gsf_regs_chk: link %0d left disabled before initialization", l);
    end
  endgenerate

  resync_on_down :
  assert property (@(posedge clk) disable iff (!rst_n)
      resync_all |-> (link_state != {LINKS{`GSF_LINK_DISABLED}}))
  else $error("gsf_regs_chk: resync_all with no link leaving service");

  // ----------------------------------------------------------------------------
  // Pending accumulators
  // ----------------------------------------------------------------------------
  // The scan bound keeps every accumulator well below all ones
  generate
    genvar k;
    for (k = 0; k < COUNT; k = k + 1) begin : gen_pend
      pend_headroom :
      assert property (@(posedge clk) disable iff (!rst_n) pend[k*PEND_W+:PEND_W] != {PEND_W{1'b1}})
      else $error("gsf_regs_chk: pending count %0d at its limit", k);
    end
  endgenerate

  // ----------------------------------------------------------------------------
  // Link states
  // ----------------------------------------------------------------------------
  logic [4:0] state_seen;

  always_comb begin
    state_seen = '0;
    for (int link = 0; link < LINKS; link++) begin
      for (int code = 0; code < 5; code++) begin
        if (link_state[3*link+:3] == code[2:0]) state_seen[code] = 1'b1;
      end
    end
  end

  link_disabled :
  cover property (@(posedge clk) disable iff (!rst_n) state_seen[`GSF_LINK_DISABLED]);

  link_training :
  cover property (@(posedge clk) disable iff (!rst_n) state_seen[`GSF_LINK_TRAINING]);

  link_up :
  cover property (@(posedge clk) disable iff (!rst_n) state_seen[`GSF_LINK_UP]);

  link_draining :
  cover property (@(posedge clk) disable iff (!rst_n) state_seen[`GSF_LINK_DRAINING]);

  link_down :
  cover property (@(posedge clk) disable iff (!rst_n) state_seen[`GSF_LINK_DOWN]);

endmodule
