// ============================================================================
// tb_link.sv
// Two nodes of link transmitters and receivers, back to back
// ============================================================================
`include "gsf_defs.vh"

// Node 0 and node 1 each have LINKS transmitters, LINKS receivers and one
// replay RAM. Transmitter k = node * LINKS + link drives a channel into the
// receiver of the same link on the other node. A receiver and the
// transmitter of the same index form a pair, so the link control words of a
// receiver travel on its paired transmitter.
// The model keeps its state in blocking assignments inside clocked blocks,
// and its integer arithmetic is cut to field widths on purpose.
/* verilator lint_off BLKSEQ */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off UNUSEDSIGNAL */
module tb_link;

  localparam LINKS = 4;
  localparam PORTS = 2 * LINKS;
  localparam DW = `GSF_IDESC_W;
  localparam HW = `GSF_HALF_W;
  localparam PW = `GSF_PAYLOAD_W;
  localparam SW = `GSF_SLOT_W;
  localparam QUEUE = 128;
  localparam LINE = 64;
  localparam IN_DATA_SLOTS = 64;
  localparam IN_CTRL_BASE = 64;
  localparam IN_SLOTS = 96;
  localparam EG_DATA_SLOTS = 200;
  localparam EG_CTRL_BASE = 256;
  localparam EG_SLOTS = 320;
  localparam WATCHDOG_CYCLES = 400000;

  // ----------------------------------------------------------------------------
  // Test selection
  // ----------------------------------------------------------------------------
  string         test_name;
  integer        traffic_cycles;
  integer        data_error_rate;
  integer        lcw_error_rate;
  integer        drop_rate;
  integer        uncorr_rate;
  integer        ready_rate;
  integer        credit_cells;
  bit            stress;
  bit            wrap_errors;
  bit            new_only;
  bit            entry_errors;
  integer        entry_hits;
  integer        entry_uncorr;
  integer        leaked;
  bit            timeout_test;
  bit            down_test;
  bit            drain_test;
  bit            reset_test;
  bit            reserved_bits;
  integer        malformed_rate;
  integer        malformed_sent;
  integer        drain_cycle;
  bit            slot_starve;
  bit            credit_replay;

  reg     [15:0] cfg_ack_timer;
  reg     [15:0] cfg_replay_timeout;

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    traffic_cycles     = 12000;
    data_error_rate    = 0;
    lcw_error_rate     = 0;
    drop_rate          = 0;
    uncorr_rate        = 0;
    ready_rate         = 100;
    credit_cells       = 0;
    stress             = 0;
    wrap_errors        = 0;
    new_only           = 0;
    entry_errors       = 0;
    entry_hits         = 0;
    entry_uncorr       = 0;
    leaked             = 0;
    timeout_test       = 0;
    down_test          = 0;
    drain_test         = 0;
    reset_test         = 0;
    reserved_bits      = 0;
    malformed_rate     = 0;
    malformed_sent     = 0;
    drain_cycle        = 1 << 30;
    slot_starve        = 0;
    credit_replay      = 0;
    cfg_ack_timer      = 16'd100;
    cfg_replay_timeout = 16'd400;
    case (test_name)
      "basic":    ;
      "stress":   stress = 1;
      // Without the replay timeout only a NAK can start a replay. Resent
      // cells are not hit, because a second error in one episode is only
      // recovered by the timeout.
      "crc_data": begin
        data_error_rate    = 40;
        new_only           = 1;
        cfg_replay_timeout = 16'd0;
      end
      "crc_lcw": begin
        lcw_error_rate     = 10;
        cfg_replay_timeout = 16'd0;
      end
      "drop": begin
        drop_rate   = 40;
        slot_starve = 1;
      end
      "timeout": begin
        timeout_test  = 1;
        cfg_ack_timer = 16'd60;
      end
      "backpressure": begin
        ready_rate      = 55;
        data_error_rate = 25;
        drop_rate       = 60;
        lcw_error_rate  = 20;
      end
      "credit":   credit_cells = 3;
      // NAKs while the credit is used up, so replays start with no new
      // cell allowed
      "credit_replay": begin
        credit_cells       = 3;
        data_error_rate    = 40;
        new_only           = 1;
        cfg_replay_timeout = 16'd0;
        credit_replay      = 1;
      end
      "rf": begin
        uncorr_rate        = 12;
        cfg_replay_timeout = 16'd0;
      end
      "down":     down_test = 1;
      "drain":    drain_test = 1;
      "reset":    reset_test = 1;
      // Idle words and LCWs carry random reserved bits, which a receiver
      // ignores
      "reserved": reserved_bits = 1;
      // Control cells for another node or with more than 13 entries
      "malformed": malformed_rate = 30;
      // Double-bit errors in replay RAM entries of link 0 of node 0
      "entry_ecc": entry_errors = 1;
      "wrap": begin
        wrap_errors        = 1;
        new_only           = 1;
        cfg_replay_timeout = 16'd0;
      end
      default: begin
        $display("TEST FAIL tb_link: unknown test %0s", test_name);
        $finish;
      end
    endcase
  end

  // ----------------------------------------------------------------------------
  // Clock, reset and watchdog
  // ----------------------------------------------------------------------------
  reg     clk;
  reg     rst_n;
  integer cycle;
  integer failures;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  task automatic fail(input string message);
    failures = failures + 1;
    if (failures <= 20) $display("ERROR cycle %0d: %0s", cycle, message);
  endtask

  initial begin
    cycle    = 0;
    failures = 0;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST FAIL tb_link_%0s: watchdog after %0d cycles", test_name, cycle);
      $finish;
    end
  end

  // ----------------------------------------------------------------------------
  // Reference CRCs, bit serial
  // ----------------------------------------------------------------------------
  function automatic [15:0] ref_crc16(input [15:0] init, input [PW-1:0] bits, input integer count);
    reg [15:0] crc;
    crc = init;
    for (int i = 0; i < count; i++) begin
      if (crc[0] ^ bits[i]) crc = (crc >> 1) ^ 16'h8408;
      else crc = crc >> 1;
    end
    return crc;
  endfunction

  function automatic [7:0] ref_crc8(input [23:0] bits);
    reg [7:0] crc;
    crc = 8'h00;
    for (int i = 0; i < 24; i++) begin
      if (crc[0] ^ bits[i]) crc = (crc >> 1) ^ 8'hE0;
      else crc = crc >> 1;
    end
    return crc;
  endfunction

  // ----------------------------------------------------------------------------
  // Device signals, index k = node * LINKS + link
  // ----------------------------------------------------------------------------
  reg  [              2:0] link_state      [PORTS];
  reg  [              1:0] train_state     [PORTS];

  reg                      s_desc_valid    [PORTS];
  wire                     s_desc_ready    [PORTS];
  reg  [           DW-1:0] s_desc          [PORTS];
  wire [              4:0] start_wait      [PORTS];
  wire                     m_back_valid    [PORTS];
  reg                      m_back_ready    [PORTS];
  wire [           DW-1:0] m_back_desc     [PORTS];
  wire                     buf_rd_valid    [PORTS];
  wire [           SW-1:0] buf_rd_slot     [PORTS];
  wire                     buf_rd_half     [PORTS];
  reg                      buf_rsp_valid   [PORTS];
  reg                      buf_rsp_uncorr  [PORTS];
  reg  [           HW-1:0] buf_rsp_data    [PORTS];
  wire                     rel_valid       [PORTS];
  reg                      rel_ready       [PORTS];
  wire [           SW-1:0] rel_slot        [PORTS];
  wire                     rel_ctrl        [PORTS];
  wire [             31:0] pcs_tx_data     [PORTS];
  wire                     pcs_tx_ctl      [PORTS];
  reg                      pcs_tx_ready    [PORTS];
  wire                     replay_empty    [PORTS];
  wire                     ev_cell_tx      [PORTS];
  wire                     ev_replay       [PORTS];
  wire                     ev_replay_limit [PORTS];
  wire                     ev_cell_lost    [PORTS];
  wire                     ev_underrun     [PORTS];

  reg                      pcs_rx_valid    [PORTS];
  reg  [             31:0] pcs_rx_data     [PORTS];
  reg                      pcs_rx_ctl      [PORTS];
  wire [              1:0] peer_train_state[PORTS];
  wire [              5:0] peer_node_id    [PORTS];
  wire [              2:0] peer_plane      [PORTS];
  wire                     rx_activity     [PORTS];
  wire                     lcw_rx_valid    [PORTS];
  wire [              5:0] lcw_rx_ack      [PORTS];
  wire                     lcw_rx_nak      [PORTS];
  wire [              5:0] lcw_rx_limit    [PORTS];
  wire                     lcw_tx_req      [PORTS];
  wire [              5:0] lcw_tx_ack      [PORTS];
  wire                     lcw_tx_nak      [PORTS];
  wire [              5:0] lcw_tx_limit    [PORTS];
  wire                     lcw_tx_done     [PORTS];
  wire                     dslot_req       [PORTS];
  reg                      dslot_valid     [PORTS];
  reg  [           SW-1:0] dslot           [PORTS];
  reg                      cslot_valid     [PORTS];
  reg  [           SW-1:0] cslot           [PORTS];
  wire                     cslot_pop       [PORTS];
  wire                     buf_wr_valid    [PORTS];
  reg                      buf_wr_ready    [PORTS];
  wire [           SW-1:0] buf_wr_slot     [PORTS];
  wire                     buf_wr_half     [PORTS];
  wire [           HW-1:0] buf_wr_data     [PORTS];
  wire                     ret_valid       [PORTS];
  reg                      ret_ready       [PORTS];
  wire [           SW-1:0] ret_slot        [PORTS];
  wire                     ret_ctrl        [PORTS];
  wire                     m_data_valid    [PORTS];
  reg                      m_data_ready    [PORTS];
  wire [ `GSF_EDESC_W-1:0] m_data_desc     [PORTS];
  wire                     m_ctrl_valid    [PORTS];
  reg                      m_ctrl_ready    [PORTS];
  wire [`GSF_ECDESC_W-1:0] m_ctrl_desc     [PORTS];
  wire                     ev_cell_rx      [PORTS];
  wire                     ev_crc_err      [PORTS];
  wire                     ev_seq_err      [PORTS];
  wire                     ev_no_slot      [PORTS];
  wire                     ev_lcw_err      [PORTS];

  wire [        LINKS-1:0] rp_req          [    2];
  wire [        LINKS-1:0] rp_we           [    2];
  wire [      LINKS*5-1:0] rp_addr         [    2];
  wire [ LINKS*(DW+1)-1:0] rp_wdata        [    2];
  wire [        LINKS-1:0] rp_gnt          [    2];
  wire [        LINKS-1:0] rp_rvalid       [    2];
  wire [             DW:0] rp_rdata        [    2];
  wire                     rp_corr         [    2];
  wire                     rp_uncorr       [    2];
  wire                     rp_runcorr      [    2];

  // The stress arbiter answers each half write in the last cycle of its
  // deadline, so it watches when a half becomes pending
  wire                     pend_l          [PORTS];
  wire                     pend_r          [PORTS];

  // ----------------------------------------------------------------------------
  // Devices under test
  // ----------------------------------------------------------------------------
  genvar gn;
  genvar gl;
  generate
    for (gn = 0; gn < 2; gn++) begin : g_node
      gsf_replay_ram #(
          .LINKS(LINKS)
      ) u_replay_ram (
          .clk       (clk),
          .rst_n     (rst_n),
          .scrub_en  (1'b1),
          .rp_req    (rp_req[gn]),
          .rp_we     (rp_we[gn]),
          .rp_addr   (rp_addr[gn]),
          .rp_wdata  (rp_wdata[gn]),
          .rp_gnt    (rp_gnt[gn]),
          .rp_rvalid (rp_rvalid[gn]),
          .rp_rdata  (rp_rdata[gn]),
          .rp_runcorr(rp_runcorr[gn]),
          .ecc_corr  (rp_corr[gn]),
          .ecc_uncorr(rp_uncorr[gn])
      );

      for (gl = 0; gl < LINKS; gl++) begin : g_link
        localparam K = gn * LINKS + gl;

        gsf_link_tx #(
            .LINK_ID(gl)
        ) u_tx (
            .clk               (clk),
            .rst_n             (rst_n),
            .port_rst_n        (rst_n),
            .link_state        (link_state[K]),
            .train_state       (train_state[K]),
            .cfg_node_id       (gn == 0 ? 6'd5 : 6'd9),
            .cfg_replay_timeout(cfg_replay_timeout),
            .cfg_replay_limit  (8'd8),
            .s_desc_valid      (s_desc_valid[K]),
            .s_desc_ready      (s_desc_ready[K]),
            .s_desc            (s_desc[K]),
            .start_wait        (start_wait[K]),
            .m_back_valid      (m_back_valid[K]),
            .m_back_ready      (m_back_ready[K]),
            .m_back_desc       (m_back_desc[K]),
            .buf_rd_valid      (buf_rd_valid[K]),
            .buf_rd_slot       (buf_rd_slot[K]),
            .buf_rd_half       (buf_rd_half[K]),
            .buf_rsp_valid     (buf_rsp_valid[K]),
            .buf_rsp_uncorr    (buf_rsp_uncorr[K]),
            .buf_rsp_data      (buf_rsp_data[K]),
            .rp_req            (rp_req[gn][gl]),
            .rp_we             (rp_we[gn][gl]),
            .rp_addr           (rp_addr[gn][gl*5+:5]),
            .rp_wdata          (rp_wdata[gn][gl*(DW+1)+:(DW+1)]),
            .rp_gnt            (rp_gnt[gn][gl]),
            .rp_rvalid         (rp_rvalid[gn][gl]),
            .rp_rdata          (rp_rdata[gn]),
            .rp_runcorr        (rp_runcorr[gn]),
            .lcw_rx_valid      (lcw_rx_valid[K]),
            .lcw_rx_ack        (lcw_rx_ack[K]),
            .lcw_rx_nak        (lcw_rx_nak[K]),
            .lcw_rx_limit      (lcw_rx_limit[K]),
            .lcw_tx_req        (lcw_tx_req[K]),
            .lcw_tx_ack        (lcw_tx_ack[K]),
            .lcw_tx_nak        (lcw_tx_nak[K]),
            .lcw_tx_limit      (lcw_tx_limit[K]),
            .lcw_tx_done       (lcw_tx_done[K]),
            .rel_valid         (rel_valid[K]),
            .rel_ready         (rel_ready[K]),
            .rel_slot          (rel_slot[K]),
            .rel_ctrl          (rel_ctrl[K]),
            .pcs_tx_data       (pcs_tx_data[K]),
            .pcs_tx_ctl        (pcs_tx_ctl[K]),
            .pcs_tx_ready      (pcs_tx_ready[K]),
            .replay_empty      (replay_empty[K]),
            .ev_cell_tx        (ev_cell_tx[K]),
            .ev_replay         (ev_replay[K]),
            .ev_replay_limit   (ev_replay_limit[K]),
            .ev_cell_lost      (ev_cell_lost[K]),
            .ev_underrun       (ev_underrun[K])
        );

        assign pend_l[K] = u_rx.u_store.l_pend_reg;
        assign pend_r[K] = u_rx.u_store.r_pend_reg;

        gsf_link_rx #(
            .LINK_ID(gl)
        ) u_rx (
            .clk             (clk),
            .rst_n           (rst_n),
            .cfg_node_id     (gn == 0 ? 6'd5 : 6'd9),
            .link_state      (link_state[K]),
            .cfg_ack_timer   (cfg_ack_timer),
            .pcs_rx_valid    (pcs_rx_valid[K]),
            .pcs_rx_data     (pcs_rx_data[K]),
            .pcs_rx_ctl      (pcs_rx_ctl[K]),
            .drop_source     ({16{1'b0}}),
            .peer_train_state(peer_train_state[K]),
            .peer_node_id    (peer_node_id[K]),
            .peer_plane      (peer_plane[K]),
            .rx_activity     (rx_activity[K]),
            .lcw_rx_valid    (lcw_rx_valid[K]),
            .lcw_rx_ack      (lcw_rx_ack[K]),
            .lcw_rx_nak      (lcw_rx_nak[K]),
            .lcw_rx_limit    (lcw_rx_limit[K]),
            .lcw_tx_req      (lcw_tx_req[K]),
            .lcw_tx_ack      (lcw_tx_ack[K]),
            .lcw_tx_nak      (lcw_tx_nak[K]),
            .lcw_tx_limit    (lcw_tx_limit[K]),
            .lcw_tx_done     (lcw_tx_done[K]),
            .dslot_req       (dslot_req[K]),
            .dslot_valid     (dslot_valid[K]),
            .dslot           (dslot[K]),
            .cslot_valid     (cslot_valid[K]),
            .cslot           (cslot[K]),
            .cslot_pop       (cslot_pop[K]),
            .buf_wr_valid    (buf_wr_valid[K]),
            .buf_wr_ready    (buf_wr_ready[K]),
            .buf_wr_slot     (buf_wr_slot[K]),
            .buf_wr_half     (buf_wr_half[K]),
            .buf_wr_data     (buf_wr_data[K]),
            .ret_valid       (ret_valid[K]),
            .ret_ready       (ret_ready[K]),
            .ret_slot        (ret_slot[K]),
            .ret_ctrl        (ret_ctrl[K]),
            .m_data_valid    (m_data_valid[K]),
            .m_data_ready    (m_data_ready[K]),
            .m_data_desc     (m_data_desc[K]),
            .m_ctrl_valid    (m_ctrl_valid[K]),
            .m_ctrl_ready    (m_ctrl_ready[K]),
            .m_ctrl_desc     (m_ctrl_desc[K]),
            .ev_cell_rx      (ev_cell_rx[K]),
            .ev_crc_err      (ev_crc_err[K]),
            .ev_seq_err      (ev_seq_err[K]),
            .ev_no_slot      (ev_no_slot[K]),
            .ev_lcw_err      (ev_lcw_err[K])
        );
      end
    end
  endgenerate

  function automatic integer node_of(input integer k);
    return k / LINKS;
  endfunction

  // Transmitter whose channel feeds receiver k
  function automatic integer peer_of(input integer k);
    return (k + LINKS) % PORTS;
  endfunction

  function automatic [5:0] node_id(input integer node);
    return node == 0 ? 6'd5 : 6'd9;
  endfunction

  // ----------------------------------------------------------------------------
  // Model state
  // ----------------------------------------------------------------------------
  // Per transmitter, cells in acceptance order. Pointers count up for ever;
  // accepted >= launched >= released and launched >= delivered.
  reg     [DW-1:0] q_desc          [PORTS] [   QUEUE];
  reg     [PW-1:0] q_payload       [PORTS] [   QUEUE];
  reg     [   1:0] q_uncorr        [PORTS] [   QUEUE];
  reg     [PW-1:0] q_intact        [PORTS] [   QUEUE];
  reg     [   5:0] q_seq           [PORTS] [   QUEUE];
  integer          q_accept        [PORTS];
  integer          q_launch        [PORTS];
  integer          q_deliver       [PORTS];
  integer          q_release       [PORTS];
  bit              q_lost          [PORTS][QUEUE];
  bit              q_leak          [PORTS][QUEUE];
  bit              entry_flip      [PORTS];
  integer          stall_left      [PORTS];
  integer          n_activity      [PORTS];
  integer          q_arrive        [PORTS];

  reg     [   5:0] tb_next         [PORTS];
  reg     [   5:0] tb_ack          [PORTS];
  reg     [   5:0] tb_limit        [PORTS];
  integer          wraps           [PORTS];
  integer          all_start_cycles[    2];

  // Ingress buffer per node
  reg     [PW-1:0] ibuf            [    2] [IN_SLOTS];
  reg     [   1:0] ibuf_bad        [    2] [IN_SLOTS];
  bit              in_busy         [    2] [IN_SLOTS];

  // Ingress reads per transmitter, answered in order
  reg     [SW-1:0] rq_slot         [PORTS] [       8];
  reg              rq_half         [PORTS] [       8];
  integer          rq_due          [PORTS] [       8];
  integer          rq_head         [PORTS];
  integer          rq_count        [PORTS];
  integer          rq_last_due     [PORTS];

  // Egress buffer per node
  reg     [HW-1:0] ebuf_l          [    2] [EG_SLOTS];
  reg     [HW-1:0] ebuf_r          [    2] [EG_SLOTS];
  integer          eg_owner        [    2] [EG_SLOTS];
  bit              eg_busy         [    2] [EG_SLOTS];
  integer          wr_age          [PORTS];
  integer          pend_l_age      [PORTS];
  integer          pend_r_age      [PORTS];


  // Channels
  reg              line_valid      [PORTS] [    LINE];
  reg     [  31:0] line_data       [PORTS] [    LINE];
  reg              line_ctl        [PORTS] [    LINE];
  reg     [   1:0] line_hit        [PORTS] [    LINE];
  integer          line_delay      [PORTS];
  integer          wire_word       [PORTS];
  integer          wire_entry      [PORTS];
  bit              wire_new        [PORTS];
  integer          starve_left     [PORTS];
  reg     [  31:0] wire_cell       [PORTS] [      16];
  integer          hit_word        [PORTS];
  integer          hit_bit         [PORTS];
  bit              drop_cell       [PORTS];
  bit              lcw_block       [PORTS];
  bit              rel_hold        [PORTS];

  // Counts
  integer          n_cell_tx       [PORTS];
  integer          n_replay        [PORTS];
  integer          n_replay_limit  [PORTS];
  integer          n_lost          [PORTS];
  integer          n_underrun      [PORTS];
  integer          n_cell_rx       [PORTS];
  integer          n_crc_err       [PORTS];
  integer          n_seq_err       [PORTS];
  integer          n_no_slot       [PORTS];
  integer          n_lcw_err       [PORTS];
  integer          n_hit_cell      [PORTS];
  integer          n_hit_lcw       [PORTS];
  integer          n_bad_wire      [PORTS];
  integer          n_new           [PORTS];
  integer          n_resent        [PORTS];
  integer          n_resent_held   [PORTS];
  integer          n_back          [PORTS];
  integer          n_ret           [PORTS];
  integer          n_shed          [PORTS];
  integer          max_unacked     [PORTS];
  integer          expect_lost     [PORTS];

  bit              traffic_on;
  integer          fseq_next;

  // ----------------------------------------------------------------------------
  // Slot pools
  // ----------------------------------------------------------------------------
  function automatic integer take_in_slot(input integer node, input bit ctrl);
    integer base, count, start, s;
    base  = ctrl ? IN_CTRL_BASE : 0;
    count = ctrl ? (IN_SLOTS - IN_CTRL_BASE) : IN_DATA_SLOTS;
    start = $urandom % count;
    for (int i = 0; i < count; i++) begin
      s = base + (start + i) % count;
      if (!in_busy[node][s]) begin
        in_busy[node][s] = 1;
        return s;
      end
    end
    return -1;
  endfunction

  function automatic integer take_eg_slot(input integer node, input bit ctrl);
    integer base, count, start, s;
    base  = ctrl ? EG_CTRL_BASE : 0;
    count = ctrl ? (EG_SLOTS - EG_CTRL_BASE) : EG_DATA_SLOTS;
    start = $urandom % count;
    for (int i = 0; i < count; i++) begin
      s = base + (start + i) % count;
      if (!eg_busy[node][s]) begin
        eg_busy[node][s]  = 1;
        eg_owner[node][s] = -1;
        return s;
      end
    end
    return -1;
  endfunction

  // ----------------------------------------------------------------------------
  // Descriptor build
  // ----------------------------------------------------------------------------
  function automatic [DW-1:0] make_desc(input integer node, input integer slot, input bit ctrl,
                                        input [PW-1:0] payload);
    reg [DW-1:0] d;
    d                = '0;
    d[`GSF_ID_SLOT]  = slot[SW-1:0];
    d[`GSF_ID_DEST]  = node_id(1 - node);
    d[`GSF_ID_CLASS] = $urandom;
    d[`GSF_ID_FSEQ]  = fseq_next[10:0];
    d[`GSF_ID_POS]   = $urandom;
    d[`GSF_ID_BCNT]  = 1 + $urandom % 56;
    d[`GSF_ID_CRC]   = ref_crc16(16'h0000, payload, PW);
    d[`GSF_ID_CTRL]  = ctrl;
    if (ctrl) begin
      d[`GSF_ID_FSEQ] = $urandom % 64;
      d[`GSF_ID_BCNT] = 1 + $urandom % 13;
      if ($urandom % 100 < malformed_rate) begin
        malformed_sent++;
        if ($urandom % 2 == 0) d[`GSF_ID_BCNT] = 14 + $urandom % 50;
        else d[`GSF_ID_DEST] = node_id(1 - node) ^ (1 + $urandom % 63);
      end
    end
    return d;
  endfunction

  function automatic [PW-1:0] random_payload(input integer unused);
    reg [PW-1:0] p;
    for (int i = 0; i < PW / 32; i++) p[i*32+:32] = $urandom;
    return p;
  endfunction

  // ----------------------------------------------------------------------------
  // Initial state
  // ----------------------------------------------------------------------------
  // Also used by the reset test, which starts the model over
  task automatic model_reset();
    traffic_on = 1'b0;
    fseq_next  = 0;
    for (int k = 0; k < PORTS; k++) begin
      link_state[k]     = `GSF_LINK_DISABLED;
      train_state[k]    = `GSF_TRAIN_RESET;
      s_desc_valid[k]   = 1'b0;
      s_desc[k]         = '0;
      m_back_ready[k]   = 1'b1;
      buf_rsp_valid[k]  = 1'b0;
      buf_rsp_uncorr[k] = 1'b0;
      buf_rsp_data[k]   = '0;
      rel_ready[k]      = 1'b1;
      pcs_tx_ready[k]   = 1'b1;
      pcs_rx_valid[k]   = 1'b0;
      pcs_rx_data[k]    = '0;
      pcs_rx_ctl[k]     = 1'b0;
      dslot_valid[k]    = 1'b0;
      dslot[k]          = '0;
      cslot_valid[k]    = 1'b0;
      cslot[k]          = '0;
      buf_wr_ready[k]   = 1'b0;
      ret_ready[k]      = 1'b1;
      m_data_ready[k]   = 1'b1;
      m_ctrl_ready[k]   = 1'b1;
      q_accept[k]       = 0;
      q_launch[k]       = 0;
      q_deliver[k]      = 0;
      q_release[k]      = 0;
      q_arrive[k]       = 0;
      tb_next[k]        = 0;
      tb_ack[k]         = 0;
      tb_limit[k]       = 0;
      wraps[k]          = 0;
      rq_head[k]        = 0;
      rq_count[k]       = 0;
      rq_last_due[k]    = 0;
      wr_age[k]         = 0;
      pend_l_age[k]     = 0;
      pend_r_age[k]     = 0;
      line_delay[k]     = 6 + 3 * (k % LINKS) + (k / LINKS);
      wire_word[k]      = -1;
      wire_entry[k]     = -1;
      starve_left[k]    = 0;
      hit_word[k]       = -1;
      hit_bit[k]        = 0;
      drop_cell[k]      = 0;
      entry_flip[k]     = 0;
      stall_left[k]     = 0;
      n_activity[k]     = 0;
      lcw_block[k]      = 0;
      rel_hold[k]       = 0;
      n_cell_tx[k]      = 0;
      n_replay[k]       = 0;
      n_replay_limit[k] = 0;
      n_lost[k]         = 0;
      n_underrun[k]     = 0;
      n_cell_rx[k]      = 0;
      n_crc_err[k]      = 0;
      n_seq_err[k]      = 0;
      n_no_slot[k]      = 0;
      n_lcw_err[k]      = 0;
      n_hit_cell[k]     = 0;
      n_hit_lcw[k]      = 0;
      n_bad_wire[k]     = 0;
      n_new[k]          = 0;
      n_resent[k]       = 0;
      n_resent_held[k]  = 0;
      n_back[k]         = 0;
      n_ret[k]          = 0;
      n_shed[k]         = 0;
      max_unacked[k]    = 0;
      expect_lost[k]    = 0;
      for (int i = 0; i < LINE; i++) begin
        line_valid[k][i] = 1'b0;
        line_data[k][i]  = '0;
        line_ctl[k][i]   = 1'b0;
        line_hit[k][i]   = 2'd0;
      end
    end
    for (int n = 0; n < 2; n++) begin
      all_start_cycles[n] = 0;
      for (int s = 0; s < IN_SLOTS; s++) begin
        in_busy[n][s]  = 0;
        ibuf_bad[n][s] = 2'b00;
        ibuf[n][s]     = random_payload(0);
      end
      for (int s = 0; s < EG_SLOTS; s++) begin
        eg_busy[n][s]  = 0;
        eg_owner[n][s] = -1;
      end
    end
  endtask

  initial begin
    rst_n = 1'b0;
    model_reset();
  end

  // A descriptor offered in the first cycle after reset, held until the
  // link comes up
  task automatic first_offer();
    integer slot;
    reg [PW-1:0] payload;
    slot = take_in_slot(0, 1'b0);
    payload = random_payload(0);
    ibuf[0][slot] = payload;
    ibuf_bad[0][slot] = 2'b00;
    q_desc[0][0] = make_desc(0, slot, 1'b0, payload);
    q_payload[0][0] = payload;
    q_intact[0][0] = '0;
    q_uncorr[0][0] = 2'b00;
    q_leak[0][0] = 0;
    fseq_next = fseq_next + 1;
    s_desc[0] = q_desc[0][0];
    s_desc_valid[0] = 1'b1;
  endtask

  // ----------------------------------------------------------------------------
  // Descriptor source
  // ----------------------------------------------------------------------------
  // In the stress test a node hands descriptors to all its links in the same
  // cycle, so every link starts its cells together.
  always @(posedge clk) begin
    if (rst_n) begin
      for (int k = 0; k < PORTS; k++) begin
        if (s_desc_valid[k] && s_desc_ready[k]) begin
          s_desc_valid[k] <= 1'b0;
          q_accept[k] = q_accept[k] + 1;
        end
      end
      for (int n = 0; n < 2; n++) begin
        bit all_ready;
        all_ready = 1;
        for (int l = 0; l < LINKS; l++) begin
          all_ready &= s_desc_ready[n*LINKS+l] && !s_desc_valid[n*LINKS+l];
        end
        for (int l = 0; l < LINKS; l++) begin
          integer k, slot, depth;
          bit ctrl, go;
          reg [PW-1:0] payload;
          k     = n * LINKS + l;
          depth = q_accept[k] - q_release[k];
          go    = stress ? all_ready : ($urandom % 100 < 70);
          if (traffic_on && go && s_desc_ready[k] && !(s_desc_valid[k] && !s_desc_ready[k]) &&
              (depth < QUEUE - 8)) begin
            ctrl = ($urandom % 10) == 0;
            slot = take_in_slot(n, ctrl);
            if (slot >= 0) begin
              payload = random_payload(0);
              if (!ctrl && ($urandom % 4 == 0)) begin
                integer bytes;
                bytes = 1 + $urandom % 55;
                for (int b = bytes; b < 56; b++) payload[b*8+:8] = 8'h00;
              end
              ibuf[n][slot]     = payload;
              ibuf_bad[n][slot] = 2'b00;
              if (uncorr_rate != 0 && ($urandom % 100) < uncorr_rate) begin
                ibuf_bad[n][slot] = 1 + $urandom % 3;
              end
              q_desc[k][q_accept[k]%QUEUE] = make_desc(n, slot, ctrl, payload);
              // A cell with an uncorrectable half arrives with a zero payload.
              // When only the R half is hit and it really was zero, the first
              // copy can be intact and is then delivered as it was.
              q_payload[k][q_accept[k]%QUEUE] = (ibuf_bad[n][slot] != 0) ? '0 : payload;
              q_intact[k][q_accept[k]%QUEUE]  = (ibuf_bad[n][slot] == 2 && payload[PW-1:HW] == '0) ? payload : '0;
              q_leak[k][q_accept[k]%QUEUE]    = 0;
              q_uncorr[k][q_accept[k]%QUEUE] = ibuf_bad[n][slot];
              s_desc[k]       <= q_desc[k][q_accept[k]%QUEUE];
              s_desc_valid[k] <= 1'b1;
              fseq_next = fseq_next + 1;
            end
          end
        end
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Ingress buffer model
  // ----------------------------------------------------------------------------
  always @(posedge clk) begin
    for (int k = 0; k < PORTS; k++) begin
      integer n, due, idx;
      n = node_of(k);
      if (rst_n && buf_rd_valid[k]) begin
        if (rq_count[k] >= 2) fail($sformatf("link %0d: more than two reads outstanding", k));
        if (!in_busy[n][buf_rd_slot[k]])
          fail($sformatf("link %0d: read of free slot %0d", k, buf_rd_slot[k]));
        due = cycle + (stress ? 7 : 1 + $urandom % 7);
        if (due <= rq_last_due[k]) due = rq_last_due[k] + 1;
        rq_last_due[k] = due;
        idx = (rq_head[k] + rq_count[k]) % 8;
        rq_slot[k][idx] = buf_rd_slot[k];
        rq_half[k][idx] = buf_rd_half[k];
        rq_due[k][idx] = due;
        rq_count[k] = rq_count[k] + 1;
      end
      buf_rsp_valid[k] <= 1'b0;
      if (rst_n && rq_count[k] != 0 && rq_due[k][rq_head[k]] == cycle + 1) begin
        idx = rq_head[k];
        buf_rsp_valid[k] <= 1'b1;
        buf_rsp_data[k]   <= rq_half[k][idx] ? ibuf[n][rq_slot[k][idx]][HW+:HW] : ibuf[n][rq_slot[k][idx]][0+:HW];
        buf_rsp_uncorr[k] <= ibuf_bad[n][rq_slot[k][idx]][rq_half[k][idx]];
        rq_head[k]  = (rq_head[k] + 1) % 8;
        rq_count[k] = rq_count[k] - 1;
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Channels and wire monitor
  // ----------------------------------------------------------------------------
  // Word 0 decides whether the cell is new or resent and which queue entry
  // it carries. Word 15 checks the header, payload and CRC-16.
  task automatic wire_start(input integer k, input [31:0] word);
    reg [5:0] seq;
    integer back;
    seq = word[13:8];
    wire_entry[k] = -1;
    wire_new[k] = (seq == tb_next[k]);
    if (seq == tb_next[k]) begin
      if (link_state[k] == `GSF_LINK_DRAINING && cycle > drain_cycle + 2) begin
        fail($sformatf("link %0d: new cell %0d sent while draining", k, seq));
      end
      if (q_launch[k] >= q_accept[k]) begin
        fail($sformatf("link %0d: new cell %0d with no descriptor", k, seq));
        return;
      end
      if (credit_cells != 0 && !((seq - tb_limit[k]) & 6'h20)) begin
        fail($sformatf("link %0d: cell %0d sent at credit limit %0d", k, seq, tb_limit[k]));
      end
      wire_entry[k] = q_launch[k];
      q_seq[k][q_launch[k]%QUEUE] = seq;
      q_launch[k] = q_launch[k] + 1;
      tb_next[k]  = tb_next[k] + 1;
      n_new[k]    = n_new[k] + 1;
      if (tb_next[k] == 0) wraps[k] = wraps[k] + 1;
      if (6'(tb_next[k] - tb_ack[k]) > max_unacked[k]) max_unacked[k] = 6'(tb_next[k] - tb_ack[k]);
    end else begin
      back = 6'(tb_next[k] - seq);
      n_resent[k] = n_resent[k] + 1;
      if (tb_next[k] == tb_limit[k]) n_resent_held[k] = n_resent_held[k] + 1;
      if (back > 32 || back == 0 || q_launch[k] - back < q_release[k]) begin
        fail($sformatf("link %0d: resent cell %0d outside the replay list", k, seq));
        return;
      end
      wire_entry[k] = q_launch[k] - back;
    end
  endtask

  task automatic wire_end(input integer k);
    reg [63:0] header;
    reg [PW-1:0] payload;
    reg [15:0] crc;
    reg [DW-1:0] d;
    integer entry;
    header = {wire_cell[k][1], wire_cell[k][0]};
    for (int w = 0; w < 14; w++) payload[w*32+:32] = wire_cell[k][w+2];
    crc = ref_crc16(16'h0000, {408'd0, header[47:8]}, 40);
    crc = ref_crc16(crc, payload, PW);
    if (crc != header[63:48]) n_bad_wire[k] = n_bad_wire[k] + 1;
    entry = wire_entry[k];
    if (entry < 0) return;
    d = q_desc[k][entry%QUEUE];
    if (header[7:0] != (d[`GSF_ID_CTRL] ? `GSF_K_CTRL : `GSF_K_DATA) ||
        header[`GSF_HDR_DEST] != d[`GSF_ID_DEST] || header[`GSF_HDR_SRC] != node_id(
            node_of(k)
        ) || header[`GSF_HDR_CLASS] != d[`GSF_ID_CLASS] ||
            header[`GSF_HDR_FSEQ] != d[`GSF_ID_FSEQ] || header[`GSF_HDR_POS] != d[`GSF_ID_POS] ||
            header[`GSF_HDR_BCNT] != d[`GSF_ID_BCNT]) begin
      fail($sformatf("link %0d: header of cell %0d does not match its descriptor", k, header[13:8]
           ));
    end
    if (q_uncorr[k][entry%QUEUE] == 0 && payload != q_payload[k][entry%QUEUE]) begin
      fail($sformatf("link %0d: payload of cell %0d differs on the wire", k, header[13:8]));
    end
  endtask

  // Two check bits of the entry are flipped, so the data stays intact and
  // the read reports an uncorrectable error. The cell comes back marked, with
  // a zero payload, and its slot is never released.
  task automatic break_entry(input integer k);
    integer entry;
    entry = wire_entry[k];
    entry_flip[k] = 0;
    g_node[0].u_replay_ram.u_ram.u_core.u_copy0.u_model.flip_bit(wire_cell[k][0][12:8], DW + 1);
    g_node[0].u_replay_ram.u_ram.u_core.u_copy0.u_model.flip_bit(wire_cell[k][0][12:8], DW + 2);
    q_payload[k][entry%QUEUE] = '0;
    q_intact[k][entry%QUEUE]  = '0;
    q_uncorr[k][entry%QUEUE]  = 2'd3;
    q_leak[k][entry%QUEUE]    = 1;
    entry_hits = entry_hits + 1;
  endtask

  function automatic bit in_wrap_window(input [5:0] seq);
    return (seq >= 6'd60) || (seq <= 6'd3);
  endfunction

  always @(posedge clk) begin
    for (int k = 0; k < PORTS; k++) begin
      integer slot_in, slot_out, flip;
      reg [1:0] hit;
      reg v;
      reg [31:0] d;
      reg c;
      slot_in = (cycle + line_delay[k]) % LINE;
      slot_out = cycle % LINE;
      v = rst_n && pcs_tx_ready[k];
      d = pcs_tx_data[k];
      c = pcs_tx_ctl[k];

      // Wire monitor before any injection
      if (v) begin
        if (c && (d[7:0] == `GSF_K_DATA || d[7:0] == `GSF_K_CTRL)) begin
          wire_word[k] = 0;
          wire_cell[k][0] = d;
          wire_start(k, d);
          hit_word[k]  = -1;
          drop_cell[k] = 0;
          if (link_state[k] == `GSF_LINK_UP) begin
            if (new_only && !wire_new[k]) begin
              // Resent cells pass untouched
            end else if (entry_errors && k == 0 && wire_new[k] && ($urandom % 40) == 0) begin
              // The cell is hit so that it is replayed, and its entry is
              // broken once the cell has gone out
              hit_word[k]   = 3;
              hit_bit[k]    = 7;
              entry_flip[k] = 1;
            end else if (data_error_rate != 0 && ($urandom % 1000) < data_error_rate) begin
              hit_word[k] = $urandom % 16;
              hit_bit[k]  = (hit_word[k] == 0) ? 8 + $urandom % 24 : $urandom % 32;
            end else if (wrap_errors && in_wrap_window(d[13:8]) && ($urandom % 4 == 0)) begin
              hit_word[k] = 2 + $urandom % 14;
              hit_bit[k]  = $urandom % 32;
            end else if (drop_rate != 0 && ($urandom % 1000) < drop_rate) begin
              drop_cell[k] = 1;
            end
          end
        end else if (wire_word[k] >= 0 && !c) begin
          wire_word[k] = wire_word[k] + 1;
          wire_cell[k][wire_word[k]] = d;
        end else begin
          wire_word[k] = -1;
        end
      end

      // Injection. Hits are counted when they leave the channel, so none is
      // still in flight when the counts are compared.
      hit = 2'd0;
      if (v && wire_word[k] >= 0) begin
        if (wire_word[k] == hit_word[k]) begin
          d[hit_bit[k]] = !d[hit_bit[k]];
          hit = 2'd1;
        end
        if (drop_cell[k]) v = 0;
        if (wire_word[k] == 15) begin
          if (entry_flip[k]) break_entry(k);
          wire_end(k);
          wire_word[k] = -1;
        end
      end
      if (v && c && reserved_bits && d[7:0] == `GSF_K_IDLE) begin
        d[15:10] = $urandom;
        d[23:22] = $urandom;
        d[31:27] = $urandom;
      end
      if (v && c && reserved_bits && d[7:0] == `GSF_K_LCW) begin
        d[15]    = $urandom;
        d[23:22] = $urandom;
        d[31:24] = ref_crc8(d[23:0]);
      end
      if (v && c && d[7:0] == `GSF_K_LCW) begin
        if (lcw_block[k]) begin
          v = 0;
        end else if (credit_cells != 0) begin
          d[21:16] = d[13:8] + credit_cells[5:0];
          d[31:24] = ref_crc8(d[23:0]);
        end
        if (v && lcw_error_rate != 0 && ($urandom % 100) < lcw_error_rate) begin
          flip = 8 + $urandom % 24;
          d[flip] = !d[flip];
          hit = 2'd2;
        end
      end

      line_valid[k][slot_in] = v;
      line_data[k][slot_in]  = d;
      line_ctl[k][slot_in]   = c;
      line_hit[k][slot_in]   = v ? hit : 2'd0;

      // Receiver k is fed by the channel of its peer transmitter
      pcs_rx_valid[peer_of(k)] <= line_valid[k][slot_out];
      pcs_rx_data[peer_of(k)]  <= line_data[k][slot_out];
      pcs_rx_ctl[peer_of(k)]   <= line_ctl[k][slot_out];
      if (line_hit[k][slot_out] == 2'd1) n_hit_cell[k] = n_hit_cell[k] + 1;
      if (line_hit[k][slot_out] == 2'd2) n_hit_lcw[k] = n_hit_lcw[k] + 1;
      line_valid[k][slot_out] = 1'b0;
      line_hit[k][slot_out]   = 2'd0;

      pcs_tx_ready[k] <= ($urandom % 100) < ready_rate;
    end
  end

  // ----------------------------------------------------------------------------
  // Acknowledgement monitor
  // ----------------------------------------------------------------------------
  always @(posedge clk) begin
    for (int k = 0; k < PORTS; k++) begin
      if (rst_n && lcw_rx_valid[k] && link_state[k] == `GSF_LINK_UP) begin
        if (6'(lcw_rx_ack[k] - tb_ack[k]) <= 6'(tb_next[k] - tb_ack[k])) tb_ack[k] = lcw_rx_ack[k];
        tb_limit[k] = lcw_rx_limit[k];
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Transmitter side: releases and hand-backs
  // ----------------------------------------------------------------------------
  always @(posedge clk) begin
    for (int k = 0; k < PORTS; k++) begin
      integer n, entry;
      reg [DW-1:0] d;
      n = node_of(k);
      // A leaked entry leaves the list once acknowledged, without a release
      while (q_release[k] < q_launch[k] && q_leak[k][q_release[k]%QUEUE] &&
             (link_state[k] != `GSF_LINK_UP ||
              6'(q_seq[k][q_release[k]%QUEUE] - tb_ack[k]) >= 6'(tb_next[k] - tb_ack[k]))) begin
        d = q_desc[k][q_release[k]%QUEUE];
        in_busy[n][d[`GSF_ID_SLOT]] = 0;
        q_leak[k][q_release[k]%QUEUE] = 0;
        q_release[k] = q_release[k] + 1;
        leaked = leaked + 1;
      end
      if (rst_n && rel_valid[k] && rel_ready[k]) begin
        entry = q_release[k];
        d = q_desc[k][entry%QUEUE];
        if (entry >= q_launch[k]) begin
          fail($sformatf("link %0d: release of a cell never sent", k));
        end else if (rel_slot[k] != d[`GSF_ID_SLOT] || rel_ctrl[k] != d[`GSF_ID_CTRL]) begin
          fail($sformatf(
               "link %0d: release slot %0d ctrl %0d, expected %0d ctrl %0d",
               k,
               rel_slot[k],
               rel_ctrl[k],
               d[`GSF_ID_SLOT],
               d[`GSF_ID_CTRL]
               ));
        end
        if (link_state[k] == `GSF_LINK_UP && 6'(q_seq[k][entry%QUEUE] - tb_ack[k]) < 6'(tb_next[k] - tb_ack[k])) begin
          fail($sformatf("link %0d: release of unacknowledged cell %0d", k, q_seq[k][entry%QUEUE]));
        end
        in_busy[n][rel_slot[k]] = 0;
        q_release[k] = q_release[k] + 1;
      end
      if (rst_n && m_back_valid[k] && m_back_ready[k]) begin
        entry = q_accept[k] - 1;
        d = q_desc[k][entry%QUEUE];
        n_back[k] = n_back[k] + 1;
        if (entry != q_launch[k] || m_back_desc[k] != d) begin
          fail($sformatf("link %0d: hand-back does not match the waiting descriptor", k));
        end
        in_busy[n][d[`GSF_ID_SLOT]] = 0;
        if (s_desc_valid[k]) begin
          q_desc[k][entry%QUEUE]    = q_desc[k][(entry+1)%QUEUE];
          q_payload[k][entry%QUEUE] = q_payload[k][(entry+1)%QUEUE];
          q_uncorr[k][entry%QUEUE]  = q_uncorr[k][(entry+1)%QUEUE];
          q_intact[k][entry%QUEUE]  = q_intact[k][(entry+1)%QUEUE];
        end
        q_accept[k] = q_accept[k] - 1;
      end
      rel_ready[k]    <= !rel_hold[k] && (($urandom % 4) != 0);
      m_back_ready[k] <= ($urandom % 2) != 0;
    end
  end

  // ----------------------------------------------------------------------------
  // Receiver side: slots, writes and delivered cells
  // ----------------------------------------------------------------------------
  function automatic void skip_lost(input integer t);
    while (q_deliver[t] < q_arrive[t] && q_lost[t][q_deliver[t]%QUEUE]) begin
      q_deliver[t] = q_deliver[t] + 1;
    end
  endfunction

  // A control cell for another node or with more than 13 entries is handed
  // on with an entry count of 15, which the peer controller discards
  function automatic [3:0] expected_entries(input integer node, input [DW-1:0] d);
    if (d[`GSF_ID_DEST] != node_id(node) || d[`GSF_ID_BCNT] > 6'd13) return 4'd15;
    return 4'(d[`GSF_ID_BCNT]);
  endfunction

  // Cells reach receiver k in the order its peer transmitter accepted them
  // A shed control cell is checked like a delivered one, and its slot then
  // comes back through the return port
  task automatic check_delivery(input integer k, input bit ctrl, input [`GSF_EDESC_W-1:0] data_desc,
                                input [`GSF_ECDESC_W-1:0] ctrl_desc, input bit shed = 1'b0);
    integer n, t, entry, slot;
    reg [DW-1:0] d;
    reg [PW-1:0] payload;
    bit same;
    n = node_of(k);
    t = peer_of(k);
    skip_lost(t);
    entry = q_deliver[t];
    slot = ctrl ? ctrl_desc[`GSF_EC_SLOT] : data_desc[`GSF_ED_SLOT];
    if (entry >= q_launch[t]) begin
      fail($sformatf("rx %0d: delivery with nothing sent", k));
      return;
    end
    d = q_desc[t][entry%QUEUE];
    if (eg_owner[n][slot] != k)
      fail($sformatf("rx %0d: delivered slot %0d not taken by this receiver", k, slot));
    if (ctrl != d[`GSF_ID_CTRL]) begin
      fail($sformatf("rx %0d: cell type differs for entry %0d", k, entry));
    end else if (ctrl) begin
      same = ctrl_desc[`GSF_EC_SRC] == node_id(node_of(t)) && ctrl_desc[`GSF_EC_OP] ==
          d[`GSF_ID_CLASS] && ctrl_desc[`GSF_EC_MASK] == 6'(d[`GSF_ID_FSEQ]) &&
          ctrl_desc[`GSF_EC_ENTRIES] == expected_entries(n, d);
      if (!same)
        fail($sformatf("rx %0d: control descriptor differs from sent entry %0d", k, entry));
    end else begin
      same = data_desc[`GSF_ED_SRC] == node_id(node_of(t)) && data_desc[`GSF_ED_CLASS] ==
          d[`GSF_ID_CLASS] && data_desc[`GSF_ED_FSEQ] == d[`GSF_ID_FSEQ] &&
          data_desc[`GSF_ED_POS] == d[`GSF_ID_POS] && data_desc[`GSF_ED_BCNT] == d[`GSF_ID_BCNT];
      if (!same) fail($sformatf("rx %0d: data descriptor differs from sent entry %0d", k, entry));
    end
    payload = {ebuf_r[n][slot], ebuf_l[n][slot]};
    if (payload != q_payload[t][entry%QUEUE] && (payload != q_intact[t][entry%QUEUE] || payload == '0)) begin
      fail($sformatf(
           "rx %0d: delivered payload differs, entry %0d uncorr %0d",
           k,
           entry,
           q_uncorr[t][entry%QUEUE]
           ));
      if (failures < 4)
        $display(
            "  got %h\n  exp %h\n  ibuf %h",
            payload,
            q_payload[t][entry%QUEUE],
            ibuf[node_of(
                t
            )][d[`GSF_ID_SLOT]]
        );
    end
    q_deliver[t] = q_deliver[t] + 1;
    if (!shed) begin
      eg_busy[n][slot]  = 0;
      eg_owner[n][slot] = -1;
    end
  endtask

  always @(posedge clk) begin
    for (int k = 0; k < PORTS; k++) begin
      integer n, s;
      n = node_of(k);
      if (rst_n) begin
        // Slot takes. A data slot is given for one cycle, the cycle after its
        // request, and the receiver takes it then.
        if (dslot_valid[k]) begin
          eg_owner[n][dslot[k]] = k;
        end
        dslot_valid[k] <= 1'b0;
        if (cslot_pop[k]) begin
          if (!cslot_valid[k]) fail($sformatf("rx %0d: control slot popped while empty", k));
          eg_owner[n][cslot[k]] = k;
          cslot_valid[k] <= 1'b0;
        end
        if (starve_left[k] > 0) begin
          starve_left[k] = starve_left[k] - 1;
        end else if (slot_starve && ($urandom % 300) == 0) begin
          starve_left[k] = 40;
        end
        if (dslot_req[k] && starve_left[k] == 0) begin
          s = take_eg_slot(n, 0);
          if (s >= 0) begin
            dslot[k]       <= s;
            dslot_valid[k] <= 1'b1;
          end
        end
        if (!cslot_valid[k] || cslot_pop[k]) begin
          s = take_eg_slot(n, 1);
          if (s >= 0) begin
            cslot[k]       <= s;
            cslot_valid[k] <= 1'b1;
          end
        end

        // Half writes
        if (buf_wr_valid[k] && buf_wr_ready[k]) begin
          if (eg_owner[n][buf_wr_slot[k]] != k)
            fail($sformatf("rx %0d: write to slot %0d it does not own", k, buf_wr_slot[k]));
          if (buf_wr_half[k]) ebuf_r[n][buf_wr_slot[k]] = buf_wr_data[k];
          else ebuf_l[n][buf_wr_slot[k]] = buf_wr_data[k];
          wr_age[k] = 0;
        end else if (buf_wr_valid[k]) begin
          wr_age[k] = wr_age[k] + 1;
        end else begin
          wr_age[k] = 0;
        end
        if (pend_l[k]) pend_l_age[k] = pend_l_age[k] + 1;
        else pend_l_age[k] = 0;
        if (pend_r[k]) pend_r_age[k] = pend_r_age[k] + 1;
        else pend_r_age[k] = 0;
        buf_wr_ready[k] <= stress ? ((pend_l_age[k] == 9 && !(pend_r[k] && pend_r_age[k] > pend_l_age[k])) ||
                                     (pend_r_age[k] == 9 && !(pend_l[k] && pend_l_age[k] > pend_r_age[k]))) :
            (($urandom % 3 != 0) || wr_age[k] >= 8);

        // Returned slots
        if (ret_valid[k] && ret_ready[k]) begin
          if (eg_owner[n][ret_slot[k]] != k)
            fail($sformatf("rx %0d: returned slot %0d it does not own", k, ret_slot[k]));
          if (ret_ctrl[k] != (ret_slot[k] >= EG_CTRL_BASE))
            fail($sformatf("rx %0d: returned slot pool flag", k));
          eg_busy[n][ret_slot[k]] = 0;
          eg_owner[n][ret_slot[k]] = -1;
          n_ret[k] = n_ret[k] + 1;
        end

        // Delivered cells
        if (m_data_valid[k] && m_data_ready[k]) check_delivery(k, 1'b0, m_data_desc[k], '0);
        if (m_ctrl_valid[k] && m_ctrl_ready[k]) check_delivery(k, 1'b1, '0, m_ctrl_desc[k]);
        if (m_ctrl_valid[k] && !m_ctrl_ready[k]) begin
          check_delivery(k, 1'b1, '0, m_ctrl_desc[k], 1'b1);
          n_shed[k] = n_shed[k] + 1;
        end
        // The consumers also stall for up to 12 cycles now and then, which
        // the receiver must absorb without dropping a cell
        if (stall_left[k] > 0) begin
          stall_left[k] = stall_left[k] - 1;
        end else if (($urandom % 100) == 0) begin
          stall_left[k] = 1 + $urandom % 12;
        end
        m_data_ready[k] <= (stall_left[k] == 0) && (($urandom % 8) != 0);
        m_ctrl_ready[k] <= (stall_left[k] == 0) && (($urandom % 8) != 0);
        ret_ready[k]    <= ($urandom % 4) != 0;
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Event counts
  // ----------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n) begin
      for (int n = 0; n < 2; n++) begin
        bit all;
        all = 1;
        for (int l = 0; l < LINKS; l++) all &= ev_cell_tx[n*LINKS+l];
        if (all) all_start_cycles[n] = all_start_cycles[n] + 1;
      end
      entry_uncorr += rp_uncorr[0];
      for (int k = 0; k < PORTS; k++) begin
        n_cell_tx[k] += ev_cell_tx[k];
        n_replay[k] += ev_replay[k];
        n_replay_limit[k] += ev_replay_limit[k];
        n_lost[k] += ev_cell_lost[k];
        n_underrun[k] += ev_underrun[k];
        n_cell_rx[k] += ev_cell_rx[k];
        n_crc_err[k] += ev_crc_err[k];
        n_seq_err[k] += ev_seq_err[k];
        n_no_slot[k] += ev_no_slot[k];
        n_lcw_err[k] += ev_lcw_err[k];
        n_activity[k] += rx_activity[k];
        // Cells counted in E in arrival order. One that found no slot is
        // lost on the link and skipped at delivery.
        if (ev_cell_rx[k] || ev_no_slot[k]) begin
          q_lost[peer_of(k)][q_arrive[peer_of(k)]%QUEUE] = ev_no_slot[k];
          q_arrive[peer_of(k)] = q_arrive[peer_of(k)] + 1;
        end
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Sequence
  // ----------------------------------------------------------------------------
  task automatic set_link(input integer l, input [2:0] state, input [1:0] train);
    link_state[l]        = state;
    link_state[l+LINKS]  = state;
    train_state[l]       = train;
    train_state[l+LINKS] = train;
  endtask

  task automatic bring_up(input integer l);
    set_link(l, `GSF_LINK_TRAINING, `GSF_TRAIN_LOCKED);
    repeat (30) @(posedge clk);
    set_link(l, `GSF_LINK_TRAINING, `GSF_TRAIN_READY);
    repeat (30) @(posedge clk);
    for (int k = l; k < PORTS; k += LINKS) begin
      if (peer_train_state[k] != `GSF_TRAIN_READY)
        fail($sformatf("rx %0d: peer training state %0d", k, peer_train_state[k]));
      if (peer_node_id[k] != node_id(1 - node_of(k)))
        fail($sformatf("rx %0d: peer node %0d", k, peer_node_id[k]));
      if (peer_plane[k] != l) fail($sformatf("rx %0d: peer plane %0d", k, peer_plane[k]));
      tb_next[k]  = 0;
      tb_ack[k]   = 0;
      tb_limit[k] = 0;
    end
    set_link(l, `GSF_LINK_UP, `GSF_TRAIN_READY);
  endtask

  // Data cells of transmitter k that were sent and never acknowledged: the
  // last tb_next - tb_ack entries that were launched
  function automatic integer unacked_data(input integer k);
    integer count;
    reg [DW-1:0] d;
    count = 0;
    for (int e = q_launch[k] - 6'(tb_next[k] - tb_ack[k]); e < q_launch[k]; e++) begin
      d = q_desc[k][e%QUEUE];
      if (!d[`GSF_ID_CTRL]) count++;
    end
    return count;
  endfunction

  function automatic bit all_done(input integer unused);
    for (int k = 0; k < PORTS; k++) begin
      skip_lost(k);
      if (q_deliver[k] != q_launch[k] || q_launch[k] != q_accept[k] || q_release[k] != q_accept[k])
        return 0;
      if (s_desc_valid[k] || !replay_empty[k]) return 0;
    end
    return 1;
  endfunction

  integer wait_cycles;
  integer down_link;

  initial begin
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (LINKS * 32 + 10) @(posedge clk);
    for (int l = 0; l < LINKS; l++) begin
      set_link(l, `GSF_LINK_TRAINING, `GSF_TRAIN_RESET);
    end
    for (int l = 0; l < LINKS; l++) bring_up(l);
    repeat (20) @(posedge clk);
    traffic_on = 1'b1;

    if (timeout_test) begin
      // ACKs held back for a few replay timeouts, then for more than the
      // replay limit
      repeat (2000) @(posedge clk);
      lcw_block[LINKS+1] = 1;
      repeat (3 * 400 + 200) @(posedge clk);
      lcw_block[LINKS+1] = 0;
      repeat (2000) @(posedge clk);
      if (n_replay[1] < 3) fail($sformatf("link 1: %0d replays after held ACKs", n_replay[1]));
      if (n_replay_limit[1] != 0) fail("link 1: replay limit reached too early");
      lcw_block[LINKS+1] = 1;
      repeat (10 * 420) @(posedge clk);
      lcw_block[LINKS+1] = 0;
      if (n_replay_limit[1] != 1)
        fail($sformatf("link 1: %0d replay limit events", n_replay_limit[1]));
      repeat (2000) @(posedge clk);
    end else if (down_test) begin
      down_link = 2;
      // Releases held back first, so the failure meets acknowledged cells
      // that are not released yet as well as unacknowledged ones
      repeat (3000) @(posedge clk);
      rel_hold[down_link]       = 1;
      rel_hold[down_link+LINKS] = 1;
      repeat (120) @(posedge clk);
      lcw_block[down_link+LINKS] = 1;
      lcw_block[down_link]       = 1;
      repeat (150) @(posedge clk);
      set_link(down_link, `GSF_LINK_DOWN, `GSF_TRAIN_RESET);
      lcw_block[down_link+LINKS] = 0;
      lcw_block[down_link]       = 0;
      rel_hold[down_link]        = 0;
      rel_hold[down_link+LINKS]  = 0;
      repeat (300) @(posedge clk);
      for (int k = down_link; k < PORTS; k += LINKS) begin
        expect_lost[k] = unacked_data(k);
        if (n_lost[k] != expect_lost[k])
          fail($sformatf("link %0d: %0d cells lost, expected %0d", k, n_lost[k], expect_lost[k]));
        if (expect_lost[k] == 0)
          fail($sformatf("link %0d: no unacknowledged cells at link down", k));
        if (q_release[k] != q_launch[k] || q_accept[k] != q_launch[k] || !replay_empty[k]) begin
          fail($sformatf("link %0d: cells left after link down", k));
        end
        // Undelivered cells of the failed link are gone
        q_deliver[k] = q_launch[k];
        q_arrive[k]  = q_launch[k];
      end
      bring_up(down_link);
      repeat (traffic_cycles) @(posedge clk);
    end else if (reset_test) begin
      // Reset in mid-traffic: the model starts over, a descriptor is offered
      // in the first cycle after reset and waits for the link
      repeat (3000) @(posedge clk);
      @(negedge clk);
      rst_n = 1'b0;
      repeat (3) @(negedge clk);
      model_reset();
      @(negedge clk);
      rst_n = 1'b1;
      first_offer();
      repeat (LINKS * 32 + 10) @(posedge clk);
      if (!s_desc_valid[0] || s_desc_ready[0]) fail("descriptor taken before the link came up");
      for (int l = 0; l < LINKS; l++) set_link(l, `GSF_LINK_TRAINING, `GSF_TRAIN_RESET);
      for (int l = 0; l < LINKS; l++) bring_up(l);
      repeat (20) @(posedge clk);
      traffic_on = 1'b1;
      repeat (traffic_cycles) @(posedge clk);
    end else if (drain_test) begin
      // Hitless removal: no new cell, replays and ACKs go on until the
      // replay lists are empty, the waiting descriptor comes back
      repeat (3000) @(posedge clk);
      set_link(3, `GSF_LINK_DRAINING, `GSF_TRAIN_READY);
      drain_cycle = cycle;
      wait_cycles = 0;
      while (!(replay_empty[3] && replay_empty[3+LINKS] && !m_back_valid[3] && !m_back_valid[3+LINKS]) &&
             wait_cycles < 5000) begin
        @(posedge clk);
        wait_cycles++;
      end
      repeat (200) @(posedge clk);
      for (int k = 3; k < PORTS; k += LINKS) begin
        skip_lost(k);
        if (!replay_empty[k]) fail($sformatf("link %0d: replay list not empty after draining", k));
        if (q_release[k] != q_launch[k] || q_accept[k] != q_launch[k] || q_deliver[k] != q_launch[k]) begin
          fail($sformatf("link %0d: accepted %0d sent %0d delivered %0d released %0d after draining", k,
                         q_accept[k], q_launch[k], q_deliver[k], q_release[k]));
        end
      end
      drain_cycle = 1 << 30;
      set_link(3, `GSF_LINK_DISABLED, `GSF_TRAIN_RESET);
      repeat (100) @(posedge clk);
      bring_up(3);
      repeat (traffic_cycles) @(posedge clk);
    end else begin
      repeat (traffic_cycles) @(posedge clk);
    end

    traffic_on  = 1'b0;
    wait_cycles = 0;
    while (!all_done(
        0
    ) && wait_cycles < 20000) begin
      @(posedge clk);
      wait_cycles++;
    end

    // LCWs are held back at the end so that none is between the channel and
    // a receiver when the error counts are compared
    for (int k = 0; k < PORTS; k++) lcw_block[k] = 1;
    repeat (40) @(posedge clk);

    // Final checks
    if (!all_done(0)) begin
      for (int k = 0; k < PORTS; k++) begin
        $display("link %0d: accepted %0d launched %0d delivered %0d released %0d empty %0d", k,
                 q_accept[k], q_launch[k], q_deliver[k], q_release[k], replay_empty[k]);
      end
      fail("cells still in flight after the drain");
    end
    for (int k = 0; k < PORTS; k++) begin
      if (n_underrun[k] != 0) fail($sformatf("link %0d: %0d underruns", k, n_underrun[k]));
      if (wraps[k] == 0) fail($sformatf("link %0d: sequence never wrapped", k));
      // Cells sent with a bad CRC-16 after an uncorrectable read count too
      if (n_crc_err[k] != n_hit_cell[peer_of(k)] + n_bad_wire[peer_of(k)]) begin
        fail($sformatf(
             "rx %0d: %0d CRC errors, %0d injected, %0d sent bad",
             k,
             n_crc_err[k],
             n_hit_cell[peer_of(
                 k
             )],
             n_bad_wire[peer_of(
                 k
             )]
             ));
      end
      if (n_lcw_err[k] != n_hit_lcw[peer_of(k)]) begin
        fail($sformatf(
             "rx %0d: %0d LCW errors, %0d injected", k, n_lcw_err[k], n_hit_lcw[peer_of(k)]));
      end
      if (uncorr_rate == 0 && n_bad_wire[k] != 0)
        fail($sformatf("link %0d: %0d cells with a bad CRC sent", k, n_bad_wire[k]));
      if (!down_test && n_lost[k] != 0) fail($sformatf("link %0d: cells lost", k));
      if (n_new[k] != q_accept[k])
        fail($sformatf("link %0d: %0d new cells seen, %0d accepted", k, n_new[k], q_accept[k]));
      if (n_cell_tx[k] != n_new[k]) begin
        fail($sformatf("link %0d: %0d cell events, %0d new cells on the wire", k, n_cell_tx[k], n_new[k]));
      end
      if (max_unacked[k] > 32)
        fail($sformatf("link %0d: %0d cells unacknowledged", k, max_unacked[k]));
      if (credit_cells != 0 && max_unacked[k] > credit_cells)
        fail($sformatf("link %0d: %0d cells past the credit", k, max_unacked[k]));
      if (credit_cells != 0 && max_unacked[k] != credit_cells)
        fail($sformatf("link %0d: credit limit never reached", k));
    end
    if ((data_error_rate != 0 || drop_rate != 0 || wrap_errors) && (n_replay[0] + n_replay[LINKS]) == 0)
      fail("no replay");
    // An idle up link can start a cell once its L half is fetched, plus an
    // LCW that may be waiting
    for (int k = 0; k < PORTS; k++) begin
      if (start_wait[k] < 6 || start_wait[k] > 7) fail($sformatf("link %0d: start wait %0d when idle", k, start_wait[k]));
      if (n_activity[k] == 0) fail($sformatf("rx %0d: no receive activity", k));
    end
    for (int k = 0; k < PORTS; k++) begin
      if (!slot_starve && n_no_slot[k] != 0) fail($sformatf("rx %0d: %0d cells found no slot", k, n_no_slot[k]));
    end
    if (credit_replay) begin
      integer held;
      held = 0;
      for (int k = 0; k < PORTS; k++) held += n_resent_held[k];
      if (held == 0) fail("no cell resent while the credit was used up");
    end
    if (slot_starve && (n_no_slot[0] + n_no_slot[1] + n_no_slot[LINKS] + n_no_slot[LINKS+1]) == 0)
      fail("no slot shortage seen");
    if (stress && (all_start_cycles[0] == 0 || all_start_cycles[1] == 0))
      fail("links never started together");
    if (entry_errors && (entry_hits == 0 || leaked != entry_hits || entry_uncorr == 0)) begin
      fail($sformatf("%0d entries broken, %0d slots leaked, %0d uncorrectable reads", entry_hits, leaked,
                     entry_uncorr));
    end
    if (uncorr_rate != 0 && (n_bad_wire[0] + n_bad_wire[1]) == 0)
      fail("no uncorrectable read seen on the wire");
    for (int n = 0; n < 2; n++) begin
      for (int s = 0; s < IN_SLOTS; s++)
      if (in_busy[n][s]) fail($sformatf("node %0d: ingress slot %0d not freed", n, s));
      for (int s = 0; s < EG_SLOTS; s++) begin
        if (eg_busy[n][s] && eg_owner[n][s] >= 0)
          fail($sformatf("node %0d: egress slot %0d held", n, s));
      end
    end

    begin
      integer total_tx, total_rx, total_replay, total_shed;
      total_tx = 0;
      total_rx = 0;
      total_replay = 0;
      total_shed = 0;
      for (int k = 0; k < PORTS; k++) begin
        total_tx += n_new[k];
        total_rx += n_cell_rx[k];
        total_replay += n_replay[k];
        total_shed += n_shed[k];
      end
      $display("tb_link_%0s: %0d cells sent, %0d received, %0d replays, %0d control cells shed, %0d cycles",
               test_name, total_tx, total_rx, total_replay, total_shed, cycle);
    end
    if (malformed_rate > 0 && malformed_sent < 20)
      fail($sformatf("only %0d malformed control cells sent", malformed_sent));
    if (failures == 0) $display("TEST PASS tb_link_%0s", test_name);
    else $display("TEST FAIL tb_link_%0s: %0d check(s) failed", test_name, failures);
    $finish;
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on WIDTHEXPAND */
/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on BLKSEQ */
