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
    input  wire                        clk,
    input  wire                        rst_n,

    // APB4 slave
    input  wire                        s_apb_psel,
    input  wire                        s_apb_penable,
    input  wire                        s_apb_pwrite,
    input  wire [11:0]                 s_apb_paddr,
    input  wire [31:0]                 s_apb_pwdata,
    input  wire [3:0]                  s_apb_pstrb,
    input  wire [2:0]                  s_apb_pprot,
    output wire [31:0]                 s_apb_prdata,
    output wire                        s_apb_pready,
    output wire                        s_apb_pslverr,
    output wire                        irq,

    // Initialization status of the RAM owners
    input  wire                        init_done,

    // Configuration
    output wire                        cfg_enable,
    output wire [`GSF_NODE_W-1:0]      cfg_node_id,
    output wire [NODES-1:0]            cfg_peer_present,
    output wire [`GSF_CLASS_W-1:0]     cfg_strict_level,
    output wire [CLASSES*8-1:0]        cfg_quantum,
    output wire [CLASSES*8-1:0]        cfg_class_weight,
    output wire [15:0]                 cfg_shaper_rate,
    output wire [15:0]                 cfg_shaper_burst,
    output wire [15:0]                 cfg_age_time,
    output wire [15:0]                 cfg_refresh_time,
    output wire [15:0]                 cfg_loss_timeout,
    output wire [15:0]                 cfg_resync_timer,
    output wire [7:0]                  cfg_ctrl_gap,
    output wire [15:0]                 cfg_replay_timeout,
    output wire [15:0]                 cfg_ack_timer,
    output wire                        scrub_en,

    // VOQ flush and indirect access
    output wire                        flush_valid,
    input  wire                        flush_ready,
    output wire [VOQ_W-1:0]            flush_voq,
    output wire                        ind_req_valid,
    input  wire                        ind_req_ready,
    output wire                        ind_req_write,
    output wire [VOQ_W-1:0]            ind_req_voq,
    output wire [15:0]                 ind_req_wdata,
    input  wire                        ind_rsp_valid,
    input  wire [15:0]                 ind_rsp_threshold,
    input  wire [15:0]                 ind_rsp_occupancy,

    // Link health
    input  wire [LINKS-1:0]            pcs_lane_up,
    input  wire [LINKS*`GSF_IDLE_STATE_W-1:0] peer_train_state,
    input  wire [LINKS-1:0]            rx_activity,
    input  wire [LINKS*`GSF_NODE_W-1:0] peer_node_id,
    input  wire [LINKS*`GSF_PLANE_W-1:0] peer_plane,
    input  wire [LINKS-1:0]            replay_empty,
    input  wire                        mask_acked,
    output wire [LINKS*3-1:0]          link_state,
    output wire [LINKS*`GSF_IDLE_STATE_W-1:0] train_state,
    output wire [LINKS-1:0]            link_admit,
    output wire [`GSF_MASK_W-1:0]      local_mask,
    output wire                        resync_all,

    // Events, counters and ECC reports
    input  wire [`GSF_EV_COUNT-1:0]    ev_node,
    input  wire [LINKS*`GSF_LEV_COUNT-1:0] ev_link,
    input  wire [`GSF_ECC_COUNT-1:0]   ecc_corr,
    input  wire [`GSF_ECC_COUNT-1:0]   ecc_uncorr,
    input  wire [`GSF_ECC_COUNT-1:0]   ecc_repair,

    // Status
    input  wire [`GSF_SLOT_W:0]        ibuf_free,
    input  wire [`GSF_SLOT_W:0]        ebuf_free,
    input  wire [`GSF_SLOT_W:0]        ebuf_unreserved,
    input  wire [NODES-1:0]            peer_resync
);

  assign s_apb_prdata = {(31 + 1){1'b0}};
  assign s_apb_pready = 1'b0;
  assign s_apb_pslverr = 1'b0;
  assign irq = 1'b0;
  assign cfg_enable = 1'b0;
  assign cfg_node_id = {(`GSF_NODE_W-1 + 1){1'b0}};
  assign cfg_peer_present = {(NODES-1 + 1){1'b0}};
  assign cfg_strict_level = {(`GSF_CLASS_W-1 + 1){1'b0}};
  assign cfg_quantum = {(CLASSES*8-1 + 1){1'b0}};
  assign cfg_class_weight = {(CLASSES*8-1 + 1){1'b0}};
  assign cfg_shaper_rate = {(15 + 1){1'b0}};
  assign cfg_shaper_burst = {(15 + 1){1'b0}};
  assign cfg_age_time = {(15 + 1){1'b0}};
  assign cfg_refresh_time = {(15 + 1){1'b0}};
  assign cfg_loss_timeout = {(15 + 1){1'b0}};
  assign cfg_resync_timer = {(15 + 1){1'b0}};
  assign cfg_ctrl_gap = {(7 + 1){1'b0}};
  assign cfg_replay_timeout = {(15 + 1){1'b0}};
  assign cfg_ack_timer = {(15 + 1){1'b0}};
  assign scrub_en = 1'b0;
  assign flush_valid = 1'b0;
  assign flush_voq = {(VOQ_W-1 + 1){1'b0}};
  assign ind_req_valid = 1'b0;
  assign ind_req_write = 1'b0;
  assign ind_req_voq = {(VOQ_W-1 + 1){1'b0}};
  assign ind_req_wdata = {(15 + 1){1'b0}};
  assign link_state = {(LINKS*3-1 + 1){1'b0}};
  assign train_state = {(LINKS*`GSF_IDLE_STATE_W-1 + 1){1'b0}};
  assign link_admit = {(LINKS-1 + 1){1'b0}};
  assign local_mask = {(`GSF_MASK_W-1 + 1){1'b0}};
  assign resync_all = 1'b0;

endmodule
