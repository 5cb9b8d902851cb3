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
    input wire unit_rst_n,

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

  // pprot is ignored and the address is word aligned
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2:0] unused_prot = s_apb_pprot;
  wire [1:0] unused_addr = s_apb_paddr[1:0];
  /* verilator lint_on UNUSEDSIGNAL */

  // ----------------------------------------------------------------------------
  // Unit outputs
  // ----------------------------------------------------------------------------
  // The units enter and leave reset one cycle after this file, so at the
  // first edge after a reset of one cycle they still present their state
  // from before it. Their outputs are taken at reset values while
  // unit_rst_n is low.
  localparam TRAIN_W = LINKS * `GSF_IDLE_STATE_W;
  localparam PEER_W = LINKS * `GSF_NODE_W;
  localparam PLANE_W = LINKS * `GSF_PLANE_W;
  localparam LINK_EV_W = LINKS * `GSF_LEV_COUNT;

  wire                      live_init_done;
  wire                      live_flush_ready;
  wire                      live_ind_req_ready;
  wire                      live_ind_rsp_valid;
  wire [       TRAIN_W-1:0] live_peer_train_state;
  wire [         LINKS-1:0] live_rx_activity;
  wire [        PEER_W-1:0] live_peer_node_id;
  wire [       PLANE_W-1:0] live_peer_plane;
  wire [         LINKS-1:0] live_replay_empty;
  wire                      live_mask_acked;
  wire [         NODES-1:0] live_peer_resync;
  wire [ `GSF_EV_COUNT-1:0] live_ev_node;
  wire [     LINK_EV_W-1:0] live_ev_link;
  wire [`GSF_ECC_COUNT-1:0] live_ecc_corr;
  wire [`GSF_ECC_COUNT-1:0] live_ecc_uncorr;
  wire [`GSF_ECC_COUNT-1:0] live_ecc_repair;

  assign live_init_done        = init_done && unit_rst_n;
  assign live_flush_ready      = flush_ready && unit_rst_n;
  assign live_ind_req_ready    = ind_req_ready && unit_rst_n;
  assign live_ind_rsp_valid    = ind_rsp_valid && unit_rst_n;
  assign live_peer_train_state = peer_train_state & {TRAIN_W{unit_rst_n}};
  assign live_rx_activity      = rx_activity & {LINKS{unit_rst_n}};
  assign live_peer_node_id     = peer_node_id & {PEER_W{unit_rst_n}};
  assign live_peer_plane       = peer_plane & {PLANE_W{unit_rst_n}};
  assign live_replay_empty     = replay_empty | {LINKS{!unit_rst_n}};
  assign live_mask_acked       = mask_acked && unit_rst_n;
  assign live_peer_resync      = peer_resync & {NODES{unit_rst_n}};
  assign live_ev_node          = ev_node & {`GSF_EV_COUNT{unit_rst_n}};
  assign live_ev_link          = ev_link & {LINK_EV_W{unit_rst_n}};
  assign live_ecc_corr         = ecc_corr & {`GSF_ECC_COUNT{unit_rst_n}};
  assign live_ecc_uncorr       = ecc_uncorr & {`GSF_ECC_COUNT{unit_rst_n}};
  assign live_ecc_repair       = ecc_repair & {`GSF_ECC_COUNT{unit_rst_n}};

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
  localparam NW = `GSF_NODE_W;

  // Sources holding mirrored words: VOQ, CREDIT and REASM
  localparam [ECC_SOURCES-1:0] MIRRORED = 8'b0100_0011;

  // Register offsets
  `include "gsf_regs_map.vh"

  // Fixed values
  localparam [31:0] ID_VALUE = 32'h4753_4600;
  localparam [31:0] VERSION_VALUE = 32'h0001_0000;
  localparam integer BUILD_VALUE = (LINKS << 12) | (CLASSES << 8) | NODES;
  localparam integer BUFFERS_VALUE = (EBUF_CELLS << 16) | IBUF_CELLS;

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
  wire [COUNT-1:0] cnt_inc = {
    live_ecc_repair & MIRRORED, live_ecc_uncorr, live_ecc_corr, live_ev_link, live_ev_node
  };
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
  reg [INT_W-1:0] int_status_reg;
  reg init_seen_reg;

  wire [LINKS-1:0] link_enable;
  wire [INT_W-1:0] int_enable;
  wire [INT_W-1:0] int_enable_next;
  wire [15:0] rx_timeout;
  wire [15:0] crc_window;
  wire [7:0] crc_threshold;
  wire [8:0] voq_sel;

  // Wide views of the per-node and per-class registers
  wire [63:0] present_view;
  wire [63:0] resync_view;
  wire [63:0] quantum_view;
  wire [63:0] weight_view;

  assign resync_view[NODES-1:0] = live_peer_resync;

  generate
    if (NODES < 64) begin : gen_node_pad
      assign resync_view[63:NODES] = {(64 - NODES) {1'b0}};
    end
  endgenerate

  // Valid interrupt bits: one per link, then the node causes
  wire [INT_W-1:0] int_valid;
  assign int_valid[5:0] = {{(6 - LINKS) {1'b0}}, {LINKS{1'b1}}};
  assign int_valid[7:6] = 2'b00;
  assign int_valid[INT_W-1:8] = {(INT_W - 8) {1'b1}};

  // ----------------------------------------------------------------------------
  // Configuration registers
  // ----------------------------------------------------------------------------
  gsf_regs_config #(
      .NODES  (NODES),
      .CLASSES(CLASSES),
      .LINKS  (LINKS),
      .INT_W  (INT_W)
  ) u_config (
      .clk             (clk),
      .rst_n           (rst_n),
      .wr_access       (wr_access),
      .addr            (addr),
      .wdata           (s_apb_pwdata),
      .lane_mask       (lane_mask),
      .enable          (enable_reg),
      .scrub           (scrub_en),
      .node_id         (cfg_node_id),
      .peer_present    (cfg_peer_present),
      .link_enable     (link_enable),
      .int_enable      (int_enable),
      .strict_level    (cfg_strict_level),
      .shaper_rate     (cfg_shaper_rate),
      .shaper_burst    (cfg_shaper_burst),
      .age_time        (cfg_age_time),
      .refresh_time    (cfg_refresh_time),
      .loss_timeout    (cfg_loss_timeout),
      .resync_timer    (cfg_resync_timer),
      .ctrl_gap        (cfg_ctrl_gap),
      .replay_timeout  (cfg_replay_timeout),
      .ack_timer       (cfg_ack_timer),
      .rx_timeout      (rx_timeout),
      .replay_limit    (cfg_replay_limit),
      .crc_window      (crc_window),
      .crc_threshold   (crc_threshold),
      .voq_sel         (voq_sel),
      .int_valid       (int_valid),
      .int_enable_next (int_enable_next),
      .present_view    (present_view),
      .quantum_view    (quantum_view),
      .weight_view     (weight_view),
      .cfg_quantum     (cfg_quantum),
      .cfg_class_weight(cfg_class_weight)
  );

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
    end else if (live_init_done) begin
      init_seen_reg <= 1'b1;
    end
  end

  // ----------------------------------------------------------------------------
  // VOQ indirect access and flush
  // ----------------------------------------------------------------------------
  wire [15:0] voq_data;
  wire [15:0] voq_occ;
  wire voq_busy;

  gsf_regs_voq #(
      .NODES  (NODES),
      .CLASSES(CLASSES),
      .VOQ_W  (VOQ_W)
  ) u_voq (
      .clk              (clk),
      .rst_n            (rst_n),
      .init_done        (init_seen_reg),
      .wr_access        (wr_access),
      .addr             (addr),
      .wdata            (s_apb_pwdata[15:0]),
      .wmask            (lane_mask[15:0]),
      .lane0_strobe     (s_apb_pstrb[0]),
      .voq_sel          (voq_sel),
      .voq_data         (voq_data),
      .voq_occ          (voq_occ),
      .voq_busy         (voq_busy),
      .flush_valid      (flush_valid),
      .flush_ready      (live_flush_ready),
      .flush_voq        (flush_voq),
      .ind_req_valid    (ind_req_valid),
      .ind_req_ready    (live_ind_req_ready),
      .ind_req_write    (ind_req_write),
      .ind_req_voq      (ind_req_voq),
      .ind_req_wdata    (ind_req_wdata),
      .ind_rsp_valid    (live_ind_rsp_valid),
      .ind_rsp_threshold(ind_rsp_threshold),
      .ind_rsp_occupancy(ind_rsp_occupancy)
  );

  // ----------------------------------------------------------------------------
  // Link health
  // ----------------------------------------------------------------------------
  wire [LINKS-1:0] enter_down;
  wire mask_acked_now;
  wire [`GSF_LINKS_MAX*32-1:0] link_status_view;

  gsf_regs_health #(
      .LINKS(LINKS)
  ) u_links (
      .clk              (clk),
      .rst_n            (rst_n),
      .init_done        (init_seen_reg),
      .link_enable      (link_enable),
      .cfg_rx_timeout   (rx_timeout),
      .cfg_replay_limit (cfg_replay_limit),
      .cfg_crc_window   (crc_window),
      .cfg_crc_threshold(crc_threshold),
      .cfg_loss_timeout (cfg_loss_timeout),
      .pcs_rx_valid     (pcs_rx_valid),
      .pcs_rx_ctl       (pcs_rx_ctl),
      .pcs_rx_data      (pcs_rx_data),
      .pcs_tx_ready     (pcs_tx_ready),
      .pcs_lane_up      (pcs_lane_up),
      .peer_train_state (live_peer_train_state),
      .rx_activity      (live_rx_activity),
      .peer_node_id     (live_peer_node_id),
      .peer_plane       (live_peer_plane),
      .replay_empty     (live_replay_empty),
      .mask_acked       (live_mask_acked),
      .ev_link          (live_ev_link),
      .link_state       (link_state),
      .train_state      (train_state),
      .link_admit       (link_admit),
      .local_mask       (local_mask),
      .enter_down       (enter_down),
      .mask_acked_now   (mask_acked_now),
      .link_status_view (link_status_view)
  );

  // ----------------------------------------------------------------------------
  // Interrupts
  // ----------------------------------------------------------------------------
  reg [INT_W-1:0] int_cause;
  integer link;

  always @(*) begin
    int_cause = {INT_W{1'b0}};
    for (link = 0; link < LINKS; link = link + 1) begin
      int_cause[link] = enter_down[link];
      int_cause[INT_NO_SLOT] = int_cause[INT_NO_SLOT] ||
          live_ev_link[link*LINK_EVENTS+`GSF_LEV_NO_SLOT];
      int_cause[INT_UNDERRUN] = int_cause[INT_UNDERRUN] ||
          live_ev_link[link*LINK_EVENTS+`GSF_LEV_UNDERRUN];
    end
    int_cause[INT_BEYOND]     = live_ev_node[`GSF_EV_BEYOND];
    int_cause[INT_ECC_UNCORR] = (|live_ecc_uncorr) || cnt_uncorr;
    int_cause[INT_ECC_REPAIR] = |(live_ecc_repair & MIRRORED);
    int_cause[INT_WRITE_LATE] = live_ev_node[`GSF_EV_WRITE_LATE];
    int_cause[INT_RESYNC]     = live_ev_node[`GSF_EV_RESYNC];
    int_cause[INT_INIT_DONE]  = live_init_done && !init_seen_reg;
    int_cause[INT_LOST]       = live_ev_node[`GSF_EV_LOST];
    int_cause[INT_SATURATED]  = cnt_saturated;
  end

  wire [INT_W-1:0] int_clear = (wr_access && (addr == A_INT_STATUS)) ? (s_apb_pwdata[INT_W-1:0] &
      lane_mask[INT_W-1:0]) : {INT_W{1'b0}};

  wire [INT_W-1:0] int_status_next = ((int_status_reg & ~int_clear) | int_cause) & int_valid;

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
      A_CTRL:            read_word = {30'd0, scrub_en, enable_reg};
      A_NODE_ID:         read_word = {{(32 - NW) {1'b0}}, cfg_node_id};
      A_STATUS:          read_word = {18'd0, local_mask, 6'd0, mask_acked_now, init_seen_reg};
      A_PEER_PRESENT_LO: read_word = present_view[31:0];
      A_PEER_PRESENT_HI: read_word = present_view[63:32];
      A_PEER_RESYNC_LO:  read_word = resync_view[31:0];
      A_PEER_RESYNC_HI:  read_word = resync_view[63:32];
      A_IBUF_FREE:       read_word = {20'd0, ibuf_free_word};
      A_EBUF_FREE:       read_word = {20'd0, ebuf_free_word};
      A_EBUF_UNRESERVED: read_word = {20'd0, ebuf_unreserved_word};
      A_LINK_ENABLE:     read_word = {{(32 - LINKS) {1'b0}}, link_enable};
      A_INT_STATUS:      read_word = {{(32 - INT_W) {1'b0}}, int_status_reg};
      A_INT_ENABLE:      read_word = {{(32 - INT_W) {1'b0}}, int_enable};
      A_STRICT_LEVEL:    read_word = {28'd0, cfg_strict_level};
      A_QUANTUM0:        read_word = quantum_view[31:0];
      A_QUANTUM1:        read_word = quantum_view[63:32];
      A_WEIGHT0:         read_word = weight_view[31:0];
      A_WEIGHT1:         read_word = weight_view[63:32];
      A_SHAPER_RATE:     read_word = {16'd0, cfg_shaper_rate};
      A_SHAPER_BURST:    read_word = {16'd0, cfg_shaper_burst};
      A_AGE_TIME:        read_word = {16'd0, cfg_age_time};
      A_REFRESH_TIME:    read_word = {16'd0, cfg_refresh_time};
      A_LOSS_TIMEOUT:    read_word = {16'd0, cfg_loss_timeout};
      A_RESYNC_TIMER:    read_word = {16'd0, cfg_resync_timer};
      A_CTRL_GAP:        read_word = {24'd0, cfg_ctrl_gap};
      A_REPLAY_TIMEOUT:  read_word = {16'd0, cfg_replay_timeout};
      A_ACK_TIMER:       read_word = {16'd0, cfg_ack_timer};
      A_RX_TIMEOUT:      read_word = {16'd0, rx_timeout};
      A_REPLAY_LIMIT:    read_word = {24'd0, cfg_replay_limit};
      A_CRC_WINDOW:      read_word = {16'd0, crc_window};
      A_CRC_THRESHOLD:   read_word = {24'd0, crc_threshold};
      A_VOQ_SEL:         read_word = {23'd0, voq_sel};
      A_VOQ_DATA:        read_word = {16'd0, voq_data};
      A_VOQ_OCC:         read_word = {16'd0, voq_occ};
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
  assign s_apb_prdata    = prdata_reg;
  assign s_apb_pready    = pready_reg;
  assign s_apb_pslverr   = pslverr_reg;
  assign irq             = irq_reg;

  assign cfg_enable      = enable_reg;
  assign cfg_enable_next = enable_next_reg;

  assign resync_all      = |enter_down;

endmodule

