// ============================================================================
// gsf_tb_env.sv
// Nodes, fabric planes, host agents and scoreboard
// ============================================================================
`include "gsf_defs.vh"

`ifdef GSF_TB_LARGE
`define GSF_TB_DUT gsf_top_large
`else
`define GSF_TB_DUT gsf_top_small
`endif

module gsf_tb_env #(
    parameter int NODES = 1
) (
    input logic clk
);

  import gsf_tb_pkg::*;

  // ----------------------------------------------------------------------------
  // Build
  // ----------------------------------------------------------------------------
`ifdef GSF_TB_LARGE
  localparam int LINKS = 6;
  localparam int BUILD_NODES = 64;
  localparam int BUILD_CLASSES = 8;
  localparam int INIT_CYCLES = 4096;
  localparam int IBUF_CELLS = 2048;
`else
  localparam int LINKS = 4;
  localparam int BUILD_NODES = 16;
  localparam int BUILD_CLASSES = 4;
  localparam int INIT_CYCLES = 2048;
  localparam int IBUF_CELLS = 1024;
`endif
  localparam int PORTS = NODES * LINKS;

  // ----------------------------------------------------------------------------
  // Register offsets
  // ----------------------------------------------------------------------------
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_VERSION = 12'h004;
  localparam logic [11:0] REG_BUILD = 12'h008;
  localparam logic [11:0] REG_CTRL = 12'h010;
  localparam logic [11:0] REG_NODE_ID = 12'h014;
  localparam logic [11:0] REG_STATUS = 12'h018;
  localparam logic [11:0] REG_PEER_PRESENT_LO = 12'h020;
  localparam logic [11:0] REG_PEER_PRESENT_HI = 12'h024;
  localparam logic [11:0] REG_PEER_RESYNC_LO = 12'h028;
  localparam logic [11:0] REG_PEER_RESYNC_HI = 12'h02C;
  localparam logic [11:0] REG_IBUF_FREE = 12'h030;
  localparam logic [11:0] REG_EBUF_FREE = 12'h034;
  localparam logic [11:0] REG_EBUF_UNRESERVED = 12'h038;
  localparam logic [11:0] REG_LINK_ENABLE = 12'h040;
  localparam logic [11:0] REG_LINK_STATUS = 12'h060;
  localparam logic [11:0] REG_INT_STATUS = 12'h080;
  localparam logic [11:0] REG_INT_ENABLE = 12'h084;
  localparam logic [11:0] REG_SHAPER_RATE = 12'h0B4;
  localparam logic [11:0] REG_LOSS_TIMEOUT = 12'h0C8;
  localparam logic [11:0] REG_VOQ_SEL = 12'h100;
  localparam logic [11:0] REG_VOQ_DATA = 12'h104;
  localparam logic [11:0] REG_VOQ_OCC = 12'h108;
  localparam logic [11:0] REG_VOQ_CMD = 12'h10C;
  localparam logic [11:0] REG_NODE_CNT = 12'h400;
  localparam logic [11:0] REG_LINK_CNT = 12'h500;

  // ----------------------------------------------------------------------------
  // Node identifiers and fabric map
  // ----------------------------------------------------------------------------
  function automatic logic [5:0] id_of(input int node);
    return 6'((node * 5 + 3) % BUILD_NODES);
  endfunction

  function automatic logic [35:0] port_nodes();
    logic [35:0] map;
    map = 36'd0;
    for (int node = 0; node < NODES; node++) map[6*node+:6] = id_of(node);
    return map;
  endfunction

  localparam logic [35:0] PORT_NODES = port_nodes();

  // ----------------------------------------------------------------------------
  // Test controls
  // ----------------------------------------------------------------------------
  longint                  cycle;
  logic   [          31:0] payload_seed;
  logic   [     NODES-1:0] node_rst_n;
  logic   [     PORTS-1:0] link_alive;
  logic   [  16*PORTS-1:0] link_delay;
  logic   [  16*PORTS-1:0] link_delay_up;
  logic   [  16*PORTS-1:0] tx_stall;
  logic   [  16*PORTS-1:0] rx_gap;
  logic   [  16*NODES-1:0] src_gap;
  logic   [  16*NODES-1:0] sink_stall;
  logic   [     PORTS-1:0] fe_corrupt_rx;
  logic   [     PORTS-1:0] fe_corrupt_tx;
  logic   [     PORTS-1:0] fe_corrupt_lcw;
  logic   [  16*PORTS-1:0] fe_corrupt_rx_permille;
  logic   [  16*PORTS-1:0] fe_corrupt_tx_permille;
  logic   [     PORTS-1:0] fe_lose_nak_tx;
  logic   [     PORTS-1:0] fe_lose_nak_rx;
  logic   [     PORTS-1:0] fe_limit_hold;
  logic   [          31:0] fe_ctrl_match;
  logic   [     PORTS-1:0] fe_ctrl_discard;
  logic   [     PORTS-1:0] fe_ctrl_seen;
  logic   [     PORTS-1:0] fe_ctrl_discarded;
  logic   [     PORTS-1:0] tx_hold;
  logic   [     PORTS-1:0] tx_held;
  logic   [FC_W*PORTS-1:0] fe_counters;
  logic   [     LINKS-1:0] fe_overflow;
  logic   [          63:0] fe_hook_data;
  logic   [          63:0] fe_hook_entry;
  logic   [  64*LINKS-1:0] fe_hook_hits;
  logic   [  32*LINKS-1:0] fe_hook_held;
  int                      errors;
  int                      delay_step;
  logic                    apb_dead;
  logic                    loss_permitted;
  logic                    latency_sample;
  logic   [     NODES-1:0] node_enabled;
  logic   [     PORTS-1:0] link_alive_reg;
  int                      plane_from    [PORTS];
  int                      plane_to      [PORTS];
  logic   [     8*200-1:0] first_message;
  logic   [     NODES-1:0] idle_request;
  int                      window_leak   [NODES];

  // Output packets of sources that the testbench plays, kept from the scoreboard
  logic   [          63:0] scripted_sources;
  int                      scripted_out  [NODES];
  int                      scripted_bad  [NODES];

  // One output packet per node may carry bit errors that a test placed
  int                      corrupt_id    [NODES];
  int                      corrupt_bits  [NODES];
  int                      corrupt_seen  [NODES];

  // Port index of (node, link) in the plane-major fabric vectors
  function automatic int fabric_port(input int node, input int link);
    return link * NODES + node;
  endfunction

  // ----------------------------------------------------------------------------
  // Node ports
  // ----------------------------------------------------------------------------
  logic                s_axis_tvalid [NODES];
  logic                s_axis_tready [NODES];
  logic [        63:0] s_axis_tdata  [NODES];
  logic [         7:0] s_axis_tkeep  [NODES];
  logic                s_axis_tlast  [NODES];
  logic [         5:0] s_axis_tdest  [NODES];
  logic [         2:0] s_axis_tuser  [NODES];
  logic                m_axis_tvalid [NODES];
  logic                m_axis_tready [NODES];
  logic [        63:0] m_axis_tdata  [NODES];
  logic [         7:0] m_axis_tkeep  [NODES];
  logic                m_axis_tlast  [NODES];
  logic [         5:0] m_axis_tid    [NODES];
  logic [         2:0] m_axis_tuser  [NODES];
  logic                apb_psel      [NODES];
  logic                apb_penable   [NODES];
  logic                apb_pwrite    [NODES];
  logic [        11:0] apb_paddr     [NODES];
  logic [        31:0] apb_pwdata    [NODES];
  logic [         3:0] apb_pstrb     [NODES];
  logic [        31:0] apb_prdata    [NODES];
  logic                apb_pready    [NODES];
  logic                apb_pslverr   [NODES];
  logic                irq           [NODES];
  logic [32*LINKS-1:0] pcs_tx_data   [NODES];
  logic [   LINKS-1:0] pcs_tx_ctl    [NODES];
  logic [   LINKS-1:0] pcs_tx_ready  [NODES];
  logic [32*LINKS-1:0] pcs_rx_data   [NODES];
  logic [   LINKS-1:0] pcs_rx_ctl    [NODES];
  logic [   LINKS-1:0] pcs_rx_valid  [NODES];
  logic [   LINKS-1:0] pcs_lane_up   [NODES];

  // Host agent hand-offs
  logic                src_push      [NODES];
  logic [        31:0] src_push_id   [NODES];
  logic [        15:0] src_push_len  [NODES];
  logic [         5:0] src_push_dest [NODES];
  logic [         2:0] src_push_class[NODES];
  logic                src_done      [NODES];
  logic [        31:0] src_done_id   [NODES];
  logic                src_abort     [NODES];
  logic [        31:0] src_abort_id  [NODES];
  logic                src_start     [NODES];
  logic [        31:0] src_queued    [NODES];
  logic                sink_valid    [NODES];
  logic [        31:0] sink_id       [NODES];
  logic [        31:0] sink_length   [NODES];
  logic [         5:0] sink_tid      [NODES];
  logic [         2:0] sink_tuser    [NODES];
  logic                sink_ok       [NODES];
  logic [        31:0] sink_errors   [NODES];
  logic [        31:0] sink_bit_errors[NODES];
  logic [        63:0] sink_bytes    [NODES];

  // Fabric side, plane-major
  logic [   PORTS-1:0] fe_rx_valid;
  logic [   PORTS-1:0] fe_rx_ctl;
  logic [32*PORTS-1:0] fe_rx_data;
  logic [   PORTS-1:0] fe_tx_ready;
  logic [   PORTS-1:0] fe_tx_valid;
  logic [   PORTS-1:0] fe_tx_ctl;
  logic [32*PORTS-1:0] fe_tx_data;
  logic [   PORTS-1:0] fe_link_up;

  gsf_tb_sb #(
      .NODES        (NODES),
      .BUILD_NODES  (BUILD_NODES),
      .BUILD_CLASSES(BUILD_CLASSES)
  ) u_sb (
      .clk(clk)
  );

  for (genvar node = 0; node < NODES; node++) begin : g_node
    `GSF_TB_DUT u_dut (
        .clk          (clk),
        .rst_n        (node_rst_n[node]),
        .s_axis_tvalid(s_axis_tvalid[node]),
        .s_axis_tready(s_axis_tready[node]),
        .s_axis_tdata (s_axis_tdata[node]),
        .s_axis_tkeep (s_axis_tkeep[node]),
        .s_axis_tlast (s_axis_tlast[node]),
        .s_axis_tdest (s_axis_tdest[node]),
        .s_axis_tuser (s_axis_tuser[node]),
        .m_axis_tvalid(m_axis_tvalid[node]),
        .m_axis_tready(m_axis_tready[node]),
        .m_axis_tdata (m_axis_tdata[node]),
        .m_axis_tkeep (m_axis_tkeep[node]),
        .m_axis_tlast (m_axis_tlast[node]),
        .m_axis_tid   (m_axis_tid[node]),
        .m_axis_tuser (m_axis_tuser[node]),
        .s_apb_psel   (apb_psel[node]),
        .s_apb_penable(apb_penable[node]),
        .s_apb_pwrite (apb_pwrite[node]),
        .s_apb_paddr  (apb_paddr[node]),
        .s_apb_pwdata (apb_pwdata[node]),
        .s_apb_pstrb  (apb_pstrb[node]),
        .s_apb_pprot  (3'd0),
        .s_apb_prdata (apb_prdata[node]),
        .s_apb_pready (apb_pready[node]),
        .s_apb_pslverr(apb_pslverr[node]),
        .irq          (irq[node]),
        .pcs_tx_data  (pcs_tx_data[node]),
        .pcs_tx_ctl   (pcs_tx_ctl[node]),
        .pcs_tx_ready (pcs_tx_ready[node]),
        .pcs_rx_data  (pcs_rx_data[node]),
        .pcs_rx_ctl   (pcs_rx_ctl[node]),
        .pcs_rx_valid (pcs_rx_valid[node]),
        .pcs_lane_up  (pcs_lane_up[node])
    );

    gsf_tb_axis_src #(
        .SEED(32'h5EED_0000 + node)
    ) u_src (
        .clk          (clk),
        .rst_n        (node_rst_n[node]),
        .payload_seed (payload_seed),
        .gap_permille (src_gap[16*node+:16]),
        .push         (src_push[node]),
        .push_id      (src_push_id[node]),
        .push_length  (src_push_len[node]),
        .push_dest    (src_push_dest[node]),
        .push_class   (src_push_class[node]),
        .s_axis_tvalid(s_axis_tvalid[node]),
        .s_axis_tready(s_axis_tready[node]),
        .s_axis_tdata (s_axis_tdata[node]),
        .s_axis_tkeep (s_axis_tkeep[node]),
        .s_axis_tlast (s_axis_tlast[node]),
        .s_axis_tdest (s_axis_tdest[node]),
        .s_axis_tuser (s_axis_tuser[node]),
        .done_valid   (src_done[node]),
        .done_id      (src_done_id[node]),
        .abort_valid  (src_abort[node]),
        .abort_id     (src_abort_id[node]),
        .start_valid  (src_start[node]),
        .queued       (src_queued[node])
    );

    gsf_tb_axis_sink #(
        .SEED(32'h5111_0000 + node)
    ) u_sink (
        .clk           (clk),
        .rst_n         (node_rst_n[node]),
        .payload_seed  (payload_seed),
        .stall_permille(sink_stall[16*node+:16]),
        .m_axis_tvalid (m_axis_tvalid[node]),
        .m_axis_tready (m_axis_tready[node]),
        .m_axis_tdata  (m_axis_tdata[node]),
        .m_axis_tkeep  (m_axis_tkeep[node]),
        .m_axis_tlast  (m_axis_tlast[node]),
        .m_axis_tid    (m_axis_tid[node]),
        .m_axis_tuser  (m_axis_tuser[node]),
        .packet_valid  (sink_valid[node]),
        .packet_id     (sink_id[node]),
        .packet_length (sink_length[node]),
        .packet_tid    (sink_tid[node]),
        .packet_tuser  (sink_tuser[node]),
        .packet_ok     (sink_ok[node]),
        .packet_errors (sink_errors[node]),
        .packet_bit_errors(sink_bit_errors[node]),
        .bytes_out     (sink_bytes[node])
    );

    // Scoreboard hand-off
    always @(posedge clk) begin
      if (src_done[node]) u_sb.accepted(src_done_id[node]);
      if (src_abort[node]) u_sb.aborted(src_abort_id[node]);
      if (sink_valid[node] && scripted_sources[sink_tid[node]]) begin
        scripted_out[node]++;
        if (!sink_ok[node]) scripted_bad[node]++;
      end else if (sink_valid[node] && !sink_ok[node] && int'(sink_id[node]) == corrupt_id[node] &&
          int'(sink_bit_errors[node]) == corrupt_bits[node]) begin
        $display("env: cycle %0d: node %0d packet %0d out with its %0d expected bit errors", cycle,
                 node, corrupt_id[node], corrupt_bits[node]);
        corrupt_seen[node]++;
        u_sb.received(node, sink_id[node], sink_length[node], sink_tid[node], sink_tuser[node],
                      1'b1);
      end else if (sink_valid[node]) begin
        if (!sink_ok[node] && int'(sink_bit_errors[node]) >= 0)
          $display("env: cycle %0d: node %0d packet %0d out with %0d payload bits in error", cycle,
                   node, sink_id[node], sink_bit_errors[node]);
        u_sb.received(node, sink_id[node], sink_length[node], sink_tid[node], sink_tuser[node],
                      sink_ok[node]);
      end
    end

`ifndef GSF_TB_NO_BIND
    // Lost markers at the release port of the node
    int lost_reported;
    initial lost_reported = 0;
    always @(posedge clk) begin
      if (u_dut.u_top.u_reseq.u_gsf_top_order_chk.lost_markers != lost_reported) begin
        lost_reported = u_dut.u_top.u_reseq.u_gsf_top_order_chk.lost_markers;
        if (!loss_permitted)
          fail($sformatf("node %0d declared a flow sequence lost with no error injected", node));
      end
    end

    // Copy of the release latency histogram, taken on request
    int latency_view[1024];
    always @(posedge clk) begin
      if (latency_sample) begin
        for (int index = 0; index < 1024; index++)
          latency_view[index] = u_dut.u_top.u_reseq.u_gsf_top_order_chk.latency_histogram[index];
      end
    end

    // Slot places and reservations once the node is idle
    always @(posedge clk) begin
      string report;
      if (idle_request[node]) begin
        report = u_dut.u_top.u_gsf_top_slots_chk.idle_report(window_leak[node]);
        if (report != "") fail($sformatf("node %0d slot accounting at idle:%0s", node, report));
      end
    end
`endif

    for (genvar link = 0; link < LINKS; link++) begin : g_link
      localparam int PORT = link * NODES + node;
      logic pcs_ready;
      logic cell_start;

      assign pcs_lane_up[node][link] = link_alive[PORT];

      // Transmitter hold at the next cell start
      assign cell_start = pcs_tx_ctl[node][link] &&
          (pcs_tx_data[node][32*link+:8] == `GSF_K_DATA ||
           pcs_tx_data[node][32*link+:8] == `GSF_K_CTRL);
      assign tx_held[PORT] = tx_hold[PORT] && cell_start;
      assign pcs_tx_ready[node][link] = pcs_ready && !tx_held[PORT];

      gsf_tb_pcs #(
          .LATENCY(4),
          .SEED   (32'h9C50_0000 + 16 * node + link)
      ) u_up (
          .clk           (clk),
          .lane_up       (link_alive[PORT]),
          .in_valid      (!tx_held[PORT]),
          .in_ctl        (pcs_tx_ctl[node][link]),
          .in_data       (pcs_tx_data[node][32*link+:32]),
          .extra_delay   (link_delay_up[16*PORT+:16]),
          .stall_permille(tx_stall[16*PORT+:16]),
          .ready         (pcs_ready),
          .out_valid     (fe_rx_valid[PORT]),
          .out_ctl       (fe_rx_ctl[PORT]),
          .out_data      (fe_rx_data[32*PORT+:32])
      );

      gsf_tb_pcs #(
          .LATENCY(4),
          .SEED   (32'h9C51_0000 + 16 * node + link)
      ) u_down (
          .clk           (clk),
          .lane_up       (link_alive[PORT]),
          .in_valid      (fe_tx_valid[PORT]),
          .in_ctl        (fe_tx_ctl[PORT]),
          .in_data       (fe_tx_data[32*PORT+:32]),
          .extra_delay   (link_delay[16*PORT+:16]),
          .stall_permille(rx_gap[16*PORT+:16]),
          .ready         (fe_tx_ready[PORT]),
          .out_valid     (pcs_rx_valid[node][link]),
          .out_ctl       (pcs_rx_ctl[node][link]),
          .out_data      (pcs_rx_data[node][32*link+:32])
      );
    end
  end

  // ----------------------------------------------------------------------------
  // Fabric planes
  // ----------------------------------------------------------------------------
  for (genvar link = 0; link < LINKS; link++) begin : g_plane
    gsf_tb_fe #(
        .PORTS     (NODES),
        .PLANE     (3'(link)),
        .PORT_NODES(PORT_NODES),
        .SEED      (32'hFE00_0000 + link)
    ) u_fe (
        .clk                (clk),
        .enable             (link_alive[NODES*link+:NODES]),
        .rx_valid           (fe_rx_valid[NODES*link+:NODES]),
        .rx_ctl             (fe_rx_ctl[NODES*link+:NODES]),
        .rx_data            (fe_rx_data[32*NODES*link+:32*NODES]),
        .tx_ready           (fe_tx_ready[NODES*link+:NODES]),
        .tx_valid           (fe_tx_valid[NODES*link+:NODES]),
        .tx_ctl             (fe_tx_ctl[NODES*link+:NODES]),
        .tx_data            (fe_tx_data[32*NODES*link+:32*NODES]),
        .link_up            (fe_link_up[NODES*link+:NODES]),
        .corrupt_rx_pulse   (fe_corrupt_rx[NODES*link+:NODES]),
        .corrupt_tx_pulse   (fe_corrupt_tx[NODES*link+:NODES]),
        .corrupt_lcw_pulse  (fe_corrupt_lcw[NODES*link+:NODES]),
        .corrupt_rx_permille(fe_corrupt_rx_permille[16*NODES*link+:16*NODES]),
        .corrupt_tx_permille(fe_corrupt_tx_permille[16*NODES*link+:16*NODES]),
        .lose_nak_tx_pulse  (fe_lose_nak_tx[NODES*link+:NODES]),
        .lose_nak_rx_pulse  (fe_lose_nak_rx[NODES*link+:NODES]),
        .limit_hold         (fe_limit_hold[NODES*link+:NODES]),
        .hook_data          (fe_hook_data),
        .hook_entry         (fe_hook_entry),
        .hook_hits          (fe_hook_hits[64*link+:64]),
        .hook_held          (fe_hook_held[32*link+:32]),
        .ctrl_match         (fe_ctrl_match),
        .ctrl_discard       (fe_ctrl_discard[NODES*link+:NODES]),
        .ctrl_seen          (fe_ctrl_seen[NODES*link+:NODES]),
        .ctrl_discarded     (fe_ctrl_discarded[NODES*link+:NODES]),
        .counters           (fe_counters[FC_W*NODES*link+:FC_W*NODES]),
        .overflow           (fe_overflow[link])
    );

    // Data cells accepted by the plane, per flow and per port in each direction
    always @(posedge clk) begin
      logic [511:0] frame;
      int           dest;
      for (int port = 0; port < NODES; port++) begin
        if (u_fe.cell_out_valid[port]) begin
          frame = u_fe.cell_out[512*port+:512];
          if (frame[`GSF_HDR_DELIM] == `GSF_K_DATA) begin
            dest = u_sb.dest_index(frame[`GSF_HDR_DEST]);
            u_sb.cell_sent(u_sb.dest_index(frame[`GSF_HDR_SRC]), dest, int'(frame[`GSF_HDR_CLASS]));
            plane_from[link*NODES+port]++;
            if (dest >= 0) plane_to[link*NODES+dest]++;
          end
        end
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Start-up state
  // ----------------------------------------------------------------------------
  initial begin
    cycle = 0;
    errors = 0;
    apb_dead = 1'b0;
    loss_permitted = 1'b0;
    node_enabled = '0;
    link_alive_reg = '1;
    for (int port = 0; port < PORTS; port++) begin
      plane_from[port] = 0;
      plane_to[port]   = 0;
    end
    latency_sample = 1'b0;
    idle_request = '0;
    scripted_sources = 64'd0;
    if (!$value$plusargs("seed=%d", payload_seed)) payload_seed = 32'd1;
    if (!$value$plusargs("link_delay_step=%d", delay_step)) delay_step = 0;
    node_rst_n = '0;
    link_alive = '1;
    for (int port = 0; port < PORTS; port++)
    link_delay[16*port+:16] = 16'((port / NODES) * delay_step);
    link_delay_up = '0;
    tx_stall = '0;
    rx_gap = '0;
    src_gap = '0;
    sink_stall = '0;
    fe_corrupt_rx = '0;
    fe_corrupt_tx = '0;
    fe_corrupt_lcw = '0;
    fe_corrupt_rx_permille = '0;
    fe_corrupt_tx_permille = '0;
    fe_lose_nak_tx = '0;
    fe_lose_nak_rx = '0;
    fe_limit_hold = '0;
    fe_hook_data = 64'd0;
    fe_hook_entry = 64'd0;
    fe_ctrl_match = 32'd0;
    fe_ctrl_discard = '0;
    tx_hold = '0;
    for (int node = 0; node < NODES; node++) begin
      apb_psel[node] = 1'b0;
      apb_penable[node] = 1'b0;
      apb_pwrite[node] = 1'b0;
      apb_paddr[node] = 12'd0;
      apb_pwdata[node] = 32'd0;
      apb_pstrb[node] = 4'd0;
      src_push[node] = 1'b0;
      src_push_id[node] = 32'd0;
      src_push_len[node] = 16'd0;
      src_push_dest[node] = 6'd0;
      src_push_class[node] = 3'd0;
      window_leak[node] = 0;
      scripted_out[node] = 0;
      scripted_bad[node] = 0;
      corrupt_id[node] = -1;
      corrupt_bits[node] = 0;
      corrupt_seen[node] = 0;
    end
  end

  always @(posedge clk) cycle++;

  // ----------------------------------------------------------------------------
  // Loss permission
  // ----------------------------------------------------------------------------
  task automatic permit_loss(input string reason);
    if (!loss_permitted) $display("env: cycle %0d: losses permitted from here (%0s)", cycle, reason);
    loss_permitted = 1'b1;
  endtask

  // A lane lost while its link is up can strand cells, and so can a node reset once enabled
  always @(posedge clk) begin
    for (int port = 0; port < PORTS; port++) begin
      if (link_alive_reg[port] && !link_alive[port] && fe_link_up[port])
        permit_loss($sformatf("lane of node %0d link %0d lost", port % NODES, port / NODES));
    end
    link_alive_reg <= link_alive;
  end

  task automatic fail(input string message);
    if (errors == 0) $sformat(first_message, "%0s", message);
    errors++;
    if (errors <= 20) $display("env: cycle %0d: %s", cycle, message);
  endtask

  task automatic sample_latency();
    latency_sample <= 1'b1;
    @(posedge clk);
    latency_sample <= 1'b0;
    @(posedge clk);
  endtask

  task automatic wait_cycles(input int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // ----------------------------------------------------------------------------
  // APB driver
  // ----------------------------------------------------------------------------
  task automatic apb_access(input int node, input logic write, input logic [11:0] address,
                            input logic [31:0] wdata, input logic [3:0] strobe,
                            output logic [31:0] rdata, output logic slverr);
    int waited;
    apb_psel[node] <= 1'b1;
    apb_penable[node] <= 1'b0;
    apb_pwrite[node] <= write;
    apb_paddr[node] <= address;
    apb_pwdata[node] <= write ? wdata : 32'd0;
    apb_pstrb[node] <= write ? strobe : 4'd0;
    @(posedge clk);
    apb_penable[node] <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!apb_pready[node] && waited < 16);
    if (!apb_pready[node]) begin
      apb_dead = 1'b1;
      fail($sformatf("node %0d APB access to 0x%03h got no pready", node, address));
    end
    rdata  = apb_prdata[node];
    slverr = apb_pslverr[node];
    apb_psel[node] <= 1'b0;
    apb_penable[node] <= 1'b0;
    apb_pwrite[node] <= 1'b0;
  endtask

  task automatic apb_write(input int node, input logic [11:0] address, input logic [31:0] data);
    logic [31:0] rdata;
    logic        slverr;
    apb_access(node, 1'b1, address, data, 4'hF, rdata, slverr);
    if (slverr) fail($sformatf("node %0d APB write to 0x%03h got pslverr", node, address));
  endtask

  task automatic apb_read(input int node, input logic [11:0] address, output logic [31:0] data);
    logic slverr;
    apb_access(node, 1'b0, address, 32'd0, 4'd0, data, slverr);
    if (slverr) fail($sformatf("node %0d APB read of 0x%03h got pslverr", node, address));
  endtask

  task automatic apb_expect(input int node, input logic [11:0] address, input logic [31:0] expected,
                            input logic [31:0] mask);
    logic [31:0] data;
    apb_read(node, address, data);
    if ((data & mask) !== (expected & mask))
      fail($sformatf(
           "node %0d register 0x%03h reads 0x%08h, expected 0x%08h",
           node,
           address,
           data,
           expected & mask
           ));
  endtask

  task automatic read_counter(input int node, input logic [11:0] address, output int value);
    logic [31:0] data;
    apb_read(node, address, data);
    value = data;
  endtask

  task automatic wait_voq_idle(input int node);
    logic [31:0] data;
    int          polls;
    polls = 0;
    do begin
      apb_read(node, REG_VOQ_CMD, data);
      polls++;
    end while (data[31] && polls < 64 && !apb_dead);
    if (data[31]) fail($sformatf("node %0d: VOQ_CMD.BUSY still set", node));
  endtask

  // ----------------------------------------------------------------------------
  // Reset and start
  // ----------------------------------------------------------------------------
  task automatic reset_assert(input int node);
    if (node_enabled[node]) permit_loss($sformatf("node %0d reset", node));
    node_enabled[node] = 1'b0;
    node_rst_n[node] <= 1'b0;
  endtask

  task automatic reset_release(input int node);
    node_rst_n[node] <= 1'b1;
  endtask

  task automatic reset_node(input int node, input int cycles);
    reset_assert(node);
    wait_cycles(cycles);
    reset_release(node);
  endtask

  task automatic wait_init_done(input int node);
    logic [31:0] status;
    int          polls;
    polls = 0;
    do begin
      apb_read(node, REG_STATUS, status);
      polls++;
    end while (!status[0] && polls < INIT_CYCLES && !apb_dead);
    if (!status[0]) fail($sformatf("node %0d: STATUS.INIT_DONE not set", node));
  endtask

  function automatic logic [63:0] present_mask();
    logic [63:0] mask;
    mask = 64'd0;
    for (int node = 0; node < NODES; node++) mask[id_of(node)] = 1'b1;
    return mask;
  endfunction

  // Program and enable a node once its initialization has ended
  task automatic node_program(input int node, input logic [LINKS-1:0] links);
    logic [63:0] mask;
    mask = present_mask();
    apb_write(node, REG_NODE_ID, {26'd0, id_of(node)});
    apb_write(node, REG_PEER_PRESENT_LO, mask[31:0]);
    apb_write(node, REG_PEER_PRESENT_HI, mask[63:32]);
    apb_write(node, REG_LINK_ENABLE, 32'(links));
    apb_write(node, REG_CTRL, 32'd1);
    node_enabled[node] = 1'b1;
  endtask

  task automatic node_start(input int node);
    wait_init_done(node);
    node_program(node, '1);
  endtask

  task automatic wait_links_up(input int node, input logic [LINKS-1:0] links, input int cycles);
    logic [31:0] status;
    logic [LINKS-1:0] up;
    int waited;
    waited = 0;
    do begin
      up = '0;
      for (int link = 0; link < LINKS; link++) begin
        if (links[link]) begin
          apb_read(node, REG_LINK_STATUS + 12'(4 * link), status);
          up[link] = status[2:0] == `GSF_LINK_UP;
        end
      end
      waited += 4 * LINKS;
    end while ((up & links) != links && waited < cycles && !apb_dead);
    if ((up & links) != links) begin
      for (int link = 0; link < LINKS; link++) begin
        apb_read(node, REG_LINK_STATUS + 12'(4 * link), status);
        $display("env: node %0d LINK_STATUS%0d 0x%08h", node, link, status);
      end
      fail($sformatf("node %0d: links 0x%0h up of 0x%0h", node, up, links));
    end
  endtask

  task automatic wait_resync_done(input int node, input int cycles);
    logic [31:0] low;
    logic [31:0] high;
    int waited;
    waited = 0;
    do begin
      apb_read(node, REG_PEER_RESYNC_LO, low);
      apb_read(node, REG_PEER_RESYNC_HI, high);
      waited += 8;
    end while ((low != 0 || high != 0) && waited < cycles && !apb_dead);
    if (low != 0 || high != 0)
      fail($sformatf("node %0d: resync still running with 0x%08h%08h", node, high, low));
  endtask

  // Full bring-up of every node from reset
  task automatic bring_up_all();
    for (int node = 0; node < NODES; node++) reset_assert(node);
    wait_cycles(8);
    for (int node = 0; node < NODES; node++) reset_release(node);
    for (int node = 0; node < NODES; node++) node_start(node);
    for (int node = 0; node < NODES; node++) wait_links_up(node, '1, 20000);
    for (int node = 0; node < NODES; node++) wait_resync_done(node, 40000);
  endtask

  // ----------------------------------------------------------------------------
  // Traffic
  // ----------------------------------------------------------------------------
  task automatic send_to_id(input int source, input logic [5:0] tdest,
                            input logic [2:0] class_index, input int length);
    int id;
    u_sb.create(source, tdest, class_index, length, id);
    src_push[source] <= 1'b1;
    src_push_id[source] <= 32'(id);
    src_push_len[source] <= 16'(length);
    src_push_dest[source] <= tdest;
    src_push_class[source] <= class_index;
    @(posedge clk);
    src_push[source] <= 1'b0;
  endtask

  task automatic send(input int source, input int dest, input int class_index, input int length);
    send_to_id(source, id_of(dest), 3'(class_index), length);
  endtask

  function automatic int queued_total();
    int total;
    total = 0;
    for (int node = 0; node < NODES; node++) total += src_queued[node];
    return total;
  endfunction

  // Wait until every expected packet has left, then a quiet period for extras
  task automatic drain(input int cycles);
    int waited;
    int earlier;
    waited = 0;
    while ((u_sb.outstanding() > 0 || queued_total() > 0) && waited < cycles) begin
      wait_cycles(64);
      waited += 64;
    end

    // Packets that may be lost leave no count to wait for, so wait while they still move
    earlier = u_sb.pending() + 1;
    while (u_sb.pending() > 0 && u_sb.pending() < earlier && waited < cycles) begin
      earlier = u_sb.pending();
      wait_cycles(20000);
      waited += 20000;
    end
    wait_cycles(2000);
  endtask

  // ----------------------------------------------------------------------------
  // End-of-test checks
  // ----------------------------------------------------------------------------
  task automatic check_node_counters(input int node, input logic lossless);
    int value;
    read_counter(node, REG_NODE_CNT + 12'(4 * `GSF_EV_DROP_RUNT), value);
    if (value != u_sb.expect_runt[node])
      fail($sformatf("node %0d DROP_RUNT %0d, expected %0d", node, value, u_sb.expect_runt[node]));
    read_counter(node, REG_NODE_CNT + 12'(4 * `GSF_EV_DROP_GIANT), value);
    if (value != u_sb.expect_giant[node])
      fail($sformatf("node %0d DROP_GIANT %0d, expected %0d", node, value, u_sb.expect_giant[node]
           ));
    read_counter(node, REG_NODE_CNT + 12'(4 * `GSF_EV_DROP_DEST), value);
    if (value != u_sb.expect_dest[node])
      fail($sformatf("node %0d DROP_DEST %0d, expected %0d", node, value, u_sb.expect_dest[node]));
    read_counter(node, REG_NODE_CNT + 12'(4 * `GSF_EV_PKT_IN), value);
    if (value < u_sb.expect_pkt_in[node] ||
        value > u_sb.expect_pkt_in[node] + u_sb.may_lose_in[node] + u_sb.may_refuse_in[node])
      fail($sformatf(
           "node %0d PKT_IN %0d, expected %0d to %0d",
           node,
           value,
           u_sb.expect_pkt_in[node],
           u_sb.expect_pkt_in[node] + u_sb.may_lose_in[node] + u_sb.may_refuse_in[node]
           ));
    read_counter(node, REG_NODE_CNT + 12'(4 * `GSF_EV_PKT_OUT), value);
    if (value != u_sb.delivered[node])
      fail($sformatf("node %0d PKT_OUT %0d, delivered %0d", node, value, u_sb.delivered[node]));
    if (lossless) begin
      read_counter(node, REG_NODE_CNT + 12'(4 * `GSF_EV_DROP_REFUSED), value);
      if (value != 0) fail($sformatf("node %0d DROP_REFUSED %0d", node, value));
      read_counter(node, REG_NODE_CNT + 12'(4 * `GSF_EV_DROP_NOBUF), value);
      if (value != 0) fail($sformatf("node %0d DROP_NOBUF %0d", node, value));
      for (int event_index = `GSF_EV_CRC_BAD; event_index <= `GSF_EV_LOST; event_index++) begin
        read_counter(node, REG_NODE_CNT + 12'(4 * event_index), value);
        if (value != 0)
          fail($sformatf("node %0d node event %0d counted %0d", node, event_index, value));
      end
      read_counter(node, REG_NODE_CNT + 12'(4 * `GSF_EV_WRITE_LATE), value);
      if (value != 0) fail($sformatf("node %0d WRITE_LATE %0d", node, value));
      for (int link = 0; link < LINKS; link++) begin
        read_counter(node, REG_LINK_CNT + 12'(64 * link + 4 * `GSF_LEV_UNDERRUN), value);
        if (value != 0) fail($sformatf("node %0d link %0d UNDERRUN %0d", node, link, value));
        read_counter(node, REG_LINK_CNT + 12'(64 * link + 4 * `GSF_LEV_NO_SLOT), value);
        if (value != 0) fail($sformatf("node %0d link %0d NO_SLOT %0d", node, link, value));
        read_counter(node, REG_LINK_CNT + 12'(64 * link + 4 * `GSF_LEV_CELL_LOST), value);
        if (value != 0) fail($sformatf("node %0d link %0d CELL_LOST %0d", node, link, value));
      end
    end
  endtask

  // LOST counts only once an error that can strand a cell was injected
  task automatic check_losses(input int node);
    int value;
    read_counter(node, REG_NODE_CNT + 12'(4 * `GSF_EV_LOST), value);
    if (value != 0 && !loss_permitted)
      fail($sformatf("node %0d LOST %0d with no error injected", node, value));
  endtask

  // Every slot and every reservation must be back once the node is idle,
  // except slots stranded by a window RAM error
  task automatic check_idle_space(input int node);
    int data_slots;
    data_slots = IBUF_CELLS - `GSF_CTRL_SLOTS;
    apb_expect(node, REG_IBUF_FREE, 32'(data_slots), 32'h0000_0FFF);
    apb_expect(node, REG_EBUF_FREE, 32'(data_slots - window_leak[node]), 32'h0000_0FFF);
    apb_expect(node, REG_EBUF_UNRESERVED, 32'(data_slots - window_leak[node]), 32'h0000_0FFF);
    idle_request[node] <= 1'b1;
    @(posedge clk);
    idle_request[node] <= 1'b0;
    @(posedge clk);
  endtask

  // No error interrupt cause in a clean run (resync and end of initialization aside)
  task automatic check_clean_interrupts(input int node);
    logic [31:0] status;
    int          value;
    apb_expect(node, REG_INT_STATUS, 32'd0, 32'h0003_3F3F);
    apb_read(node, REG_INT_STATUS, status);
    if (status[10] || status[11]) begin
      for (int source = 0; source < `GSF_ECC_COUNT; source++) begin
        read_counter(node, 12'h720 + 12'(4 * source), value);
        if (value != 0)
          $display("env: node %0d ECC_UNCORR source %0d counts %0d", node, source, value);
        read_counter(node, 12'h740 + 12'(4 * source), value);
        if (value != 0)
          $display("env: node %0d ECC_REPAIR source %0d counts %0d", node, source, value);
      end
    end
  endtask

  // Link counters of the node against what the fabric element injected
  task automatic check_link_counters(input int node);
    int value;
    int port;
    for (int link = 0; link < LINKS; link++) begin
      port = fabric_port(node, link);
      read_counter(node, REG_LINK_CNT + 12'(64 * link + 4 * `GSF_LEV_CRC_ERR), value);
      if (value != fe_count(port, FC_INJ_TX))
        fail($sformatf(
             "node %0d link %0d CRC_ERR %0d, fabric corrupted %0d",
             node,
             link,
             value,
             fe_count(
                 port, FC_INJ_TX
             )
             ));
      read_counter(node, REG_LINK_CNT + 12'(64 * link + 4 * `GSF_LEV_LCW_ERR), value);
      if (value != fe_count(port, FC_INJ_LCW))
        fail($sformatf(
             "node %0d link %0d LCW_ERR %0d, fabric corrupted %0d LCWs",
             node,
             link,
             value,
             fe_count(
                 port, FC_INJ_LCW
             )
             ));
      read_counter(node, REG_LINK_CNT + 12'(64 * link + 4 * `GSF_LEV_CELL_RX), value);
      if (value != fe_count(port, FC_TX_NEW))
        fail($sformatf(
             "node %0d link %0d CELL_RX %0d, fabric sent %0d new cells",
             node,
             link,
             value,
             fe_count(
                 port, FC_TX_NEW
             )
             ));
      read_counter(node, REG_LINK_CNT + 12'(64 * link + 4 * `GSF_LEV_CELL_TX), value);
      if (value != fe_count(port, FC_RX_CELL))
        fail($sformatf(
             "node %0d link %0d CELL_TX %0d, fabric accepted %0d",
             node,
             link,
             value,
             fe_count(
                 port, FC_RX_CELL
             )
             ));
    end
  endtask

  function automatic int fe_count(input int port, input int index);
    return fe_counters[FC_W*port+32*index+:32];
  endfunction

  // Hook hits and held cells summed over the planes
  function automatic int hook_data_hits();
    int total;
    total = 0;
    for (int link = 0; link < LINKS; link++) total += int'(fe_hook_hits[64*link+:32]);
    return total;
  endfunction

  function automatic int hook_entry_hits();
    int total;
    total = 0;
    for (int link = 0; link < LINKS; link++) total += int'(fe_hook_hits[64*link+32+:32]);
    return total;
  endfunction

  function automatic int hook_held();
    int total;
    total = 0;
    for (int link = 0; link < LINKS; link++) total += int'(fe_hook_held[32*link+:32]);
    return total;
  endfunction

  task automatic check_fabric();
    for (int link = 0; link < LINKS; link++) begin
      if (fe_overflow[link]) fail($sformatf("fabric plane %0d queue overflow", link));
    end
    for (int port = 0; port < PORTS; port++) begin
      if (fe_count(port, FC_RX_LCW_ERR) != 0)
        fail($sformatf("fabric port %0d saw %0d bad LCWs", port, fe_count(port, FC_RX_LCW_ERR)));
    end
  endtask

  task automatic report_fabric();
    for (int port = 0; port < PORTS; port++) begin
      $display(
          "env: plane %0d node %0d: rx %0d crc %0d seq %0d framing %0d new %0d resent %0d replays %0d nak tx/rx %0d/%0d dropped %0d ups %0d",
          port / NODES, port % NODES, fe_count(port, FC_RX_CELL), fe_count(port, FC_RX_CRC),
          fe_count(port, FC_RX_SEQ), fe_count(port, FC_FRAMING), fe_count(port, FC_TX_NEW),
          fe_count(port, FC_TX_RESENT), fe_count(port, FC_TX_REPLAY), fe_count(port, FC_NAK_TX),
          fe_count(port, FC_NAK_RX), fe_count(port, FC_DROPPED), fe_count(port, FC_LINK_UP));
    end
  endtask

endmodule
