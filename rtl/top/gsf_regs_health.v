// ============================================================================
// gsf_regs_health.v
// Link health per link and the LINK_STATUS words
// ============================================================================
`include "gsf_defs.vh"

module gsf_regs_health #(
    parameter LINKS = 4
) (
    input wire clk,
    input wire rst_n,
    input wire init_done,

    // Configuration
    input wire [LINKS-1:0] link_enable,
    input wire [     15:0] cfg_rx_timeout,
    input wire [      7:0] cfg_replay_limit,
    input wire [     15:0] cfg_crc_window,
    input wire [      7:0] cfg_crc_threshold,
    input wire [     15:0] cfg_loss_timeout,

    // PCS words seen by link training
    input wire [   LINKS-1:0] pcs_rx_valid,
    input wire [   LINKS-1:0] pcs_rx_ctl,
    input wire [LINKS*32-1:0] pcs_rx_data,
    input wire [   LINKS-1:0] pcs_tx_ready,

    // Link pair and peer controller
    input wire [                  LINKS-1:0] pcs_lane_up,
    input wire [LINKS*`GSF_IDLE_STATE_W-1:0] peer_train_state,
    input wire [                  LINKS-1:0] rx_activity,
    input wire [      LINKS*`GSF_NODE_W-1:0] peer_node_id,
    input wire [     LINKS*`GSF_PLANE_W-1:0] peer_plane,
    input wire [                  LINKS-1:0] replay_empty,
    input wire                               mask_acked,
    input wire [   LINKS*`GSF_LEV_COUNT-1:0] ev_link,

    // Link states
    output wire [                LINKS*3-1:0] link_state,
    output wire [LINKS*`GSF_IDLE_STATE_W-1:0] train_state,
    output wire [                  LINKS-1:0] link_admit,
    output wire [            `GSF_MASK_W-1:0] local_mask,
    output wire [                  LINKS-1:0] enter_down,
    output wire                               mask_acked_now,
    output wire [      `GSF_LINKS_MAX*32-1:0] link_status_view
);

  localparam LINK_EVENTS = `GSF_LEV_COUNT;
  localparam TW = `GSF_IDLE_STATE_W;
  localparam NW = `GSF_NODE_W;
  localparam PW = `GSF_PLANE_W;

  // Only byte 0 of each received word is decoded here
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LINKS*32-1:0] unused_rx_data = pcs_rx_data;
  /* verilator lint_on UNUSEDSIGNAL */

  // ----------------------------------------------------------------------------
  // Link health
  // ----------------------------------------------------------------------------
  wire [LINKS*3-1:0] link_cause;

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

  assign mask_acked_now = mask_acked && (local_mask == mask_seen_reg);

  genvar l;
  generate
    for (l = 0; l < LINKS; l = l + 1) begin : gen_link
      gsf_link_health u_health (
          .clk              (clk),
          .rst_n            (rst_n),
          .init_done        (init_done),
          .enable           (link_enable[l]),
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
          .cfg_rx_timeout   (cfg_rx_timeout),
          .cfg_replay_limit (cfg_replay_limit),
          .cfg_crc_window   (cfg_crc_window),
          .cfg_crc_threshold(cfg_crc_threshold),
          .cfg_loss_timeout (cfg_loss_timeout),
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

endmodule
