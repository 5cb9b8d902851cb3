// ============================================================================
// gsf_top_links.v
// Link pairs, replay RAM and handed-back descriptors
// ============================================================================
`include "gsf_defs.vh"

module gsf_top_links #(
    parameter NODES = 16,
    parameter LINKS = 4
) (
    input wire clk,
    input wire rst_n,
    input wire replay_rst_n,
    input wire back_rst_n,

    // Configuration and link states
    input wire                               scrub_en,
    input wire [            `GSF_NODE_W-1:0] cfg_node_id,
    input wire [                       15:0] cfg_replay_timeout,
    input wire [                        7:0] cfg_replay_limit,
    input wire [                       15:0] cfg_ack_timer,
    input wire [                  NODES-1:0] drop_source,
    input wire [                LINKS*3-1:0] link_state,
    input wire [LINKS*`GSF_IDLE_STATE_W-1:0] train_state,

    // Descriptors from the spray unit and those handed back
    input  wire [       LINKS-1:0] tx_desc_valid,
    output wire [       LINKS-1:0] tx_desc_ready,
    input  wire [`GSF_IDESC_W-1:0] tx_desc,
    output wire [     LINKS*5-1:0] tx_start_wait,
    output wire                    back_valid,
    input  wire                    back_ready,
    output wire [`GSF_IDESC_W-1:0] back_desc,

    // Ingress buffer reads
    output wire [            LINKS-1:0] tx_rd_valid,
    output wire [LINKS*`GSF_SLOT_W-1:0] tx_rd_slot,
    output wire [            LINKS-1:0] tx_rd_half,
    input  wire [            LINKS-1:0] tx_rsp_valid,
    input  wire [            LINKS-1:0] tx_rsp_uncorr,
    input  wire [LINKS*`GSF_HALF_W-1:0] tx_rsp_data,

    // Slot release
    output wire [            LINKS-1:0] rel_valid,
    input  wire [            LINKS-1:0] rel_ready,
    output wire [LINKS*`GSF_SLOT_W-1:0] rel_slot,
    output wire [            LINKS-1:0] rel_ctrl,

    // PCS words
    output wire [LINKS*32-1:0] pcs_tx_data,
    output wire [   LINKS-1:0] pcs_tx_ctl,
    input  wire [   LINKS-1:0] pcs_tx_ready,
    input  wire [LINKS*32-1:0] pcs_rx_data,
    input  wire [   LINKS-1:0] pcs_rx_ctl,
    input  wire [   LINKS-1:0] pcs_rx_valid,

    // Link status toward link health
    output wire [                  LINKS-1:0] replay_empty,
    output wire [LINKS*`GSF_IDLE_STATE_W-1:0] peer_train_state,
    output wire [      LINKS*`GSF_NODE_W-1:0] peer_node_id,
    output wire [     LINKS*`GSF_PLANE_W-1:0] peer_plane,
    output wire [                  LINKS-1:0] rx_activity,

    // Egress slots
    output wire [            LINKS-1:0] dslot_req,
    input  wire [            LINKS-1:0] dslot_valid,
    input  wire [LINKS*`GSF_SLOT_W-1:0] dslot,
    input  wire [            LINKS-1:0] cslot_valid,
    input  wire [LINKS*`GSF_SLOT_W-1:0] cslot,
    output wire [            LINKS-1:0] cslot_pop,

    // Egress buffer half writes
    output wire [            LINKS-1:0] rx_wr_valid,
    input  wire [            LINKS-1:0] rx_wr_ready,
    output wire [LINKS*`GSF_SLOT_W-1:0] rx_wr_slot,
    output wire [            LINKS-1:0] rx_wr_half,
    output wire [LINKS*`GSF_HALF_W-1:0] rx_wr_data,

    // Slots of bad cells
    output wire [            LINKS-1:0] ret_valid,
    input  wire [            LINKS-1:0] ret_ready,
    output wire [LINKS*`GSF_SLOT_W-1:0] ret_slot,
    output wire [            LINKS-1:0] ret_ctrl,

    // Good cells
    output wire [              LINKS-1:0] rx_data_valid,
    input  wire [              LINKS-1:0] rx_data_ready,
    output wire [ LINKS*`GSF_EDESC_W-1:0] rx_data_desc,
    output wire [              LINKS-1:0] rx_ctrl_valid,
    input  wire [              LINKS-1:0] rx_ctrl_ready,
    output wire [LINKS*`GSF_ECDESC_W-1:0] rx_ctrl_desc,

    // Events and replay RAM errors
    output wire [LINKS*`GSF_LEV_COUNT-1:0] ev_link,
    output wire                            replay_ecc_corr,
    output wire                            replay_ecc_uncorr
);

  localparam SW = `GSF_SLOT_W;
  localparam HW = `GSF_HALF_W;
  localparam DW = `GSF_IDESC_W;

  // ----------------------------------------------------------------------------
  // Reset copies
  // ----------------------------------------------------------------------------
  // Every link's transmitter and receiver takes its reset from a flop of its
  // own, placed beside it. The keep attributes stop synthesis from merging
  // the copies. Only the transmit word flops take rst_n itself.
  reg [LINKS-1:0] tx_rst_n_reg;
  reg [LINKS-1:0] rx_rst_n_reg;

  genvar reset_copy;
  generate
    for (reset_copy = 0; reset_copy < LINKS; reset_copy = reset_copy + 1) begin : g_link_reset
      (* keep *)
      always @(posedge clk) tx_rst_n_reg[reset_copy] <= rst_n;

      (* keep *)
      always @(posedge clk) rx_rst_n_reg[reset_copy] <= rst_n;
    end
  endgenerate

  // ----------------------------------------------------------------------------
  // Replay RAM
  // ----------------------------------------------------------------------------
  wire [       LINKS-1:0] rp_req;
  wire [       LINKS-1:0] rp_we;
  wire [     LINKS*5-1:0] rp_addr;
  wire [LINKS*(DW+1)-1:0] rp_wdata;
  wire [       LINKS-1:0] rp_gnt;
  wire [       LINKS-1:0] rp_rvalid;
  wire [            DW:0] rp_rdata;
  wire                    rp_runcorr;

  gsf_replay_ram #(
      .LINKS(LINKS)
  ) u_replay_ram (
      .clk       (clk),
      .rst_n     (replay_rst_n),
      .scrub_en  (scrub_en),
      .rp_req    (rp_req),
      .rp_we     (rp_we),
      .rp_addr   (rp_addr),
      .rp_wdata  (rp_wdata),
      .rp_gnt    (rp_gnt),
      .rp_rvalid (rp_rvalid),
      .rp_rdata  (rp_rdata),
      .rp_runcorr(rp_runcorr),
      .ecc_corr  (replay_ecc_corr),
      .ecc_uncorr(replay_ecc_uncorr)
  );

  // Link pair wires
  wire [            LINKS-1:0] tx_back_valid;
  wire [            LINKS-1:0] tx_back_ready;
  wire [         LINKS*DW-1:0] tx_back_desc;
  wire [            LINKS-1:0] lcw_rx_valid;
  wire [LINKS*`GSF_LSEQ_W-1:0] lcw_rx_ack;
  wire [            LINKS-1:0] lcw_rx_nak;
  wire [LINKS*`GSF_LSEQ_W-1:0] lcw_rx_limit;
  wire [            LINKS-1:0] lcw_tx_req;
  wire [LINKS*`GSF_LSEQ_W-1:0] lcw_tx_ack;
  wire [            LINKS-1:0] lcw_tx_nak;
  wire [LINKS*`GSF_LSEQ_W-1:0] lcw_tx_limit;
  wire [            LINKS-1:0] lcw_tx_done;

  // ----------------------------------------------------------------------------
  // Handed-back descriptors
  // ----------------------------------------------------------------------------
  // Descriptors handed back by failed links, one at a time. The grant is
  // registered, so a transmitter's request and the spray unit's ready never
  // meet in the choice in one cycle. A grant is held until its descriptor
  // is taken, and the next link is chosen among the others meanwhile.
  wire [            LINKS-1:0] back_req;
  wire [            LINKS-1:0] back_pick;
  wire [    $clog2(LINKS)-1:0] back_pick_idx;
  wire                         back_hold;
  reg  [            LINKS-1:0] back_grant_reg;
  reg  [    $clog2(LINKS)-1:0] back_idx_reg;

  assign back_req  = tx_back_valid & ~back_grant_reg;
  assign back_hold = back_valid && !back_ready;

  gsf_rr_arb #(
      .N(LINKS)
  ) u_back_arb (
      .clk      (clk),
      .rst_n    (back_rst_n),
      .req      (back_req),
      .grant    (back_pick),
      .grant_idx(back_pick_idx),
      .accept   (!back_hold)
  );

  always @(posedge clk) begin
    if (!back_rst_n) begin
      back_grant_reg <= {LINKS{1'b0}};
      back_idx_reg   <= {$clog2(LINKS) {1'b0}};
    end else if (!back_hold) begin
      back_grant_reg <= back_pick;
      back_idx_reg   <= back_pick_idx;
    end
  end

  assign back_valid    = |(back_grant_reg & tx_back_valid);
  assign back_desc     = tx_back_desc[back_idx_reg*DW+:DW];
  assign tx_back_ready = back_grant_reg & {LINKS{back_ready}};

  // ----------------------------------------------------------------------------
  // Link pairs
  // ----------------------------------------------------------------------------
  genvar link;
  generate
    for (link = 0; link < LINKS; link = link + 1) begin : g_link
      gsf_link_tx #(
          .LINK_ID(link)
      ) u_link_tx (
          .clk               (clk),
          .rst_n             (tx_rst_n_reg[link]),
          .port_rst_n        (rst_n),
          .link_state        (link_state[link*3+:3]),
          .train_state       (train_state[link*`GSF_IDLE_STATE_W+:`GSF_IDLE_STATE_W]),
          .cfg_node_id       (cfg_node_id),
          .cfg_replay_timeout(cfg_replay_timeout),
          .cfg_replay_limit  (cfg_replay_limit),
          .s_desc_valid      (tx_desc_valid[link]),
          .s_desc_ready      (tx_desc_ready[link]),
          .s_desc            (tx_desc),
          .start_wait        (tx_start_wait[link*5+:5]),
          .m_back_valid      (tx_back_valid[link]),
          .m_back_ready      (tx_back_ready[link]),
          .m_back_desc       (tx_back_desc[link*DW+:DW]),
          .buf_rd_valid      (tx_rd_valid[link]),
          .buf_rd_slot       (tx_rd_slot[link*SW+:SW]),
          .buf_rd_half       (tx_rd_half[link]),
          .buf_rsp_valid     (tx_rsp_valid[link]),
          .buf_rsp_uncorr    (tx_rsp_uncorr[link]),
          .buf_rsp_data      (tx_rsp_data[link*HW+:HW]),
          .rp_req            (rp_req[link]),
          .rp_we             (rp_we[link]),
          .rp_addr           (rp_addr[link*5+:5]),
          .rp_wdata          (rp_wdata[link*(DW+1)+:(DW+1)]),
          .rp_gnt            (rp_gnt[link]),
          .rp_rvalid         (rp_rvalid[link]),
          .rp_rdata          (rp_rdata),
          .rp_runcorr        (rp_runcorr),
          .lcw_rx_valid      (lcw_rx_valid[link]),
          .lcw_rx_ack        (lcw_rx_ack[link*`GSF_LSEQ_W+:`GSF_LSEQ_W]),
          .lcw_rx_nak        (lcw_rx_nak[link]),
          .lcw_rx_limit      (lcw_rx_limit[link*`GSF_LSEQ_W+:`GSF_LSEQ_W]),
          .lcw_tx_req        (lcw_tx_req[link]),
          .lcw_tx_ack        (lcw_tx_ack[link*`GSF_LSEQ_W+:`GSF_LSEQ_W]),
          .lcw_tx_nak        (lcw_tx_nak[link]),
          .lcw_tx_limit      (lcw_tx_limit[link*`GSF_LSEQ_W+:`GSF_LSEQ_W]),
          .lcw_tx_done       (lcw_tx_done[link]),
          .rel_valid         (rel_valid[link]),
          .rel_ready         (rel_ready[link]),
          .rel_slot          (rel_slot[link*SW+:SW]),
          .rel_ctrl          (rel_ctrl[link]),
          .pcs_tx_data       (pcs_tx_data[link*32+:32]),
          .pcs_tx_ctl        (pcs_tx_ctl[link]),
          .pcs_tx_ready      (pcs_tx_ready[link]),
          .replay_empty      (replay_empty[link]),
          .ev_cell_tx        (ev_link[link*`GSF_LEV_COUNT+`GSF_LEV_CELL_TX]),
          .ev_replay         (ev_link[link*`GSF_LEV_COUNT+`GSF_LEV_REPLAY]),
          .ev_replay_limit   (ev_link[link*`GSF_LEV_COUNT+`GSF_LEV_REPLAY_LIM]),
          .ev_cell_lost      (ev_link[link*`GSF_LEV_COUNT+`GSF_LEV_CELL_LOST]),
          .ev_underrun       (ev_link[link*`GSF_LEV_COUNT+`GSF_LEV_UNDERRUN])
      );

      gsf_link_rx #(
          .LINK_ID(link),
          .NODES  (NODES)
      ) u_link_rx (
          .clk             (clk),
          .rst_n           (rx_rst_n_reg[link]),
          .cfg_node_id     (cfg_node_id),
          .link_state      (link_state[link*3+:3]),
          .cfg_ack_timer   (cfg_ack_timer),
          .drop_source     (drop_source),
          .pcs_rx_valid    (pcs_rx_valid[link]),
          .pcs_rx_data     (pcs_rx_data[link*32+:32]),
          .pcs_rx_ctl      (pcs_rx_ctl[link]),
          .peer_train_state(peer_train_state[link*`GSF_IDLE_STATE_W+:`GSF_IDLE_STATE_W]),
          .peer_node_id    (peer_node_id[link*`GSF_NODE_W+:`GSF_NODE_W]),
          .peer_plane      (peer_plane[link*`GSF_PLANE_W+:`GSF_PLANE_W]),
          .rx_activity     (rx_activity[link]),
          .lcw_rx_valid    (lcw_rx_valid[link]),
          .lcw_rx_ack      (lcw_rx_ack[link*`GSF_LSEQ_W+:`GSF_LSEQ_W]),
          .lcw_rx_nak      (lcw_rx_nak[link]),
          .lcw_rx_limit    (lcw_rx_limit[link*`GSF_LSEQ_W+:`GSF_LSEQ_W]),
          .lcw_tx_req      (lcw_tx_req[link]),
          .lcw_tx_ack      (lcw_tx_ack[link*`GSF_LSEQ_W+:`GSF_LSEQ_W]),
          .lcw_tx_nak      (lcw_tx_nak[link]),
          .lcw_tx_limit    (lcw_tx_limit[link*`GSF_LSEQ_W+:`GSF_LSEQ_W]),
          .lcw_tx_done     (lcw_tx_done[link]),
          .dslot_req       (dslot_req[link]),
          .dslot_valid     (dslot_valid[link]),
          .dslot           (dslot[link*SW+:SW]),
          .cslot_valid     (cslot_valid[link]),
          .cslot           (cslot[link*SW+:SW]),
          .cslot_pop       (cslot_pop[link]),
          .buf_wr_valid    (rx_wr_valid[link]),
          .buf_wr_ready    (rx_wr_ready[link]),
          .buf_wr_slot     (rx_wr_slot[link*SW+:SW]),
          .buf_wr_half     (rx_wr_half[link]),
          .buf_wr_data     (rx_wr_data[link*HW+:HW]),
          .ret_valid       (ret_valid[link]),
          .ret_ready       (ret_ready[link]),
          .ret_slot        (ret_slot[link*SW+:SW]),
          .ret_ctrl        (ret_ctrl[link]),
          .m_data_valid    (rx_data_valid[link]),
          .m_data_ready    (rx_data_ready[link]),
          .m_data_desc     (rx_data_desc[link*`GSF_EDESC_W+:`GSF_EDESC_W]),
          .m_ctrl_valid    (rx_ctrl_valid[link]),
          .m_ctrl_ready    (rx_ctrl_ready[link]),
          .m_ctrl_desc     (rx_ctrl_desc[link*`GSF_ECDESC_W+:`GSF_ECDESC_W]),
          .ev_cell_rx      (ev_link[link*`GSF_LEV_COUNT+`GSF_LEV_CELL_RX]),
          .ev_crc_err      (ev_link[link*`GSF_LEV_COUNT+`GSF_LEV_CRC_ERR]),
          .ev_seq_err      (ev_link[link*`GSF_LEV_COUNT+`GSF_LEV_SEQ_ERR]),
          .ev_no_slot      (ev_link[link*`GSF_LEV_COUNT+`GSF_LEV_NO_SLOT]),
          .ev_lcw_err      (ev_link[link*`GSF_LEV_COUNT+`GSF_LEV_LCW_ERR])
      );
    end
  endgenerate

endmodule
