// ============================================================================
// gsf_tb_top.sv
// System tests over one to six nodes
// ============================================================================
`include "gsf_defs.vh"

`ifndef GSF_TB_NODES
`define GSF_TB_NODES 1
`endif

module gsf_tb_top;

  import gsf_tb_pkg::*;

  localparam int NODES = `GSF_TB_NODES;

  logic               clk;
  logic   [ 8*40-1:0] test_name;
  longint             max_cycles;
  logic   [     31:0] rng;
  longint             stray_ready;
  logic   [NODES-1:0] enabled;
  logic   [NODES-1:0] input_open;
  int                 reset_cycles[NODES];
  int                 packets_override;

  gsf_tb_env #(.NODES(NODES)) u_env (.clk(clk));

`ifdef GSF_TB_LARGE
  localparam int LINKS = 6;
  localparam int CLASSES = 8;
`else
  localparam int LINKS = 4;
  localparam int CLASSES = 4;
`endif

  // ----------------------------------------------------------------------------
  // Clock and watchdog
  // ----------------------------------------------------------------------------
  initial clk = 1'b0;
  always #8 clk = ~clk;

  always @(posedge clk) begin
    if (u_env.cycle >= max_cycles) begin
      u_env.report_fabric();
      $display("TEST FAIL %0s: watchdog after %0d cycles (%0d packets outstanding)", test_name,
               u_env.cycle, u_env.u_sb.outstanding());
      $finish;
    end
  end

  // Packet input must stay closed in reset, in initialization and until
  // enabled. The ready flop takes rst_n itself, so tready may still be high
  // only at the first edge that samples rst_n low. A packet in progress when
  // CTRL.ENABLE is cleared is still taken to its end.
  always @(posedge clk) begin
    for (int node = 0; node < NODES; node++) begin
      if (u_env.s_axis_tready[node] === 1'b1 &&
          (!u_env.node_rst_n[node] ? reset_cycles[node] >= 1 : !enabled[node] && !input_open[node]))
        stray_ready++;
      if (u_env.s_axis_tvalid[node] === 1'b1 && u_env.s_axis_tready[node] === 1'b1)
        input_open[node] = !u_env.s_axis_tlast[node];
      if (!u_env.node_rst_n[node]) input_open[node] = 1'b0;
      reset_cycles[node] = u_env.node_rst_n[node] ? 0 : reset_cycles[node] + 1;
      if (!u_env.node_rst_n[node]) enabled[node] = 1'b0;
      if (u_env.apb_psel[node] && u_env.apb_penable[node] && u_env.apb_pready[node] &&
          u_env.apb_pwrite[node] && u_env.apb_paddr[node] == u_env.REG_CTRL)
        enabled[node] = u_env.apb_pwdata[node][0];
    end
  end

  // ----------------------------------------------------------------------------
  // Helpers
  // ----------------------------------------------------------------------------
  function automatic int random_range(input int low, input int high);
    rng = rand_next(rng);
    return low + int'(rng % (high - low + 1));
  endfunction

  task automatic finish_test();
    int sink_errors;
    sink_errors = 0;
    for (int node = 0; node < NODES; node++)
      sink_errors += u_env.sink_errors[node] - u_env.corrupt_seen[node];
    if (stray_ready != 0)
      u_env.fail($sformatf("s_axis_tready high in %0d cycles of reset or before enable", stray_ready
                 ));
    if (sink_errors != 0)
      u_env.fail($sformatf("%0d output packets with bad contents", sink_errors));
    if (u_env.errors == 0 && u_env.u_sb.errors == 0) begin
      $display("TEST PASS %0s", test_name);
    end else begin
      u_env.report_fabric();
      $display("TEST FAIL %0s: %0d errors, first: %0s", test_name, u_env.errors + u_env.u_sb.errors,
               u_env.u_sb.errors != 0 ? u_env.u_sb.first_message : u_env.first_message);
    end
    $finish;
  endtask

  task automatic end_checks(input logic lossless);
    u_env.u_sb.final_check();
    u_env.check_fabric();
    for (int node = 0; node < NODES; node++) begin
      u_env.check_node_counters(node, lossless);
      u_env.check_idle_space(node);
      if (lossless) u_env.check_clean_interrupts(node);
    end
  endtask

  // After losses: the model, the fabric and the free space once idle
  task automatic end_checks_lossy();
    u_env.wait_cycles(4000);
    u_env.u_sb.final_check();
    u_env.check_fabric();
    for (int node = 0; node < NODES; node++) begin
      u_env.check_idle_space(node);
      u_env.check_losses(node);
    end
  endtask

  // Packet count of a test, shortened by +packets for the slower simulator
  function automatic int packet_count(input int nominal);
    return packets_override > 0 ? packets_override : nominal;
  endfunction

  task automatic report_target(input string name, input real measured, input real target,
                               input logic met);
    $display("TARGET %0s measured=%0.3f target=%0.3f %0s", name, measured, target, met ? "PASS" :
             "MISS");
    if (!met) u_env.fail($sformatf("target %0s missed: %0.3f against %0.3f", name, measured, target));
  endtask

  task automatic random_traffic(input int packets, input int min_length, input int max_length,
                                input logic any_dest);
    for (int index = 0; index < packets; index++) begin
      for (int node = 0; node < NODES; node++) begin
        u_env.send(node, any_dest ? random_range(0, NODES - 1) : node, random_range(0, CLASSES - 1),
                   random_range(min_length, max_length));
      end
    end
  endtask

  // Keep every source busy until the given cycle
  task automatic saturate(input longint end_cycle, input int min_length, input int max_length);
    while (u_env.cycle < end_cycle) begin
      for (int node = 0; node < NODES; node++) begin
        if (u_env.src_queued[node] < 16)
          u_env.send(node, random_range(0, NODES - 1), random_range(0, CLASSES - 1), random_range(
                     min_length, max_length));
      end
      @(posedge clk);
    end
  endtask

  task automatic set_skew(input int node, input int step);
    for (int link = 0; link < LINKS; link++)
      u_env.link_delay[16*u_env.fabric_port(node, link)+:16] = 16'((link * step));
  endtask

