// ============================================================================
// gsf_regs.v
// APB4 register file, counters and link health
// ============================================================================
`include "gsf_defs.vh"

module gsf_regs #(
    parameter NODES      = 16,
    parameter CLASSES    = 4,
    parameter LINKS      = 4,
    parameter IBUF_CELLS = 1024,
    parameter EBUF_CELLS = 1024,
    parameter VOQ_W      = $clog2(NODES * CLASSES)
) (
    input wire clk,
    input wire rst_n,

    // APB4 slave
    input  wire        s_apb_psel,
    input  wire        s_apb_penable,
    input  wire        s_apb_pwrite,
    input  wire [11:0] s_apb_paddr,
    input  wire [31:0] s_apb_pwdata,
    input  wire [ 3:0] s_apb_pstrb,
    input  wire [ 2:0] s_apb_pprot,
    output wire [31:0] s_apb_prdata,
    output wire        s_apb_pready,
    output wire        s_apb_pslverr,
    output wire        irq,

    // Initialization status of the RAM owners
    input wire init_done,

    // Configuration
    output wire                   cfg_enable,
    output wire                   cfg_enable_next,
    output wire [`GSF_NODE_W-1:0] cfg_node_id,
    output wire [      NODES-1:0] cfg_peer_present,
    output wire [            3:0] cfg_strict_level,
    output wire [  CLASSES*8-1:0] cfg_quantum,
    output wire [  CLASSES*8-1:0] cfg_class_weight,
    output wire [           15:0] cfg_shaper_rate,
    output wire [           15:0] cfg_shaper_burst,
    output wire [           15:0] cfg_age_time,
    output wire [           15:0] cfg_refresh_time,
    output wire [           15:0] cfg_loss_timeout,
    output wire [           15:0] cfg_resync_timer,
    output wire [            7:0] cfg_ctrl_gap,
    output wire [           15:0] cfg_replay_timeout,
    output wire [           15:0] cfg_ack_timer,
    output wire [            7:0] cfg_replay_limit,
    output wire                   scrub_en,

    // VOQ flush and indirect access
    output wire             flush_valid,
    input  wire             flush_ready,
    output wire [VOQ_W-1:0] flush_voq,
    output wire             ind_req_valid,
    input  wire             ind_req_ready,
    output wire             ind_req_write,
    output wire [VOQ_W-1:0] ind_req_voq,
    output wire [     15:0] ind_req_wdata,
    input  wire             ind_rsp_valid,
    input  wire [     15:0] ind_rsp_threshold,
    input  wire [     15:0] ind_rsp_occupancy,

    // PCS words seen by link training
    input wire [   LINKS-1:0] pcs_rx_valid,
    input wire [   LINKS-1:0] pcs_rx_ctl,
    input wire [LINKS*32-1:0] pcs_rx_data,
    input wire [   LINKS-1:0] pcs_tx_ready,

    // Link health
    input  wire [                  LINKS-1:0] pcs_lane_up,
    input  wire [LINKS*`GSF_IDLE_STATE_W-1:0] peer_train_state,
    input  wire [                  LINKS-1:0] rx_activity,
    input  wire [      LINKS*`GSF_NODE_W-1:0] peer_node_id,
    input  wire [     LINKS*`GSF_PLANE_W-1:0] peer_plane,
    input  wire [                  LINKS-1:0] replay_empty,
    input  wire                               mask_acked,
    output wire [                LINKS*3-1:0] link_state,
    output wire [LINKS*`GSF_IDLE_STATE_W-1:0] train_state,
    output wire [                  LINKS-1:0] link_admit,
    output wire [            `GSF_MASK_W-1:0] local_mask,
    output wire                               resync_all,

    // Events, counters and ECC reports
    input  wire [`GSF_EV_COUNT-1:0]    ev_node,
    input  wire [LINKS*`GSF_LEV_COUNT-1:0] ev_link,
    input  wire [`GSF_ECC_COUNT-1:0]   ecc_corr,
    input  wire [`GSF_ECC_COUNT-1:0]   ecc_uncorr,
    input  wire [`GSF_ECC_COUNT-1:0]   ecc_repair,

    // Status
    input wire [`GSF_SLOT_W:0] ibuf_free,
    input wire [`GSF_SLOT_W:0] ebuf_free,
    input wire [`GSF_SLOT_W:0] ebuf_unreserved,
    input wire [    NODES-1:0] peer_resync
);

  // Only byte 0 of each received word is decoded here, pprot is ignored and
  // the address is word aligned
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LINKS*32-1:0] unused_rx_data = pcs_rx_data;
  wire [2:0] unused_prot = s_apb_pprot;
  wire [1:0] unused_addr = s_apb_paddr[1:0];
  /* verilator lint_on UNUSEDSIGNAL */

  // ----------------------------------------------------------------------------
  // Constants
  // ----------------------------------------------------------------------------
  localparam NODE_EVENTS = `GSF_EV_COUNT;
  localparam LINK_EVENTS = `GSF_LEV_COUNT;
  localparam ECC_SOURCES = `GSF_ECC_COUNT;
  localparam LINK_BASE = NODE_EVENTS;
  localparam ECC_BASE = LINK_BASE + LINKS * LINK_EVENTS;
  localparam COUNT = ECC_BASE + 3 * ECC_SOURCES;
  localparam INDEX_W = $clog2(COUNT);
  localparam VOQS = NODES * CLASSES;
  localparam TW = `GSF_IDLE_STATE_W;
  localparam NW = `GSF_NODE_W;
  localparam PW = `GSF_PLANE_W;

  // Sources holding mirrored words: VOQ, CREDIT and REASM
  localparam [ECC_SOURCES-1:0] MIRRORED = 8'b0100_0011;

  // Register offsets
  localparam [11:0] A_ID = 12'h000;
  localparam [11:0] A_VERSION = 12'h004;
  localparam [11:0] A_BUILD = 12'h008;
  localparam [11:0] A_BUFFERS = 12'h00C;
  localparam [11:0] A_CTRL = 12'h010;
  localparam [11:0] A_NODE_ID = 12'h014;
  localparam [11:0] A_STATUS = 12'h018;
  localparam [11:0] A_PEER_PRESENT_LO = 12'h020;
  localparam [11:0] A_PEER_PRESENT_HI = 12'h024;
  localparam [11:0] A_PEER_RESYNC_LO = 12'h028;
  localparam [11:0] A_PEER_RESYNC_HI = 12'h02C;
  localparam [11:0] A_IBUF_FREE = 12'h030;
  localparam [11:0] A_EBUF_FREE = 12'h034;
  localparam [11:0] A_EBUF_UNRESERVED = 12'h038;
  localparam [11:0] A_LINK_ENABLE = 12'h040;
  localparam [11:0] A_LINK_STATUS = 12'h060;
  localparam [11:0] A_LINK_STATUS_END = 12'h074;
  localparam [11:0] A_INT_STATUS = 12'h080;
  localparam [11:0] A_INT_ENABLE = 12'h084;
  localparam [11:0] A_STRICT_LEVEL = 12'h0A0;
  localparam [11:0] A_QUANTUM0 = 12'h0A4;
  localparam [11:0] A_QUANTUM1 = 12'h0A8;
  localparam [11:0] A_WEIGHT0 = 12'h0AC;
  localparam [11:0] A_WEIGHT1 = 12'h0B0;
  localparam [11:0] A_SHAPER_RATE = 12'h0B4;
  localparam [11:0] A_SHAPER_BURST = 12'h0B8;
  localparam [11:0] A_AGE_TIME = 12'h0C0;
  localparam [11:0] A_REFRESH_TIME = 12'h0C4;
  localparam [11:0] A_LOSS_TIMEOUT = 12'h0C8;
  localparam [11:0] A_RESYNC_TIMER = 12'h0CC;
  localparam [11:0] A_CTRL_GAP = 12'h0D0;
  localparam [11:0] A_REPLAY_TIMEOUT = 12'h0D4;
  localparam [11:0] A_ACK_TIMER = 12'h0D8;
  localparam [11:0] A_RX_TIMEOUT = 12'h0DC;
  localparam [11:0] A_REPLAY_LIMIT = 12'h0E0;
  localparam [11:0] A_CRC_WINDOW = 12'h0E4;
  localparam [11:0] A_CRC_THRESHOLD = 12'h0E8;
  localparam [11:0] A_VOQ_SEL = 12'h100;
  localparam [11:0] A_VOQ_DATA = 12'h104;
  localparam [11:0] A_VOQ_OCC = 12'h108;
  localparam [11:0] A_VOQ_CMD = 12'h10C;
  localparam [11:0] A_NODE_CNT = 12'h400;
  localparam [11:0] A_NODE_CNT_END = 12'h460;
  localparam [11:0] A_LINK_CNT = 12'h500;
  localparam [11:0] A_LINK_CNT_END = 12'h67C;
  localparam [11:0] A_ECC_CNT = 12'h700;
  localparam [11:0] A_ECC_CNT_END = 12'h75C;

  // Fixed values
  localparam [31:0] ID_VALUE = 32'h4753_4600;
  localparam [31:0] VERSION_VALUE = 32'h0001_0000;
  localparam integer BUILD_VALUE = (LINKS << 12) | (CLASSES << 8) | NODES;
  localparam integer BUFFERS_VALUE = (EBUF_CELLS << 16) | IBUF_CELLS;

  // Reset values
  localparam integer STRICT_RESET = CLASSES;
  localparam [7:0] QUANTUM_RESET = 8'h08;
  localparam [7:0] WEIGHT_RESET = 8'h01;
  localparam [15:0] SHAPER_RATE_RESET = 16'h2492;
  localparam [15:0] SHAPER_BURST_RESET = 16'h0040;
  localparam [15:0] AGE_TIME_RESET = 16'h1000;
  localparam [15:0] REFRESH_TIME_RESET = 16'h0800;
  localparam [15:0] LOSS_TIMEOUT_RESET = 16'h0400;
  localparam [15:0] RESYNC_TIMER_RESET = 16'h0800;
  localparam [7:0] CTRL_GAP_RESET = 8'h40;
  localparam [15:0] REPLAY_TIMEOUT_RESET = 16'h0100;
  localparam [15:0] ACK_TIMER_RESET = 16'h0020;
  localparam [15:0] RX_TIMEOUT_RESET = 16'h0400;
  localparam [7:0] REPLAY_LIMIT_RESET = 8'h08;
  localparam [15:0] CRC_WINDOW_RESET = 16'h1000;
  localparam [7:0] CRC_THRESHOLD_RESET = 8'h08;

  // Interrupt causes
  localparam INT_W = 18;
  localparam INT_BEYOND = 8;
  localparam INT_NO_SLOT = 9;
  localparam INT_ECC_UNCORR = 10;
  localparam INT_ECC_REPAIR = 11;
  localparam INT_UNDERRUN = 12;
  localparam INT_WRITE_LATE = 13;
  localparam INT_RESYNC = 14;
  localparam INT_INIT_DONE = 15;
  localparam INT_LOST = 16;
  localparam INT_SATURATED = 17;

  // VOQ command bits and states
  localparam CMD_READ = 0;
  localparam CMD_WRITE = 1;
  localparam CMD_FLUSH = 2;
  localparam [1:0] VC_IDLE = 2'd0;
  localparam [1:0] VC_VOID = 2'd1;
  localparam [1:0] VC_REQ = 2'd2;
  localparam [1:0] VC_RSP = 2'd3;

  // ----------------------------------------------------------------------------
  // APB phases and byte lanes
  // ----------------------------------------------------------------------------
  wire [11:0] addr = {s_apb_paddr[11:2], 2'b00};
  wire setup = s_apb_psel && !s_apb_penable;
  wire access = rst_n && s_apb_psel && s_apb_penable;
  wire wr_access = access && s_apb_pwrite;
  wire rd_access = access && !s_apb_pwrite;
  wire [31:0] lane_mask = {
    {8{s_apb_pstrb[3]}}, {8{s_apb_pstrb[2]}}, {8{s_apb_pstrb[1]}}, {8{s_apb_pstrb[0]}}
  };

  function [31:0] merge;
    input [31:0] old;
    input [31:0] data;
    input [31:0] mask;
    begin
      merge = (old & ~mask) | (data & mask);
    end
  endfunction

  // ----------------------------------------------------------------------------
  // Counter address decode
  // ----------------------------------------------------------------------------
  wire [2:0] cnt_link = addr[8:6] - 3'd4;
  wire [3:0] cnt_event = addr[5:2];
  wire [1:0] cnt_group = addr[6:5];
  wire [2:0] cnt_source = addr[4:2];

  wire node_cnt = (addr >= A_NODE_CNT) && (addr <= A_NODE_CNT_END);
  wire link_cnt = (addr >= A_LINK_CNT) && (addr <= A_LINK_CNT_END) && (cnt_event < LINK_EVENTS);
  wire ecc_cnt = (addr >= A_ECC_CNT) && (addr <= A_ECC_CNT_END);
  wire cnt_mapped = node_cnt || link_cnt || ecc_cnt;
  wire link_present = ({29'd0, cnt_link} < LINKS);
  wire source_counts = (cnt_group != 2'd2) || MIRRORED[cnt_source];
  wire cnt_live = node_cnt || (link_cnt && link_present) || (ecc_cnt && source_counts);

  reg [INDEX_W-1:0] cnt_index;

  always @(*) begin
    if (node_cnt) begin
      cnt_index = addr[2+:INDEX_W];
    end else if (link_cnt) begin
      cnt_index = LINK_BASE[INDEX_W-1:0] + ({{(INDEX_W - 3) {1'b0}}, cnt_link} << 3) +
          ({{(INDEX_W - 3) {1'b0}}, cnt_link} << 1) + {{(INDEX_W - 4) {1'b0}}, cnt_event};
    end else begin
      cnt_index = ECC_BASE[INDEX_W-1:0] + {{(INDEX_W - 5) {1'b0}}, cnt_group, cnt_source};
    end
  end

  // ----------------------------------------------------------------------------
  // Counters
  // ----------------------------------------------------------------------------
  wire [COUNT-1:0] cnt_inc = {ecc_repair & MIRRORED, ecc_uncorr, ecc_corr, ev_link, ev_node};
  wire [31:0] cnt_value;
  wire cnt_saturated;
  wire cnt_uncorr;
  wire cnt_rd_go = rst_n && setup && !s_apb_pwrite && cnt_live;
  wire cnt_clr_go = wr_access && cnt_live && (s_apb_pstrb != 4'd0);

  gsf_regs_counters #(
      .COUNT  (COUNT),
      .INDEX_W(INDEX_W)
  ) u_counters (
      .clk       (clk),
      .rst_n     (rst_n),
      .inc       (cnt_inc),
      .rd_go     (cnt_rd_go),
      .rd_index  (cnt_index),
      .rd_value  (cnt_value),
      .clr_go    (cnt_clr_go),
      .clr_index (cnt_index),
      .scrub_en  (scrub_en),
      .saturated (cnt_saturated),
      .err_uncorr(cnt_uncorr)
  );

  // ----------------------------------------------------------------------------
  // Registers
  // ----------------------------------------------------------------------------
  reg enable_reg;
  reg scrub_reg;
  reg [NW-1:0] node_id_reg;
  reg [NODES-1:0] peer_present_reg;
  reg [LINKS-1:0] link_enable_reg;
  reg [INT_W-1:0] int_status_reg;
  reg [INT_W-1:0] int_enable_reg;
  reg [3:0] strict_level_reg;
  reg [CLASSES*8-1:0] quantum_reg;
  reg [CLASSES*8-1:0] weight_reg;
  reg [15:0] shaper_rate_reg;
  reg [15:0] shaper_burst_reg;
  reg [15:0] age_time_reg;
  reg [15:0] refresh_time_reg;
  reg [15:0] loss_timeout_reg;
  reg [15:0] resync_timer_reg;
  reg [7:0] ctrl_gap_reg;
  reg [15:0] replay_timeout_reg;
  reg [15:0] ack_timer_reg;
  reg [15:0] rx_timeout_reg;
  reg [7:0] replay_limit_reg;
  reg [15:0] crc_window_reg;
  reg [7:0] crc_threshold_reg;
  reg [8:0] voq_sel_reg;
  reg [15:0] voq_data_reg;
  reg [15:0] voq_occ_reg;
  reg [1:0] voq_state_reg;
  reg [2:0] voq_cmd_reg;
  reg [VOQ_W-1:0] voq_index_reg;
  reg [15:0] voq_wdata_reg;
  reg init_seen_reg;

  // Wide views of the per-node and per-class registers
  wire [63:0] present_view;
  wire [63:0] resync_view;
  wire [63:0] quantum_view;
  wire [63:0] weight_view;

  assign present_view[NODES-1:0]   = peer_present_reg;
  assign resync_view[NODES-1:0]    = peer_resync;
  assign quantum_view[CLASSES*8-1:0] = quantum_reg;
  assign weight_view[CLASSES*8-1:0] = weight_reg;

  generate
    if (NODES < 64) begin : gen_node_pad
      assign present_view[63:NODES] = {(64 - NODES) {1'b0}};
      assign resync_view[63:NODES]  = {(64 - NODES) {1'b0}};
    end
    if (CLASSES < 8) begin : gen_class_pad
      assign quantum_view[63:CLASSES*8] = {(64 - CLASSES * 8) {1'b0}};
      assign weight_view[63:CLASSES*8]  = {(64 - CLASSES * 8) {1'b0}};
    end
  endgenerate

  // Bits above the build's nodes and classes are dropped on write
  /* verilator lint_off UNUSEDSIGNAL */
  wire [63:0] present_write_lo = {
    present_view[63:32], merge(present_view[31:0], s_apb_pwdata, lane_mask)
  };
  wire [63:0] present_write_hi = {
    merge(present_view[63:32], s_apb_pwdata, lane_mask), present_view[31:0]
  };
  wire [63:0] quantum_write_0 = {
    quantum_view[63:32], merge(quantum_view[31:0], s_apb_pwdata, lane_mask)
  };
  wire [63:0] quantum_write_1 = {
    merge(quantum_view[63:32], s_apb_pwdata, lane_mask), quantum_view[31:0]
  };
  wire [63:0] weight_write_0 = {
    weight_view[63:32], merge(weight_view[31:0], s_apb_pwdata, lane_mask)
  };
  wire [63:0] weight_write_1 = {
    merge(weight_view[63:32], s_apb_pwdata, lane_mask), weight_view[31:0]
  };
  wire [31:0] voq_sel_write = merge({23'd0, voq_sel_reg}, s_apb_pwdata, lane_mask);
  /* verilator lint_on UNUSEDSIGNAL */

  // Merged write values of the narrow registers
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] ctrl_write = merge({30'd0, scrub_reg, enable_reg}, s_apb_pwdata, lane_mask);
  wire [31:0] node_id_write = merge({{(32 - NW) {1'b0}}, node_id_reg}, s_apb_pwdata, lane_mask);
  wire [31:0] link_enable_write = merge(
      {{(32 - LINKS) {1'b0}}, link_enable_reg}, s_apb_pwdata, lane_mask
  );
  wire [31:0] int_enable_write = merge(
      {{(32 - INT_W) {1'b0}}, int_enable_reg}, s_apb_pwdata, lane_mask
  );
  wire [31:0] strict_write = merge({28'd0, strict_level_reg}, s_apb_pwdata, lane_mask);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [15:0] data16 = s_apb_pwdata[15:0];
  wire [15:0] mask16 = lane_mask[15:0];
  wire [7:0] data8 = s_apb_pwdata[7:0];
  wire [7:0] mask8 = lane_mask[7:0];

  function [15:0] merge16;
    input [15:0] old;
    input [15:0] data;
    input [15:0] mask;
    begin
      merge16 = (old & ~mask) | (data & mask);
    end
  endfunction

  function [7:0] merge8;
    input [7:0] old;
    input [7:0] data;
    input [7:0] mask;
    begin
      merge8 = (old & ~mask) | (data & mask);
    end
  endfunction

  // Valid interrupt bits: one per link, then the node causes
  wire [INT_W-1:0] int_valid;
  assign int_valid[5:0] = {{(6 - LINKS) {1'b0}}, {LINKS{1'b1}}};
  assign int_valid[7:6] = 2'b00;
  assign int_valid[INT_W-1:8] = {(INT_W - 8) {1'b1}};

  // ----------------------------------------------------------------------------
  // Configuration writes
  // ----------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      scrub_reg          <= 1'b0;
      node_id_reg        <= {NW{1'b0}};
      peer_present_reg   <= {NODES{1'b0}};
      link_enable_reg    <= {LINKS{1'b0}};
      int_enable_reg     <= {INT_W{1'b0}};
      strict_level_reg   <= STRICT_RESET[3:0];
      quantum_reg        <= {CLASSES{QUANTUM_RESET}};
      weight_reg         <= {CLASSES{WEIGHT_RESET}};
      shaper_rate_reg    <= SHAPER_RATE_RESET;
      shaper_burst_reg   <= SHAPER_BURST_RESET;
      age_time_reg       <= AGE_TIME_RESET;
      refresh_time_reg   <= REFRESH_TIME_RESET;
      loss_timeout_reg   <= LOSS_TIMEOUT_RESET;
      resync_timer_reg   <= RESYNC_TIMER_RESET;
      ctrl_gap_reg       <= CTRL_GAP_RESET;
      replay_timeout_reg <= REPLAY_TIMEOUT_RESET;
      ack_timer_reg      <= ACK_TIMER_RESET;
      rx_timeout_reg     <= RX_TIMEOUT_RESET;
      replay_limit_reg   <= REPLAY_LIMIT_RESET;
      crc_window_reg     <= CRC_WINDOW_RESET;
      crc_threshold_reg  <= CRC_THRESHOLD_RESET;
      voq_sel_reg        <= 9'd0;
    end else if (wr_access) begin
      case (addr)
        A_CTRL: scrub_reg <= ctrl_write[1];
        A_NODE_ID: if (!enable_reg) node_id_reg <= node_id_write[NW-1:0];
        A_PEER_PRESENT_LO: peer_present_reg <= present_write_lo[NODES-1:0];
        A_PEER_PRESENT_HI: peer_present_reg <= present_write_hi[NODES-1:0];
        A_LINK_ENABLE: link_enable_reg <= link_enable_write[LINKS-1:0];
        A_INT_ENABLE: int_enable_reg <= int_enable_write[INT_W-1:0] & int_valid;
        A_STRICT_LEVEL: strict_level_reg <= strict_write[3:0];
        A_QUANTUM0: quantum_reg <= quantum_write_0[CLASSES*8-1:0];
        A_QUANTUM1: quantum_reg <= quantum_write_1[CLASSES*8-1:0];
        A_WEIGHT0: weight_reg <= weight_write_0[CLASSES*8-1:0];
        A_WEIGHT1: weight_reg <= weight_write_1[CLASSES*8-1:0];
        A_SHAPER_RATE: shaper_rate_reg <= merge16(shaper_rate_reg, data16, mask16);
        A_SHAPER_BURST: shaper_burst_reg <= merge16(shaper_burst_reg, data16, mask16);
        A_AGE_TIME: age_time_reg <= merge16(age_time_reg, data16, mask16);
        A_REFRESH_TIME: refresh_time_reg <= merge16(refresh_time_reg, data16, mask16);
        A_LOSS_TIMEOUT: loss_timeout_reg <= merge16(loss_timeout_reg, data16, mask16);
        A_RESYNC_TIMER: resync_timer_reg <= merge16(resync_timer_reg, data16, mask16);
        A_CTRL_GAP: ctrl_gap_reg <= merge8(ctrl_gap_reg, data8, mask8);
        A_REPLAY_TIMEOUT: replay_timeout_reg <= merge16(replay_timeout_reg, data16, mask16);
        A_ACK_TIMER: ack_timer_reg <= merge16(ack_timer_reg, data16, mask16);
        A_RX_TIMEOUT: rx_timeout_reg <= merge16(rx_timeout_reg, data16, mask16);
        A_REPLAY_LIMIT: replay_limit_reg <= merge8(replay_limit_reg, data8, mask8);
        A_CRC_WINDOW: crc_window_reg <= merge16(crc_window_reg, data16, mask16);
        A_CRC_THRESHOLD: crc_threshold_reg <= merge8(crc_threshold_reg, data8, mask8);
        A_VOQ_SEL: voq_sel_reg <= voq_sel_write[8:0];
        default: ;
      endcase
    end
  end

  // ----------------------------------------------------------------------------
  // Node enable
  // ----------------------------------------------------------------------------
  // The segmenter registers its ready from the value that CTRL.ENABLE takes
  // next, so that value must come from a flop too. It is decoded in the
  // setup phase, which APB always follows with the access phase, and
  // enable_reg takes it one cycle later, at the end of the access phase.
  reg  enable_next_reg;

  wire ctrl_setup_write = setup && s_apb_pwrite && (addr == A_CTRL) && s_apb_pstrb[0];

  always @(posedge clk) begin
    if (!rst_n) begin
      enable_next_reg <= 1'b0;
      enable_reg      <= 1'b0;
    end else begin
      if (ctrl_setup_write) begin
        enable_next_reg <= s_apb_pwdata[0];
      end
      enable_reg <= enable_next_reg;
    end
  end

  // ----------------------------------------------------------------------------
  // Initialization status
  // ----------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      init_seen_reg <= 1'b0;
    end else if (init_done) begin
      init_seen_reg <= 1'b1;
    end
  end

  // ----------------------------------------------------------------------------
  // VOQ indirect access and flush
  // ----------------------------------------------------------------------------
  wire [2:0] cmd_bits = s_apb_pwdata[2:0] & {3{s_apb_pstrb[0]}};
  wire cmd_one_hot = (cmd_bits == 3'b001) || (cmd_bits == 3'b010) || (cmd_bits == 3'b100);
  wire cmd_start = wr_access && (addr == A_VOQ_CMD) && (voq_state_reg == VC_IDLE) && cmd_one_hot;
  wire cmd_in_range = ({23'd0, voq_sel_reg} < VOQS);
  wire cmd_flush = voq_cmd_reg[CMD_FLUSH];
  wire cmd_req = (voq_state_reg == VC_REQ) && init_seen_reg;
  wire cmd_taken = cmd_flush ? (cmd_req && flush_ready) : (cmd_req && ind_req_ready);

  always @(posedge clk) begin
    if (!rst_n) begin
      voq_state_reg <= VC_IDLE;
      voq_cmd_reg   <= 3'd0;
    end else begin
      case (voq_state_reg)
        VC_IDLE: begin
          if (cmd_start) begin
            voq_state_reg <= cmd_in_range ? VC_REQ : VC_VOID;
            voq_cmd_reg   <= cmd_bits;
          end
        end
        VC_VOID: voq_state_reg <= VC_IDLE;
        VC_REQ: begin
          if (cmd_taken) begin
            voq_state_reg <= cmd_flush ? VC_IDLE : VC_RSP;
          end
        end
        default: begin
          if (ind_rsp_valid) begin
            voq_state_reg <= VC_IDLE;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (cmd_start) begin
      voq_index_reg <= voq_sel_reg[VOQ_W-1:0];
      voq_wdata_reg <= voq_data_reg;
    end
  end

  wire voq_rsp_read = (voq_state_reg == VC_RSP) && ind_rsp_valid && voq_cmd_reg[CMD_READ];

  always @(posedge clk) begin
    if (!rst_n) begin
      voq_data_reg <= 16'd0;
      voq_occ_reg  <= 16'd0;
    end else if (voq_rsp_read) begin
      voq_data_reg <= ind_rsp_threshold;
      voq_occ_reg  <= ind_rsp_occupancy;
    end else if (wr_access && (addr == A_VOQ_DATA)) begin
      voq_data_reg <= merge16(voq_data_reg, data16, mask16);
    end
  end

  wire voq_busy = (voq_state_reg != VC_IDLE);

  // ----------------------------------------------------------------------------
  // Link health
  // ----------------------------------------------------------------------------
  wire [LINKS-1:0] enter_down;
  wire [LINKS*3-1:0] link_cause;
  wire [`GSF_LINKS_MAX*32-1:0] link_status_view;

  // The peer controller registers its acknowledgement against local_mask,
  // so it is a cycle old. It is taken as low in the cycle after the mask
  // changes, to avoid a link leaving draining on the acknowledgement of the
  // mask it had before.
  reg [`GSF_MASK_W-1:0] mask_seen_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      mask_seen_reg <= {`GSF_MASK_W{1'b0}};
    end else begin
      mask_seen_reg <= local_mask;
    end
  end

  wire mask_acked_now = mask_acked && (local_mask == mask_seen_reg);

  genvar l;
  generate
    for (l = 0; l < LINKS; l = l + 1) begin : gen_link
      gsf_link_health u_health (
          .clk              (clk),
          .rst_n            (rst_n),
          .init_done        (init_seen_reg),
          .enable           (link_enable_reg[l]),
          .lane_up          (pcs_lane_up[l]),
          .rx_valid         (pcs_rx_valid[l]),
          .rx_ctl           (pcs_rx_ctl[l]),
          .rx_code          (pcs_rx_data[l*32+:8]),
          .tx_ready         (pcs_tx_ready[l]),
          .peer_train_state (peer_train_state[l*TW+:TW]),
          .rx_activity      (rx_activity[l]),
          .replay_empty     (replay_empty[l]),
          .mask_acked       (mask_acked_now),
          .ev_replay_limit  (ev_link[l*LINK_EVENTS+`GSF_LEV_REPLAY_LIM]),
          .ev_crc_err       (ev_link[l*LINK_EVENTS+`GSF_LEV_CRC_ERR]),
          .ev_lcw_err       (ev_link[l*LINK_EVENTS+`GSF_LEV_LCW_ERR]),
          .cfg_rx_timeout   (rx_timeout_reg),
          .cfg_replay_limit (replay_limit_reg),
          .cfg_crc_window   (crc_window_reg),
          .cfg_crc_threshold(crc_threshold_reg),
          .cfg_loss_timeout (loss_timeout_reg),
          .state            (link_state[l*3+:3]),
          .state_up         (link_admit[l]),
          .train            (train_state[l*TW+:TW]),
          .cause            (link_cause[l*3+:3]),
          .enter_down       (enter_down[l])
      );

      // The spray unit and the peer controller take the up flag from its own
      // flop instead of decoding the state that the link pair also loads
      assign local_mask[l] = link_admit[l];

      assign link_status_view[l*32+:32] = {
        5'd0,
        peer_plane[l*PW+:PW],
        2'd0,
        peer_node_id[l*NW+:NW],
        1'b0,
        link_cause[l*3+:3],
        2'd0,
        replay_empty[l],
        pcs_lane_up[l],
        peer_train_state[l*TW+:TW],
        train_state[l*TW+:TW],
        1'b0,
        link_state[l*3+:3]
      };
    end

    if (LINKS < `GSF_MASK_W) begin : gen_mask_pad
      assign local_mask[`GSF_MASK_W-1:LINKS] = {(`GSF_MASK_W - LINKS) {1'b0}};
    end

    if (LINKS < `GSF_LINKS_MAX) begin : gen_status_pad
      assign link_status_view[`GSF_LINKS_MAX*32-1:LINKS*32] = {(`GSF_LINKS_MAX - LINKS) * 32{1'b0}};
    end
  endgenerate

  // ----------------------------------------------------------------------------
  // Interrupts
  // ----------------------------------------------------------------------------
  reg [INT_W-1:0] int_cause;
  integer link;

  always @(*) begin
    int_cause = {INT_W{1'b0}};
    for (link = 0; link < LINKS; link = link + 1) begin
      int_cause[link] = enter_down[link];
      int_cause[INT_NO_SLOT] = int_cause[INT_NO_SLOT] || ev_link[link*LINK_EVENTS+`GSF_LEV_NO_SLOT];
      int_cause[INT_UNDERRUN] = int_cause[INT_UNDERRUN] ||
          ev_link[link*LINK_EVENTS+`GSF_LEV_UNDERRUN];
    end
    int_cause[INT_BEYOND]     = ev_node[`GSF_EV_BEYOND];
    int_cause[INT_ECC_UNCORR] = (|ecc_uncorr) || cnt_uncorr;
    int_cause[INT_ECC_REPAIR] = |(ecc_repair & MIRRORED);
    int_cause[INT_WRITE_LATE] = ev_node[`GSF_EV_WRITE_LATE];
    int_cause[INT_RESYNC]     = ev_node[`GSF_EV_RESYNC];
    int_cause[INT_INIT_DONE]  = init_done && !init_seen_reg;
    int_cause[INT_LOST]       = ev_node[`GSF_EV_LOST];
    int_cause[INT_SATURATED]  = cnt_saturated;
  end

  wire [INT_W-1:0] int_clear = (wr_access && (addr == A_INT_STATUS)) ? (s_apb_pwdata[INT_W-1:0] &
      lane_mask[INT_W-1:0]) : {INT_W{1'b0}};

  wire [INT_W-1:0] int_status_next = ((int_status_reg & ~int_clear) | int_cause) & int_valid;
  wire [INT_W-1:0] int_enable_next = (wr_access && (addr == A_INT_ENABLE)) ?
      (int_enable_write[INT_W-1:0] & int_valid) : int_enable_reg;

  // irq is registered from the next values of both registers, so it still
  // follows a cause or a write in the next cycle
  reg irq_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      int_status_reg <= {INT_W{1'b0}};
      irq_reg        <= 1'b0;
    end else begin
      int_status_reg <= int_status_next;
      irq_reg        <= |(int_status_next & int_enable_next);
    end
  end

  // ----------------------------------------------------------------------------
  // Read data
  // ----------------------------------------------------------------------------
  wire [ 2:0] status_link = addr[4:2];
  wire [31:0] link_status_word = link_status_view[status_link*32+:32];

  wire [11:0] ibuf_free_word = init_seen_reg ? ibuf_free : 12'd0;
  wire [11:0] ebuf_free_word = init_seen_reg ? ebuf_free : 12'd0;
  wire [11:0] ebuf_unreserved_word = init_seen_reg ? ebuf_unreserved : 12'd0;

  reg  [31:0] read_word;
  reg         read_mapped;

  always @(*) begin
    read_mapped = 1'b1;
    case (addr)
      A_ID:              read_word = ID_VALUE;
      A_VERSION:         read_word = VERSION_VALUE;
      A_BUILD:           read_word = BUILD_VALUE[31:0];
      A_BUFFERS:         read_word = BUFFERS_VALUE[31:0];
      A_CTRL:            read_word = {30'd0, scrub_reg, enable_reg};
      A_NODE_ID:         read_word = {{(32 - NW) {1'b0}}, node_id_reg};
      A_STATUS:          read_word = {18'd0, local_mask, 6'd0, mask_acked_now, init_seen_reg};
      A_PEER_PRESENT_LO: read_word = present_view[31:0];
      A_PEER_PRESENT_HI: read_word = present_view[63:32];
      A_PEER_RESYNC_LO:  read_word = resync_view[31:0];
      A_PEER_RESYNC_HI:  read_word = resync_view[63:32];
      A_IBUF_FREE:       read_word = {20'd0, ibuf_free_word};
      A_EBUF_FREE:       read_word = {20'd0, ebuf_free_word};
      A_EBUF_UNRESERVED: read_word = {20'd0, ebuf_unreserved_word};
      A_LINK_ENABLE:     read_word = {{(32 - LINKS) {1'b0}}, link_enable_reg};
      A_INT_STATUS:      read_word = {{(32 - INT_W) {1'b0}}, int_status_reg};
      A_INT_ENABLE:      read_word = {{(32 - INT_W) {1'b0}}, int_enable_reg};
      A_STRICT_LEVEL:    read_word = {28'd0, strict_level_reg};
      A_QUANTUM0:        read_word = quantum_view[31:0];
      A_QUANTUM1:        read_word = quantum_view[63:32];
      A_WEIGHT0:         read_word = weight_view[31:0];
      A_WEIGHT1:         read_word = weight_view[63:32];
      A_SHAPER_RATE:     read_word = {16'd0, shaper_rate_reg};
      A_SHAPER_BURST:    read_word = {16'd0, shaper_burst_reg};
      A_AGE_TIME:        read_word = {16'd0, age_time_reg};
      A_REFRESH_TIME:    read_word = {16'd0, refresh_time_reg};
      A_LOSS_TIMEOUT:    read_word = {16'd0, loss_timeout_reg};
      A_RESYNC_TIMER:    read_word = {16'd0, resync_timer_reg};
      A_CTRL_GAP:        read_word = {24'd0, ctrl_gap_reg};
      A_REPLAY_TIMEOUT:  read_word = {16'd0, replay_timeout_reg};
      A_ACK_TIMER:       read_word = {16'd0, ack_timer_reg};
      A_RX_TIMEOUT:      read_word = {16'd0, rx_timeout_reg};
      A_REPLAY_LIMIT:    read_word = {24'd0, replay_limit_reg};
      A_CRC_WINDOW:      read_word = {16'd0, crc_window_reg};
      A_CRC_THRESHOLD:   read_word = {24'd0, crc_threshold_reg};
      A_VOQ_SEL:         read_word = {23'd0, voq_sel_reg};
      A_VOQ_DATA:        read_word = {16'd0, voq_data_reg};
      A_VOQ_OCC:         read_word = {16'd0, voq_occ_reg};
      A_VOQ_CMD:         read_word = {voq_busy, 31'd0};
      default: begin
        if ((addr >= A_LINK_STATUS) && (addr <= A_LINK_STATUS_END)) begin
          read_word = link_status_word;
        end else if (cnt_mapped) begin
          read_word = 32'd0;
        end else begin
          read_word   = 32'd0;
          read_mapped = 1'b0;
        end
      end
    endcase
  end

  // ----------------------------------------------------------------------------
  // Read data registers
  // ----------------------------------------------------------------------------
  // A read takes two wait states. The register word is taken in the first
  // access cycle, while the counter pipeline registers the RAM word read in
  // the setup phase. The counter sum is added in the second access cycle and
  // the word is driven in the third. prdata_reg is zero in every other cycle.
  // pready and pslverr are registered too. A write raises them from its
  // setup phase.
  reg         rd_wait_reg;
  reg         rd_last_reg;
  reg  [31:0] read_word_reg;
  reg         read_cnt_reg;
  reg         read_mapped_reg;
  reg  [31:0] prdata_reg;
  reg         pready_reg;
  reg         pslverr_reg;

  wire        rd_first = rd_access && !rd_wait_reg && !rd_last_reg;
  wire        rd_second = rd_access && rd_wait_reg;
  wire        write_done = setup && s_apb_pwrite;
  wire [31:0] cnt_word = read_cnt_reg ? cnt_value : 32'd0;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_wait_reg     <= 1'b0;
      rd_last_reg     <= 1'b0;
      read_word_reg   <= 32'd0;
      read_cnt_reg    <= 1'b0;
      read_mapped_reg <= 1'b0;
      prdata_reg      <= 32'd0;
      pready_reg      <= 1'b0;
      pslverr_reg     <= 1'b0;
    end else begin
      rd_wait_reg     <= rd_first;
      rd_last_reg     <= rd_second;
      read_word_reg   <= rd_first ? read_word : 32'd0;
      read_cnt_reg    <= rd_first && cnt_mapped && cnt_live;
      read_mapped_reg <= rd_first && read_mapped;
      prdata_reg      <= rd_second ? (read_word_reg | cnt_word) : 32'd0;
      pready_reg      <= write_done || rd_second;
      pslverr_reg     <= (write_done && !read_mapped) || (rd_second && !read_mapped_reg);
    end
  end

  // ----------------------------------------------------------------------------
  // Outputs
  // ----------------------------------------------------------------------------
  // Zero quantum and weight fields are taken as one
  genvar c;
  generate
    for (c = 0; c < CLASSES; c = c + 1) begin : gen_class
      wire [7:0] quantum = quantum_reg[c*8+:8];
      wire [7:0] weight = weight_reg[c*8+:8];
      assign cfg_quantum[c*8+:8]      = (quantum == 8'd0) ? 8'd1 : quantum;
      assign cfg_class_weight[c*8+:8] = (weight == 8'd0) ? 8'd1 : weight;
    end
  endgenerate

  assign s_apb_prdata       = prdata_reg;
  assign s_apb_pready       = pready_reg;
  assign s_apb_pslverr      = pslverr_reg;
  assign irq                = irq_reg;

  assign cfg_enable         = enable_reg;
  assign cfg_enable_next    = enable_next_reg;
  assign cfg_node_id        = node_id_reg;
  assign cfg_peer_present   = peer_present_reg;
  assign cfg_strict_level   = strict_level_reg;
  assign cfg_shaper_rate    = shaper_rate_reg;
  assign cfg_shaper_burst   = shaper_burst_reg;
  assign cfg_age_time       = age_time_reg;
  assign cfg_refresh_time   = refresh_time_reg;
  assign cfg_loss_timeout   = loss_timeout_reg;
  assign cfg_resync_timer   = resync_timer_reg;
  assign cfg_ctrl_gap       = ctrl_gap_reg;
  assign cfg_replay_timeout = replay_timeout_reg;
  assign cfg_ack_timer      = ack_timer_reg;
  assign cfg_replay_limit   = replay_limit_reg;
  assign scrub_en           = scrub_reg;

  assign flush_valid        = cmd_req && cmd_flush;
  assign flush_voq          = voq_index_reg;
  assign ind_req_valid      = cmd_req && !cmd_flush;
  assign ind_req_write      = voq_cmd_reg[CMD_WRITE];
  assign ind_req_voq        = voq_index_reg;
  assign ind_req_wdata      = voq_wdata_reg;
  assign resync_all         = |enter_down;

endmodule