`include "dv/top/gsf_tb_tests_rx.svh"

  // ----------------------------------------------------------------------------
  // Tests
  // ----------------------------------------------------------------------------
  task automatic test_one_packet();
    u_env.bring_up_all();
    if (u_env.errors != 0) return;
    u_env.send(0, 0, 0, 200);
    u_env.drain(20000);
    end_checks(1'b1);
  endtask

  task automatic test_random_sizes();
    u_env.bring_up_all();
    if (u_env.errors != 0) return;
    for (int index = 0; index < 60; index++)
      u_env.send(0, 0, random_range(0, CLASSES - 1), random_range(64, 9216));
    u_env.drain(400000);
    end_checks(1'b1);
  endtask

  task automatic test_uniform();
    u_env.bring_up_all();
    if (u_env.errors != 0) return;
    random_traffic(packet_count(100), 64, 1518, 1'b1);
    u_env.drain(400000);
    end_checks(1'b1);
  endtask

  task automatic test_backpressure();
    u_env.bring_up_all();
    if (u_env.errors != 0) return;
    for (int node = 0; node < NODES; node++) begin
      u_env.sink_stall[16*node+:16] = 16'd600;
      u_env.src_gap[16*node+:16] = 16'd500;
    end
    random_traffic(packet_count(80), 64, 2000, 1'b1);
    u_env.drain(600000);
    end_checks(1'b1);
  endtask

  // Seven or more flows of jumbo packets into one egress at once
  task automatic test_jumbo_incast();
    u_env.bring_up_all();
    if (u_env.errors != 0) return;
    for (int round = 0; round < 3; round++) begin
      for (int node = 0; node < NODES; node++) begin
        for (int class_index = 0; class_index < 2; class_index++)
        u_env.send(node, 0, class_index, 9216);
      end
    end
    u_env.drain(800000);
    end_checks(1'b1);
  endtask

  // The shaper is raised to a quarter cell per cycle, because its default of
  // one seventh of a cell is below the 0.25 cells per cycle of this traffic.
  task automatic test_small_back_to_back();
    u_env.bring_up_all();
    if (u_env.errors != 0) return;
    u_env.apb_write(0, u_env.REG_SHAPER_RATE, 32'h0000_4000);
    for (int index = 0; index < 1500; index++) u_env.send(0, 0, 0, 64);
    u_env.drain(200000);
    end_checks(1'b1);
  endtask

  // Reset of one node in mid-traffic, then new traffic must flow
  task automatic test_reset_node(input int victim);
    u_env.bring_up_all();
    if (u_env.errors != 0) return;
    random_traffic(packet_count(30), 64, 3000, 1'b1);
    u_env.wait_cycles(6000);
    u_env.u_sb.mark_in_flight_lossy(victim);
    u_env.reset_assert(victim);
    u_env.wait_cycles(5);
    u_env.u_sb.mark_in_flight_lossy(victim);
    u_env.reset_release(victim);
    u_env.node_start(victim);
    for (int node = 0; node < NODES; node++) begin
      u_env.wait_links_up(node, '1, 20000);
      u_env.wait_resync_done(node, 60000);
    end
    u_env.u_sb.mark_in_flight_lossy(victim);
    random_traffic(packet_count(30), 64, 3000, 1'b1);
    u_env.drain(600000);
    end_checks_lossy();
  endtask

  // APB and AXI transfers in the first cycle after reset and after initialization
  task automatic test_first_cycle();
    logic [31:0] data;
    logic        slverr;
    u_env.reset_assert(0);
    u_env.wait_cycles(4);
    u_env.send(0, 0, 0, 128);
    fork
      u_env.reset_release(0);
      begin
        u_env.apb_access(0, 1'b0, u_env.REG_ID, 32'd0, 4'd0, data, slverr);
        if (data != 32'h4753_4600 || slverr)
          u_env.fail($sformatf("ID read in the first cycle after reset gave 0x%08h", data));
      end
    join
    u_env.apb_expect(0, u_env.REG_VERSION, 32'h0001_0000, 32'hFFFF_FFFF);
    u_env.apb_access(0, 1'b0, 12'h01C, 32'd0, 4'd0, data, slverr);
    if (!slverr || data != 32'd0)
      u_env.fail($sformatf("unmapped read gave pslverr %0b data 0x%08h", slverr, data));
    u_env.apb_access(0, 1'b1, 12'h01C, 32'hFFFF_FFFF, 4'hF, data, slverr);
    if (!slverr) u_env.fail("unmapped write gave no pslverr");
    u_env.wait_init_done(0);
    u_env.apb_access(0, 1'b0, u_env.REG_BUILD, 32'd0, 4'd0, data, slverr);
`ifdef GSF_TB_LARGE
    if (data != 32'h0000_6840 || slverr) u_env.fail($sformatf("BUILD reads 0x%08h", data));
    u_env.apb_expect(0, u_env.REG_IBUF_FREE, 32'd2016, 32'h0000_0FFF);
    u_env.apb_expect(0, u_env.REG_EBUF_FREE, 32'd2016, 32'h0000_0FFF);
`else
    if (data != 32'h0000_4410 || slverr) u_env.fail($sformatf("BUILD reads 0x%08h", data));
    u_env.apb_expect(0, u_env.REG_IBUF_FREE, 32'd992, 32'h0000_0FFF);
    u_env.apb_expect(0, u_env.REG_EBUF_FREE, 32'd992, 32'h0000_0FFF);
`endif
    if (u_env.s_axis_tready[0] !== 1'b0) u_env.fail("s_axis_tready high before CTRL.ENABLE");
    u_env.node_program(0, '1);
    u_env.wait_links_up(0, '1, 20000);
    u_env.send(0, 0, 1, 64);
    u_env.drain(40000);
    end_checks(1'b1);
  endtask

  // Resets of one to five cycles while cells are still in flight inside the
  // node, each with a packet offered at the first edge after it. At that
  // edge the packet and link outputs must be at their reset values, and the
  // packet must wait for the node to be enabled again. With peers, packets
  // that meet the victim before its resyncs end may be lost.
  task automatic test_short_resets();
    int victim;
    victim = NODES > 2 ? 2 : 0;
    u_env.bring_up_all();
    if (u_env.errors != 0) return;
    for (int length = 1; length <= 5; length++) begin
      random_traffic(packet_count(12), 64, 3000, 1'b1);
      while (u_env.src_queued[victim] != 0) @(posedge clk);
      u_env.wait_cycles(random_range(0, 40));

      // Reset, with the next packet pushed at its first edge
      u_env.u_sb.mark_in_flight_lossy(victim);
      u_env.reset_assert(victim);
      u_env.send(victim, victim, 0, 200);
      u_env.wait_cycles(length - 1);
      u_env.reset_release(victim);

      // Outputs seen by the first edge that samples rst_n high
      @(negedge clk);
      if (u_env.s_axis_tready[victim] !== 1'b0)
        u_env.fail($sformatf("s_axis_tready high at the end of a %0d-cycle reset", length));
      if (u_env.m_axis_tvalid[victim] !== 1'b0)
        u_env.fail($sformatf("m_axis_tvalid high at the end of a %0d-cycle reset", length));
      if (u_env.pcs_tx_data[victim] !== '0 || u_env.pcs_tx_ctl[victim] !== '0)
        u_env.fail($sformatf("link word not zero at the end of a %0d-cycle reset", length));

      // Restart
      u_env.node_start(victim);
      for (int node = 0; node < NODES; node++) begin
        u_env.wait_links_up(node, '1, 20000);
        u_env.wait_resync_done(node, 60000);
      end
      if (NODES > 1) u_env.u_sb.mark_in_flight_lossy(victim);
    end
    random_traffic(packet_count(12), 64, 3000, 1'b1);
    u_env.drain(600000);
    end_checks_lossy();
  endtask

  // Every drop cause that the ports can provoke, between good packets
  task automatic test_drops();
    u_env.bring_up_all();
    if (u_env.errors != 0) return;
    for (int index = 0; index < packet_count(50); index++) begin
      case (index % 5)
        1: u_env.send(0, 0, random_range(0, CLASSES - 1), random_range(1, 63));
        2: u_env.send(0, 0, random_range(0, CLASSES - 1), random_range(9217, 9400));
        3: begin
          if (u_env.BUILD_NODES < 64)
            u_env.send_to_id(0, 6'(random_range(u_env.BUILD_NODES, 63)), 3'd0, random_range(64, 500
                             ));
          else u_env.send(0, 0, 0, random_range(64, 500));
        end
        4: begin
          if (CLASSES < 8) u_env.send(0, 0, random_range(CLASSES, 7), random_range(64, 500));
          else u_env.send(0, 0, 7, random_range(64, 500));
        end
        default: u_env.send(0, 0, random_range(0, CLASSES - 1), random_range(64, 2000));
      endcase
    end
    u_env.drain(400000);
    end_checks(1'b1);
  endtask

  // Admission refusal against a small drop threshold, then normal service again
  task automatic test_admission();
    int voq;
    int accepted;
    int refused;
    u_env.bring_up_all();
    if (u_env.errors != 0) return;
    voq = u_env.id_of(0) * CLASSES;
    u_env.apb_write(0, u_env.REG_VOQ_SEL, 32'(voq));
    u_env.apb_write(0, u_env.REG_VOQ_DATA, 32'd4);
    u_env.apb_write(0, u_env.REG_VOQ_CMD, 32'd2);
    u_env.wait_voq_idle(0);
    u_env.apb_write(0, u_env.REG_VOQ_DATA, 32'd0);
    u_env.apb_write(0, u_env.REG_VOQ_CMD, 32'd1);
    u_env.wait_voq_idle(0);
    u_env.apb_expect(0, u_env.REG_VOQ_DATA, 32'd4, 32'h0000_FFFF);
    u_env.u_sb.refusal_allowed = 1'b1;
    for (int index = 0; index < 40; index++) u_env.send(0, 0, 0, 1000);
    u_env.u_sb.refusal_allowed = 1'b0;
    u_env.drain(400000);
    u_env.read_counter(0, u_env.REG_NODE_CNT + 12'(4 * `GSF_EV_PKT_IN), accepted);
    u_env.read_counter(0, u_env.REG_NODE_CNT + 12'(4 * `GSF_EV_DROP_REFUSED), refused);
    $display("admission: %0d accepted, %0d refused", accepted, refused);
    if (accepted + refused != 40 || refused == 0)
      u_env.fail($sformatf("admission: %0d accepted and %0d refused of 40", accepted, refused));
    u_env.apb_write(0, u_env.REG_VOQ_DATA, 32'(u_env.IBUF_CELLS));
    u_env.apb_write(0, u_env.REG_VOQ_CMD, 32'd2);
    u_env.wait_voq_idle(0);
    for (int index = 0; index < 10; index++) u_env.send(0, 0, 0, 1000);
    u_env.drain(200000);
    end_checks_lossy();
  endtask

  // A link dies under traffic, the rest carry on, and the link comes back
  task automatic test_link_death();
    int port;
    logic [31:0] data;
    u_env.bring_up_all();
    if (u_env.errors != 0) return;
    random_traffic(40, 64, 4000, 1'b1);
    u_env.wait_cycles(8000);
    port = u_env.fabric_port(0, 1);
    u_env.u_sb.mark_all_lossy();
    u_env.link_alive[port] = 1'b0;
    u_env.wait_cycles(200);
    u_env.u_sb.mark_all_lossy();
    u_env.apb_read(0, u_env.REG_LINK_STATUS + 12'd4, data);
    if (data[2:0] != `GSF_LINK_DOWN || data[14:12] != 3'd1)
      u_env.fail($sformatf("link 1 status 0x%08h after lane loss", data));
    u_env.apb_read(0, u_env.REG_INT_STATUS, data);
    if (!data[1]) u_env.fail("LINK_DOWN interrupt cause for link 1 not set");
    for (int node = 0; node < NODES; node++) u_env.wait_resync_done(node, 80000);
    u_env.u_sb.mark_all_lossy();
    random_traffic(30, 64, 4000, 1'b1);
    u_env.wait_cycles(3000);
    u_env.link_alive[port] = 1'b1;
    u_env.wait_links_up(0, '1, 20000);
    random_traffic(10, 64, 4000, 1'b1);
    u_env.drain(800000);
    end_checks_lossy();
  endtask

  // Replays while the link is held back by pcs_tx_ready and by link credit
  task automatic test_replay_backpressure();
    u_env.bring_up_all();
    if (u_env.errors != 0) return;
    for (int link = 0; link < LINKS; link++)
      u_env.tx_stall[16*u_env.fabric_port(0, link)+:16] = 16'd300;
    random_traffic(60, 64, 3000, 1'b1);
    for (int round = 0; round < 6; round++) begin
      u_env.wait_cycles(1500);
      u_env.fe_limit_hold[u_env.fabric_port(0, round%LINKS)] = 1'b1;
      u_env.fe_corrupt_rx[u_env.fabric_port(0, round%LINKS)] <= 1'b1;
      @(posedge clk);
      u_env.fe_corrupt_rx[u_env.fabric_port(0, round%LINKS)] <= 1'b0;
      u_env.wait_cycles(300);
      u_env.fe_limit_hold[u_env.fabric_port(0, round%LINKS)] = 1'b0;
    end
    u_env.drain(600000);
    end_checks(1'b1);
    u_env.check_link_counters(0);
  endtask

  // Flow sequence wraparound with 64 cycles of skew between links
  task automatic test_wrap_skew();
    u_env.bring_up_all();
    if (u_env.errors != 0) return;
    for (int node = 0; node < NODES; node++) set_skew(node, 64 / (LINKS - 1) + 1);
    for (int node = 0; node < NODES; node++)
      u_env.link_delay[16*u_env.fabric_port(node, LINKS-1)+:16] = 16'd64;
    for (int index = 0; index < 260; index++) u_env.send(0, 0, 0, 1000);
    u_env.drain(800000);
    end_checks(1'b1);
  endtask

  task automatic test_crc_errors();
    u_env.bring_up_all();
    if (u_env.errors != 0) return;
    for (int port = 0; port < NODES * LINKS; port++) begin
      u_env.fe_corrupt_rx_permille[16*port+:16] = 16'd4;
      u_env.fe_corrupt_tx_permille[16*port+:16] = 16'd4;
    end
    random_traffic(packet_count(60), 64, 3000, 1'b1);
    u_env.wait_cycles(5000);
    u_env.fe_lose_nak_tx[u_env.fabric_port(0, 0)] <= 1'b1;
    u_env.fe_corrupt_rx[u_env.fabric_port(0, 0)]  <= 1'b1;
    @(posedge clk);
    u_env.fe_lose_nak_tx[u_env.fabric_port(0, 0)] <= 1'b0;
    u_env.fe_corrupt_rx[u_env.fabric_port(0, 0)]  <= 1'b0;
    u_env.wait_cycles(3000);
    u_env.fe_lose_nak_rx[u_env.fabric_port(0, 1)] <= 1'b1;
    u_env.fe_corrupt_tx[u_env.fabric_port(0, 1)]  <= 1'b1;
    @(posedge clk);
    u_env.fe_lose_nak_rx[u_env.fabric_port(0, 1)] <= 1'b0;
    u_env.fe_corrupt_tx[u_env.fabric_port(0, 1)]  <= 1'b0;
    repeat (3) begin
      u_env.wait_cycles(500);
      u_env.fe_corrupt_lcw[u_env.fabric_port(NODES-1, 2)] <= 1'b1;
      @(posedge clk);
      u_env.fe_corrupt_lcw[u_env.fabric_port(NODES-1, 2)] <= 1'b0;
    end
    u_env.drain(800000);
    end_checks(1'b1);
    for (int node = 0; node < NODES; node++) u_env.check_link_counters(node);
  endtask

  // Packets lost only at the ingress, by counter, and none inside the fabric
  task automatic check_ingress_drops();
    int accepted;
    int no_buffer;
    int refused;
    int sent_out;
    int total_in;
    int total_out;
    total_in  = 0;
    total_out = 0;
    for (int node = 0; node < NODES; node++) begin
      u_env.read_counter(node, u_env.REG_NODE_CNT + 12'(4 * `GSF_EV_PKT_IN), accepted);
      u_env.read_counter(node, u_env.REG_NODE_CNT + 12'(4 * `GSF_EV_DROP_NOBUF), no_buffer);
      u_env.read_counter(node, u_env.REG_NODE_CNT + 12'(4 * `GSF_EV_DROP_REFUSED), refused);
      u_env.read_counter(node, u_env.REG_NODE_CNT + 12'(4 * `GSF_EV_PKT_OUT), sent_out);
      $display("node %0d: offered %0d, PKT_IN %0d, DROP_NOBUF %0d, DROP_REFUSED %0d, PKT_OUT %0d",
               node, u_env.u_sb.offered[node], accepted, no_buffer, refused, sent_out);
      if (accepted + no_buffer + refused != u_env.u_sb.offered[node])
        u_env.fail($sformatf(
                   "node %0d: %0d packets offered but %0d counted",
                   node,
                   u_env.u_sb.offered[node],
                   accepted + no_buffer + refused
                   ));
      if (sent_out != u_env.u_sb.delivered[node])
        u_env.fail(
            $sformatf(
            "node %0d: PKT_OUT %0d, delivered %0d", node, sent_out, u_env.u_sb.delivered[node]));
      total_in += accepted;
      total_out += sent_out;
    end
    if (total_in != total_out) begin
      for (int node = 0; node < NODES; node++) begin
        for (int event_index = `GSF_EV_CRC_BAD; event_index <= `GSF_EV_LOST; event_index++) begin
          u_env.read_counter(node, u_env.REG_NODE_CNT + 12'(4 * event_index), accepted);
          if (accepted != 0)
            $display("node %0d: node event %0d counts %0d", node, event_index, accepted);
        end
      end
      u_env.fail($sformatf("%0d packets accepted but %0d sent out", total_in, total_out));
    end
  endtask

  // Egress payload rate with one of the links down at every node
  task automatic test_throughput();
    longint start_cycle;
    longint start_bytes [NODES];
    real    rate;
    real    worst;
    for (int node = 0; node < NODES; node++)
      u_env.link_alive[u_env.fabric_port(node, LINKS-1)] = 1'b0;
    for (int node = 0; node < NODES; node++) u_env.reset_assert(node);
    u_env.wait_cycles(8);
    for (int node = 0; node < NODES; node++) u_env.reset_release(node);
    for (int node = 0; node < NODES; node++) u_env.node_start(node);
    for (int node = 0; node < NODES; node++) begin
      u_env.wait_links_up(node, {1'b0, {(LINKS - 1) {1'b1}}}, 20000);
      u_env.wait_resync_done(node, 40000);
    end
    // At full load the ingress buffer may run out, so drops for want of a slot are allowed
    u_env.u_sb.loss_allowed = 1'b1;
    saturate(u_env.cycle + 30000, 64, 1518);
    start_cycle = u_env.cycle;
    for (int node = 0; node < NODES; node++) start_bytes[node] = u_env.sink_bytes[node];
    saturate(u_env.cycle + 100000, 64, 1518);
    worst = 1.0e9;
    for (int node = 0; node < NODES; node++) begin
      rate = real'(u_env.sink_bytes[node] - start_bytes[node]) * 8.0 * 0.064 /
          real'(u_env.cycle - start_cycle);
      $display("throughput: node %0d egress %0.3f Gb/s", node, rate);
      if (rate < worst) worst = rate;
    end
    report_target("throughput_egress_gbps", worst, 0.95 * 4.096, worst >= 0.95 * 4.096);
    u_env.u_sb.loss_allowed = 1'b0;
    u_env.drain(400000);
    end_checks_lossy();
    check_ingress_drops();
  endtask

  // Resequencing latency with 64 cycles of link skew, and the port-to-port figure for reference
  task automatic test_latency();
    int base;
    int skewed;
    int reseq_bins[1024];
    int reseq_count;
    int reseq_p999;
    int seen;
    u_env.bring_up_all();
    if (u_env.errors != 0) return;
    u_env.src_gap[15:0] = 16'd0;
    for (int index = 0; index < 1024; index++) reseq_bins[index] = 0;
    for (int phase = 0; phase < 2; phase++) begin
      if (phase == 1) begin
        set_skew(0, 64 / (LINKS - 1) + 1);
        u_env.link_delay[16*u_env.fabric_port(0, LINKS-1)+:16] = 16'd64;
`ifndef GSF_TB_NO_BIND
        u_env.sample_latency();
        for (int index = 0; index < 1024; index++)
          reseq_bins[index] = -u_env.g_node[0].latency_view[index];
`endif
      end
      u_env.u_sb.latency_reset();
      u_env.u_sb.latency_enable = 1'b1;
      for (int index = 0; index < packet_count(1200); index++) begin
        u_env.send(0, 0, 0, random_range(64, 1518));
        u_env.wait_cycles(random_range(60, 400));
      end
      u_env.drain(200000);
      u_env.u_sb.latency_enable = 1'b0;
      if (phase == 0) base = u_env.u_sb.latency_percentile(9990);
      else skewed = u_env.u_sb.latency_percentile(9990);
      $display("latency: phase %0d port-to-port p50 %0d p99.9 %0d cycles over %0d packets", phase,
               u_env.u_sb.latency_percentile(5000), u_env.u_sb.latency_percentile(9990),
               u_env.u_sb.latency_count);
    end
    $display("MEASURE port_to_port_latency_p999_noskew %0d cycles", base);
    $display("MEASURE port_to_port_latency_p999_skew64 %0d cycles", skewed);
    $display("MEASURE port_to_port_added_latency_p999 %0d cycles", skewed - base);

    // Hand-off to release, every cell of the skewed phase
`ifndef GSF_TB_NO_BIND
    reseq_count = 0;
    u_env.sample_latency();
    for (int index = 0; index < 1024; index++) begin
      reseq_bins[index] += u_env.g_node[0].latency_view[index];
      reseq_count += reseq_bins[index];
    end
    seen = 0;
    reseq_p999 = 1023;
    for (int index = 0; index < 1024; index++) begin
      seen += reseq_bins[index];
      if (seen * 1000 >= reseq_count * 999 && reseq_count > 0) begin
        reseq_p999 = index;
        break;
      end
    end
    $display("latency: %0d cells released with 64 cycles of skew", reseq_count);
    report_target("reseq_latency_p999_cycles", real'(reseq_p999), 96.0, reseq_p999 <= 64 + 32);
`else
    u_env.fail("resequencing latency needs the bound order checker");
`endif
    end_checks(1'b1);
  endtask

  // ----------------------------------------------------------------------------
  // Isolation, fan-in and random traffic
  // ----------------------------------------------------------------------------

  // Every node sends half its port to node 0 and half to the others. Node 0 is
  // shaped to half the port rate, so it is oversubscribed 4:1 while the other
  // egresses run below their rate. The plusargs iso_ready_pct, iso_max_len,
  // iso_shaper_rate, iso_cycles and iso_print change the load for runs
  // outside CI, and their defaults give the CI test.
  task automatic test_isolation();
    longint start_cycle;
    longint start_pair  [NODES];
    longint start_offered;
    longint start_out;
    longint hot_bytes;
    longint offered_bytes;
    longint other_bytes;
    real    share;
    real    deviation;
    real    kept;
    int     voq;
    int     ready_pct;
    int     shaper_rate;
    int     load_cycles;
    int     max_length;
    int     print_step;
    if (!$value$plusargs("iso_ready_pct=%d", ready_pct)) ready_pct = 100;
    if (!$value$plusargs("iso_max_len=%d", max_length)) max_length = 1518;
    if (!$value$plusargs("iso_shaper_rate=%h", shaper_rate)) shaper_rate = 32'h0000_1249;
    if (!$value$plusargs("iso_cycles=%d", load_cycles)) load_cycles = packet_count(120000);
    if (!$value$plusargs("iso_print=%d", print_step)) print_step = 0;
    u_env.bring_up_all();
    if (u_env.errors != 0) return;
    u_env.apb_write(0, u_env.REG_SHAPER_RATE, 32'(shaper_rate));
    if (ready_pct < 100) u_env.sink_stall[15:0] = 16'(10 * (100 - ready_pct));
    voq = u_env.id_of(0) * CLASSES;
    for (int node = 0; node < NODES; node++) begin
      u_env.apb_write(node, u_env.REG_VOQ_SEL, 32'(voq));
      u_env.apb_write(node, u_env.REG_VOQ_DATA, 32'd256);
      u_env.apb_write(node, u_env.REG_VOQ_CMD, 32'd2);
      u_env.wait_voq_idle(node);
    end

    isolation_load(u_env.cycle + 40000, max_length, 0);
    start_cycle = u_env.cycle;
    for (int node = 0; node < NODES; node++) start_pair[node] = u_env.u_sb.pair_bytes[node];
    start_offered = isolation_offered();
    start_out = 0;
    for (int node = 1; node < NODES; node++) start_out += u_env.sink_bytes[node];
    isolation_load(u_env.cycle + load_cycles, max_length, print_step);

    hot_bytes = 0;
    for (int node = 0; node < NODES; node++)
      hot_bytes += u_env.u_sb.pair_bytes[node] - start_pair[node];
    deviation = 0.0;
    for (int node = 0; node < NODES; node++) begin
      share = 100.0 * real'(u_env.u_sb.pair_bytes[node] - start_pair[node]) / real'(hot_bytes);
      $display("isolation: node %0d gets %0.2f%% of node 0 (%0.3f Gb/s)", node, share,
               real'(u_env.u_sb.pair_bytes[node] - start_pair[node]) * 8.0 * 0.064 /
               real'(u_env.cycle - start_cycle));
      if (share - 25.0 > deviation) deviation = share - 25.0;
      if (25.0 - share > deviation) deviation = 25.0 - share;
    end
    offered_bytes = isolation_offered() - start_offered;
    other_bytes = -start_out;
    for (int node = 1; node < NODES; node++) other_bytes += u_env.sink_bytes[node];
    kept = 100.0 * real'(other_bytes) / real'(offered_bytes);
    $display("isolation: other egresses offered %0d bytes, delivered %0d", offered_bytes,
             other_bytes);
    report_target("isolation_share_deviation_pct", deviation, 2.0, deviation <= 2.0);
    report_target("isolation_other_load_pct", kept, 95.0, kept >= 95.0);

    u_env.drain(600000);
    end_checks_lossy();
  endtask

  // Bytes accepted at every source for the egresses other than node 0
  function automatic longint isolation_offered();
    longint total;
    total = 0;
    for (int node = 1; node < NODES; node++) total += u_env.u_sb.offered_bytes[node];
    return total;
  endfunction

  // Cumulative bytes at node 0 per source, every print_step cycles
  task automatic isolation_load(input longint end_cycle, input int max_length,
                                input int print_step);
    int     dest;
    longint from_cycle;
    longint print_cycle;
    string  line;
    from_cycle  = u_env.cycle;
    print_cycle = from_cycle;
    while (u_env.cycle < end_cycle) begin
      if (print_step > 0 && u_env.cycle >= print_cycle) begin
        line = $sformatf("isolation: cycle %0d bytes", u_env.cycle - from_cycle);
        for (int node = 0; node < NODES; node++)
          line = {line, $sformatf(" %0d", u_env.u_sb.pair_bytes[node])};
        $display("%0s", line);
        print_cycle += print_step;
      end

      for (int node = 0; node < NODES; node++) begin
        if (u_env.src_queued[node] < 16) begin
          dest = random_range(0, 2 * NODES - 3);
          if (dest >= NODES - 1) begin
            u_env.u_sb.refusal_allowed = 1'b1;
            u_env.send(node, 0, 0, random_range(64, max_length));
            u_env.u_sb.refusal_allowed = 1'b0;
          end else begin
            u_env.send(node, dest + 1, random_range(0, CLASSES - 1), random_range(64, max_length));
          end
        end
      end
      @(posedge clk);
    end
  endtask

  // Thirteen flows (sources times classes) of 9,216-byte packets into node 0
  task automatic test_jumbo_fanin();
    int flows;
    u_env.bring_up_all();
    if (u_env.errors != 0) return;
    for (int round = 0; round < packet_count(3); round++) begin
      flows = 0;
      for (int class_index = 0; class_index < CLASSES && flows < 13; class_index++) begin
        for (int node = 0; node < NODES && flows < 13; node++) begin
          u_env.send(node, 0, class_index, 9216);
          flows++;
        end
      end
    end
    u_env.drain(1500000);
    end_checks(1'b1);
  endtask

  // Random sizes, destinations and classes with output backpressure and link CRC errors
  task automatic test_random();
    int length;
    u_env.bring_up_all();
    if (u_env.errors != 0) return;
    for (int port = 0; port < NODES * LINKS; port++) begin
      u_env.fe_corrupt_rx_permille[16*port+:16] = 16'd2;
      u_env.fe_corrupt_tx_permille[16*port+:16] = 16'd2;
    end
    for (int phase = 0; phase < 3; phase++) begin
      for (int node = 0; node < NODES; node++) begin
        u_env.sink_stall[16*node+:16] = 16'(random_range(0, 3) * 200);
        u_env.src_gap[16*node+:16] = 16'(random_range(0, 2) * 300);
      end
      for (int index = 0; index < packet_count(40); index++) begin
        for (int node = 0; node < NODES; node++) begin
          case (random_range(0, 9))
            0: length = random_range(1519, 9216);
            1, 2: length = random_range(64, 128);
            default: length = random_range(64, 1518);
          endcase
          u_env.send(node, random_range(0, NODES - 1), random_range(0, CLASSES - 1), length);
        end
      end
      u_env.wait_cycles(random_range(5000, 20000));
    end
    u_env.drain(1500000);
    end_checks(1'b1);
    for (int node = 0; node < NODES; node++) u_env.check_link_counters(node);
  endtask

`include "dv/top/gsf_tb_tests_credit.svh"
`include "dv/top/gsf_tb_tests_link.svh"
`include "dv/top/gsf_tb_tests_review.svh"
`ifndef GSF_TB_NO_BIND
`include "dv/top/gsf_tb_tests_ports.svh"
`include "gsf_tb_tests_ded.svh"
`include "gsf_tb_tests_sched.svh"
`include "gsf_tb_tests_ras.svh"
`include "gsf_tb_tests_cov.svh"
`include "gsf_tb_tests_demand.svh"
`include "gsf_tb_tests_recovery.svh"
`include "gsf_tb_tests_owed.svh"
`include "gsf_tb_tests_takes.svh"
`include "gsf_tb_tests_resync.svh"
`include "gsf_tb_tests_ingress.svh"
`include "gsf_tb_tests_init.svh"
`include "gsf_tb_tests_deadlock.svh"
`include "gsf_tb_tests_reset_counts.svh"
`endif

`ifndef GSF_TB_NO_BIND
  // Assertions start after the second clock edge. Each unit takes its reset
  // from a flop in gsf_top, which holds no value before the first edge, so
  // until then the unit's checkers would see state that no reset has set.
  initial begin
    $assertoff;
    repeat (2) @(posedge clk);
    @(negedge clk);
    $asserton;
  end
`endif

  // ----------------------------------------------------------------------------
  // Selection
  // ----------------------------------------------------------------------------
  initial begin
    stray_ready = 0;
    enabled = '0;
    input_open = '0;
    for (int node = 0; node < NODES; node++) reset_cycles[node] = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "one_packet";
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2000000;
    if (!$value$plusargs("rng=%d", rng)) rng = 32'h0BAD_5EED;
    if (!$value$plusargs("packets=%d", packets_override)) packets_override = 0;
    case (test_name)
      "one_packet": test_one_packet();
      "random_sizes": test_random_sizes();
      "uniform": test_uniform();
      "backpressure": test_backpressure();
      "jumbo_incast": test_jumbo_incast();
      "small_back_to_back": test_small_back_to_back();
      "reset_looped": test_reset_node(0);
      "reset_peer": test_reset_node(NODES > 2 ? 2 : 0);
      "first_cycle": test_first_cycle();
      "short_resets": test_short_resets();
      "drops": test_drops();
      "admission": test_admission();
      "link_death": test_link_death();
      "replay_backpressure": test_replay_backpressure();
      "flush_grant": test_flush_grant();
      "wrap_skew": test_wrap_skew();
      "crc_errors": test_crc_errors();
      "throughput": test_throughput();
      "latency": test_latency();
      "isolation": test_isolation();
      "jumbo_fanin": test_jumbo_fanin();
      "random": test_random();
      "credit_flush_unreserved_return": test_credit_flush_unreserved_return();
      "credit_return_lost": test_credit_return_lost();
      "credit_return_overtakes_cell": test_credit_return_overtakes_cell();
      "credit_return_cell_in_flight": test_credit_return_cell_in_flight();
      "credit_flush_mid_packet": test_credit_flush_mid_packet();
      "credit_return_lost_large_demand": test_credit_return_lost_large_demand();
      "counts_sent": test_counts_sent();
      "ctrl_burst": test_ctrl_burst();
      "link_remove_readmit": test_link_remove_readmit();
      "lane_loss_readmit": test_lane_loss_readmit();
      "reset_peer_access": test_reset_peer_access();
      "malformed_ctrl": test_malformed_ctrl();
      "tx_all_links_start": test_tx_all_links_start();
      "lost_control_cell": test_lost_control_cell();
      "reserve_order": test_reserve_order();
`ifndef GSF_TB_NO_BIND
      "ports_admission_threshold": test_ports_admission_threshold();
      "ports_tready_drops": test_ports_tready_drops();
      "ports_tready_mix": test_ports_tready_mix(packet_count(400));
      "ports_ctrl_malformed": test_ports_ctrl_malformed();
      "ports_short_reset_looped": test_ports_short_reset_looped();
      "ports_short_reset_remote": test_ports_short_reset_remote();
      "ports_unreachable_peer": test_ports_unreachable_peer();
      "ports_accounting_resets": test_ports_accounting_resets(1'b0);
      "ports_accounting_lanes": test_ports_accounting_resets(1'b1);
      "ports_span_after_done": test_ports_span_after_done();
      "ded_free_pointer": test_ded_free_pointer();
      "ded_voq_link": test_ded_voq_link();
      "ded_window": test_ded_window();
      "ded_payload": test_ded_payload();
      "ded_peer_ctl": test_ded_peer_ctl();
      "tx_sched": test_tx_sched();
      "egress_sched": test_egress_sched();
      "shaper_small_burst": test_shaper_small_burst();
      "grant_aging": test_grant_aging();
      "output_bursts": test_output_bursts();
      "ctrl_shed": test_ctrl_shed();
      "ras_scrub": test_ras_scrub();
      "ras_interrupts_link": test_ras_interrupts_link();
      "ras_interrupts_cell": test_ras_interrupts_cell();
      "ras_ded_both_ifree": test_ras_ded_both(RAS_IFREE);
      "ras_ded_both_efree": test_ras_ded_both(RAS_EFREE);
      "ras_reserve_skip": test_ras_reserve_skip();
      "sec_every_ram": test_sec_every_ram();
      "ded_voq_state": test_ded_voq_state();
      "ded_credit_counts": test_ded_credit_counts();
      "ded_replay_entry": test_ded_replay_entry();
      "ded_ebuf": test_ded_ebuf();
      "ded_ebuf_output": test_ded_ebuf_output();
      "ded_reseq_ready": test_ded_reseq_queue(DED_RQ_READY);
      "ded_reseq_run_end": test_ded_reseq_queue(DED_RQ_END);
      "demand_cap": test_demand_cap();
      "shaper_port_rate": test_shaper_port_rate();
      "ded_voq_threshold_data": test_ded_voq_threshold_data();
      "ded_credit_data": test_ded_credit_data();
      "ded_ebuf_output_data": test_ded_ebuf_output_data();
      "ras_efree_unreserved_zero": test_ras_efree_unreserved_zero();
      "ras_efree_owed": test_ras_efree_owed();
      "ded_credit_resync": test_ded_credit_resync();
      "ded_reseq_ready_load": test_ded_reseq_ready_load();
      "ras_efree_two_takes": test_ras_efree_takes(2);
      "ras_efree_third_take": test_ras_efree_takes(3);
      "resync_cells_enable": test_resync_cells_enable();
      "resync_cells_lane_loss": test_resync_cells_lane_loss(0);
      "resync_cells_cross_freeze": test_resync_cells_lane_loss(128);
      "counted_entries_absent": test_counted_entries_absent();
      "counted_entries_toggle": test_counted_entries_toggle();
      "peer_partial_done": test_peer_partial_done();
      "peer_no_state_entry": test_peer_no_state_entry();
      "peer_resync_repeat": test_peer_resync_repeat();
      "peer_reset_open_packet": test_peer_reset_open_packet();
      "admission_back_to_back": test_admission_back_to_back();
      "drop_handover": test_drop_handover();
      "drop_handover_short": test_drop_handover_short();
      "drop_handover_refused": test_drop_handover_refused();
      "unreachable_peer": test_unreachable_peer();
      "reset_edge_phases": test_reset_edge_phases();
      "peer_resync_storm": test_peer_resync_storm();
      "pair_resync_storm": test_pair_resync_storm();
      "ctrl_counts_one_plane": test_ctrl_counts_one_plane(2);
      "ctrl_counts_plane_zero": test_ctrl_counts_one_plane(0);
      "reset_one_edge": test_reset_one_edge();
      "counts_one_plane_peer": test_counts_one_plane_peer();
      "release_last_plane": test_release_last_plane();
      "release_lane_losses": test_release_lane_losses(1'b0);
      "release_all_but_one": test_release_lane_losses(1'b1);
      "all_lanes_loss": test_all_lanes_loss(1'b0);
      "mixed_lanes_loss": test_all_lanes_loss(1'b1);
`endif
      default: u_env.fail($sformatf("unknown test %0s", test_name));
    endcase
    finish_test();
  end

endmodule
