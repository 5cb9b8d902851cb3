// ============================================================================
// gsf_top.v
// Garryowen-SF cell-fabric access controller top level
// ============================================================================
`include "gsf_defs.vh"

module gsf_top #(
    parameter NODES      = 16,
    parameter CLASSES    = 4,
    parameter LINKS      = 4,
    parameter IBUF_CELLS = 1024,
    parameter EBUF_CELLS = 1024
) (
    input  wire                        clk,
    input  wire                        rst_n,

    // Packet port in
    input  wire                        s_axis_tvalid,
    output wire                        s_axis_tready,
    input  wire [63:0]                 s_axis_tdata,
    input  wire [7:0]                  s_axis_tkeep,
    input  wire                        s_axis_tlast,
    input  wire [`GSF_NODE_W-1:0]      s_axis_tdest,
    input  wire [`GSF_CLASS_W-1:0]     s_axis_tuser,

    // Packet port out
    output wire                        m_axis_tvalid,
    input  wire                        m_axis_tready,
    output wire [63:0]                 m_axis_tdata,
    output wire [7:0]                  m_axis_tkeep,
    output wire                        m_axis_tlast,
    output wire [`GSF_NODE_W-1:0]      m_axis_tid,
    output wire [`GSF_CLASS_W-1:0]     m_axis_tuser,

    // APB4 control port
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

    // Fabric links, PCS words
    output wire [LINKS*32-1:0]         pcs_tx_data,
    output wire [LINKS-1:0]            pcs_tx_ctl,
    input  wire [LINKS-1:0]            pcs_tx_ready,
    input  wire [LINKS*32-1:0]         pcs_rx_data,
    input  wire [LINKS-1:0]            pcs_rx_ctl,
    input  wire [LINKS-1:0]            pcs_rx_valid,
    input  wire [LINKS-1:0]            pcs_lane_up
);

  localparam VOQ_W  = $clog2(NODES * CLASSES);
  localparam FLOW_W = $clog2(NODES * CLASSES);
  localparam SW     = `GSF_SLOT_W;
  localparam HW     = `GSF_HALF_W;
  localparam DW     = `GSF_IDESC_W;

  // ----------------------------------------------------------------------------
  // Configuration and status
  // ----------------------------------------------------------------------------
  wire                        cfg_enable;
  wire                        cfg_enable_next;
  wire [`GSF_NODE_W-1:0]      cfg_node_id;
  wire [NODES-1:0]            cfg_peer_present;
  wire [3:0]                  cfg_strict_level;
  wire [CLASSES*8-1:0]        cfg_quantum;
  wire [CLASSES*8-1:0]        cfg_class_weight;
  wire [15:0]                 cfg_shaper_rate;
  wire [15:0]                 cfg_shaper_burst;
  wire [15:0]                 cfg_age_time;
  wire [15:0]                 cfg_refresh_time;
  wire [15:0]                 cfg_loss_timeout;
  wire [15:0]                 cfg_resync_timer;
  wire [7:0]                  cfg_ctrl_gap;
  wire [15:0]                 cfg_replay_timeout;
  wire [7:0]                  cfg_replay_limit;
  wire [15:0]                 cfg_ack_timer;
  wire                        scrub_en;

  wire                        voq_init_done;
  wire                        credit_init_done;
  wire                        reseq_init_done;
  wire                        reasm_init_done;
  wire                        esched_init_done;
  wire                        peer_init_done;
  wire                        ebuf_init_done;
  wire                        init_done;

  wire [`GSF_EV_COUNT-1:0]    ev_node;
  wire [LINKS*`GSF_LEV_COUNT-1:0] ev_link;
  wire [`GSF_ECC_COUNT-1:0]   ecc_corr;
  wire [`GSF_ECC_COUNT-1:0]   ecc_uncorr;
  wire [`GSF_ECC_COUNT-1:0]   ecc_repair;

  assign init_done = voq_init_done & credit_init_done & reseq_init_done
                   & reasm_init_done & esched_init_done & peer_init_done & ebuf_init_done;

  // ----------------------------------------------------------------------------
  // Interconnect
  // ----------------------------------------------------------------------------
  // Segmenter and VOQ manager
  wire                        adm_req_valid;
  wire                        adm_req_ready;
  wire [VOQ_W-1:0]            adm_req_voq;
  wire                        adm_rsp_valid;
  wire                        adm_rsp_accept;
  wire                        free_valid;
  wire [SW-1:0]               free_slot;
  wire                        free_second_valid;
  wire [SW-1:0]               free_second_slot;
  wire                        free_pop;
  wire                        lnk_wr_valid;
  wire                        lnk_wr_ready;
  wire [SW-1:0]               lnk_wr_slot;
  wire [SW-1:0]               lnk_wr_next;
  wire [`GSF_POS_W-1:0]       lnk_wr_pos;
  wire [`GSF_BCNT_W-1:0]      lnk_wr_bcnt;
  wire [`GSF_CRC16_W-1:0]     lnk_wr_crc;
  wire                        seg_buf_wr_valid;
  wire                        seg_buf_wr_ready;
  wire [SW-1:0]               seg_buf_wr_slot;
  wire                        seg_buf_wr_half;
  wire [HW-1:0]               seg_buf_wr_data;
  wire                        spl_valid;
  wire                        spl_ready;
  wire [VOQ_W-1:0]            spl_voq;
  wire [SW-1:0]               spl_head;
  wire [SW-1:0]               spl_tail;
  wire [7:0]                  spl_cells;
  wire                        drop_valid;
  wire                        drop_ready;
  wire [SW-1:0]               drop_head;
  wire [SW-1:0]               drop_tail;
  wire [7:0]                  drop_cells;
  wire                        held_valid;
  wire [VOQ_W-1:0]            held_voq;
  wire [7:0]                  held_cells;

  // VOQ manager and credit table
  wire                        pkt_valid;
  wire [VOQ_W-1:0]            pkt_voq;
  wire [SW-1:0]               pkt_first;
  wire [7:0]                  pkt_cells;
  wire                        cur_req_valid;
  wire                        cur_req_ready;
  wire                        cur_req_write;
  wire [SW-1:0]               cur_req_slot;
  wire [SW-1:0]               cur_req_next;
  wire                        cur_rsp_valid;
  wire [7:0]                  cur_rsp_cells;
  wire [SW-1:0]               cur_rsp_next;
  wire                        flush_done_valid;
  wire [VOQ_W-1:0]            flush_done_voq;
  wire [15:0]                 flush_done_cells;

  // Scheduler
  wire                        ne_valid;
  wire [VOQ_W-1:0]            ne_voq;
  wire                        bal_valid;
  wire [VOQ_W-1:0]            bal_voq;
  wire                        bal_clr_valid;
  wire [VOQ_W-1:0]            bal_clr_voq;
  wire                        deq_valid;
  wire [VOQ_W-1:0]            deq_voq;
  wire                        deq_cnt_valid;
  wire [VOQ_W-1:0]            deq_cnt_voq;
  wire                        deq_cnt_more;
  wire                        deq_real;
  wire                        deq_last;
  wire                        deq_rsp_valid;
  wire [SW-1:0]               deq_rsp_slot;
  wire [`GSF_POS_W-1:0]       deq_rsp_pos;
  wire [`GSF_BCNT_W-1:0]      deq_rsp_bcnt;
  wire [`GSF_CRC16_W-1:0]     deq_rsp_crc;
  // An uncorrectable descriptor is sent as read and counted through
  // ecc_uncorr, so the per-cell flag has no further consumer.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                        deq_rsp_uncorr;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                        cdq_valid;
  wire [VOQ_W-1:0]            cdq_voq;
  wire                        cdq_rsp_valid;
  wire [VOQ_W-1:0]            cdq_rsp_voq;
  wire [`GSF_FSEQ_W-1:0]      cdq_rsp_fseq;
  wire                        cdq_rsp_more;
  wire [NODES-1:0]            dest_frozen;
  wire                        credit_resync_valid;
  wire [`GSF_NODE_W-1:0]      credit_resync_peer;
  wire [NODES-1:0]            credit_resync_ask = {NODES{credit_resync_valid}} &
      ({{(NODES - 1) {1'b0}}, 1'b1} << credit_resync_peer);
  wire [NODES-1:0]            dest_unreachable;
  wire                        sched_desc_valid;
  wire                        sched_desc_ready;
  wire [DW-1:0]               sched_desc;

  // Spray and transmitters
  wire [LINKS-1:0]            link_admit;
  wire [NODES*`GSF_MASK_W-1:0] peer_mask;
  wire                        pc_cell_valid;
  wire                        pc_cell_ready;
  wire [DW-1:0]               pc_cell_desc;
  wire                        back_valid;
  wire                        back_ready;
  wire [DW-1:0]               back_desc;
  wire [LINKS-1:0]            tx_desc_valid;
  wire [LINKS-1:0]            tx_desc_ready;
  wire [DW-1:0]               tx_desc;
  wire [LINKS*5-1:0]          tx_start_wait;

  // Ingress buffer
  wire                        pc_buf_wr_valid;
  wire                        pc_buf_wr_ready;
  wire [SW-1:0]               pc_buf_wr_slot;
  wire                        pc_buf_wr_half;
  wire [HW-1:0]               pc_buf_wr_data;
  wire [LINKS-1:0]            tx_rd_valid;
  wire [LINKS*SW-1:0]         tx_rd_slot;
  wire [LINKS-1:0]            tx_rd_half;
  wire [LINKS-1:0]            tx_rsp_valid;
  wire [LINKS-1:0]            tx_rsp_uncorr;
  wire [LINKS*HW-1:0]         tx_rsp_data;

  // Slot release and control pool
  wire [LINKS-1:0]            rel_valid;
  wire [LINKS-1:0]            rel_ready;
  wire [LINKS*SW-1:0]         rel_slot;
  wire [LINKS-1:0]            rel_ctrl;
  wire [LINKS-1:0]            tx_rel_valid;
  wire [LINKS*SW-1:0]         tx_rel_slot;
  wire [LINKS-1:0]            tx_rel_ctrl;
  wire                        spray_free_valid;
  wire                        spray_free_ready;
  wire [SW-1:0]               spray_free_slot;
  wire                        spray_free_ctrl;
  wire [LINKS-1:0]            tx_rel_ready;
  wire                        spray_ctrl_held;
  wire                        spray_ctrl_discard;
  wire                        cpool_valid;
  wire [SW-1:0]               cpool_slot;
  wire                        cpool_pop;

  // Link pairs
  wire [LINKS*3-1:0]          link_state;
  wire [LINKS*`GSF_IDLE_STATE_W-1:0] train_state;
  wire [LINKS*`GSF_IDLE_STATE_W-1:0] peer_train_state;
  wire [LINKS-1:0]            rx_activity;
  wire [LINKS*`GSF_NODE_W-1:0] peer_node_id;
  wire [LINKS*`GSF_PLANE_W-1:0] peer_plane;
  wire [LINKS-1:0]            replay_empty;

  // Egress slots and buffer
  wire [LINKS-1:0]            dslot_req;
  wire [LINKS-1:0]            dslot_valid;
  wire [LINKS*SW-1:0]         dslot;
  wire [LINKS-1:0]            cslot_valid;
  wire [LINKS*SW-1:0]         cslot;
  wire [LINKS-1:0]            cslot_pop;
  wire [LINKS-1:0]            rx_wr_valid;
  wire [LINKS-1:0]            rx_wr_ready;
  wire [LINKS*SW-1:0]         rx_wr_slot;
  wire [LINKS-1:0]            rx_wr_half;
  wire [LINKS*HW-1:0]         rx_wr_data;
  wire [LINKS-1:0]            ret_valid;
  wire [LINKS-1:0]            ret_ready;
  wire [LINKS*SW-1:0]         ret_slot;
  wire [LINKS-1:0]            ret_ctrl;
  wire [LINKS-1:0]            rx_data_valid;
  wire [LINKS-1:0]            rx_data_ready;
  wire [LINKS*`GSF_EDESC_W-1:0] rx_data_desc;
  wire [LINKS-1:0]            rx_ctrl_valid;
  wire [LINKS-1:0]            rx_ctrl_ready;
  wire [LINKS*`GSF_ECDESC_W-1:0] rx_ctrl_desc;
  wire [1:0]                  crc_rd_valid;
  wire [1:0]                  crc_rd_ready;
  wire [2*SW-1:0]             crc_rd_slot;
  wire [1:0]                  crc_rsp_valid;
  wire [1:0]                  crc_rsp_uncorr;
  wire [2*HW-1:0]             crc_rsp_data;
  wire                        out_rd_valid;
  wire                        out_rd_ready;
  wire [SW-1:0]               out_rd_slot;
  wire                        out_rd_half;
  wire                        out_rsp_valid;
  wire                        out_rsp_uncorr;
  wire [HW-1:0]               out_rsp_data;
  wire                        pc_rd_valid;
  wire                        pc_rd_ready;
  wire [SW-1:0]               pc_rd_slot;
  wire                        pc_rd_half;
  wire                        pc_rsp_valid;
  wire                        pc_rsp_uncorr;
  wire [HW-1:0]               pc_rsp_data;
  wire                        pc_free_valid;
  wire                        pc_free_ready;
  wire [SW-1:0]               pc_free_slot;

  // Resequencer, reassembly and egress scheduler
  wire                        rel_desc_valid;
  wire                        rel_desc_ready;
  wire [`GSF_RDESC_W-1:0]     rel_desc;
  wire                        rsq_free_valid;
  wire                        rsq_free_ready;
  wire [SW-1:0]               rsq_free_slot;
  wire                        acct_valid;
  wire [FLOW_W-1:0]           acct_flow;
  wire                        acct_lost;
  wire                        leave_valid;
  wire [FLOW_W-1:0]           leave_flow;
  wire                        leave_ready;
  wire                        arm_valid;
  wire                        arm_ready;
  wire [FLOW_W-1:0]           arm_flow;
  wire [`GSF_FSEQ_W-1:0]      arm_seq;
  wire                        nxt_req_valid;
  wire                        nxt_req_ready;
  wire [FLOW_W-1:0]           nxt_req_flow;
  wire                        nxt_rsp_valid;
  wire [`GSF_FSEQ_W-1:0]      nxt_rsp_seq;
  wire                        nxt_rsp_idle;
  wire                        nxt_rsp_owed;
  wire                        seta_valid;
  wire                        seta_ready;
  wire [FLOW_W-1:0]           seta_flow;
  wire [`GSF_FSEQ_W-1:0]      seta_seq;
  wire                        open_drop_valid;
  wire                        open_drop_ready;
  wire [FLOW_W-1:0]           open_drop_flow;
  wire                        mark_valid;
  wire [FLOW_W-1:0]           mark_flow;
  wire [`GSF_FSEQ_W-1:0]      mark_cells;
  wire [NODES-1:0]            drop_source;
  wire                        esched_ecc_corr;
  wire                        esched_ecc_uncorr;
  wire                        esched_ecc_repair;
  wire                        peer_ecc_corr;
  wire                        peer_ecc_uncorr;
  wire                        peer_ecc_repair;
  wire [1:0]                  space_cells;
  wire                        space_lost;
  wire [SW:0]                 ibuf_free;
  wire [SW:0]                 ebuf_free;
  wire [SW:0]                 ebuf_unreserved;

  // Credit entries
  wire                        ice_out_valid;
  wire                        ice_out_ready;
  wire [`GSF_CENT_W-1:0]      ice_out;
  wire                        ice_in_valid;
  wire                        ice_in_ready;
  wire [`GSF_CENT_W-1:0]      ice_in;
  wire                        ece_out_valid;
  wire                        ece_out_ready;
  wire [`GSF_CENT_W-1:0]      ece_out;
  wire                        ece_in_valid;
  wire                        ece_in_ready;
  wire [`GSF_CENT_W-1:0]      ece_in;

  // Register file side
  wire                        flush_valid;
  wire                        flush_ready;
  wire [VOQ_W-1:0]            flush_voq;
  wire                        ind_req_valid;
  wire                        ind_req_ready;
  wire                        ind_req_write;
  wire [VOQ_W-1:0]            ind_req_voq;
  wire [15:0]                 ind_req_wdata;
  wire                        ind_rsp_valid;
  wire [15:0]                 ind_rsp_threshold;
  wire [15:0]                 ind_rsp_occupancy;
  wire                        mask_acked;
  wire [`GSF_MASK_W-1:0]      local_mask;
  wire                        resync_all;
  wire [NODES-1:0]            peer_resync;

  // ----------------------------------------------------------------------------
  // Reset distribution
  // ----------------------------------------------------------------------------
  // Every unit, and every link's transmitter and receiver, takes its reset
  // from a flop of its own, which is placed beside it, so no reset net
  // crosses the die in the cycle that uses it. These units enter and leave
  // reset one cycle after rst_n. The register file alone takes rst_n from
  // the port, because an APB write in the first cycle after reset must
  // complete without a wait state. It also takes a copy of the unit reset,
  // and ignores every unit output while that copy is low, because after a
  // reset of one cycle the units still present their old state at the
  // first edge. The keep attributes stop synthesis from merging the copies.
  // The copies of the link pairs are made in gsf_top_links.
  //
  // The flops behind s_axis_tready, m_axis_tvalid and the transmit words
  // also take rst_n itself. Otherwise a reset of one cycle would leave them
  // at their old values at the first edge after it, while their units are
  // still in reset. The segmenter has no separate input for its ready flop,
  // so the whole unit takes rst_n as well and enters reset with it.
  localparam RESET_SEG        = 0;
  localparam RESET_VOQ_MGR    = 1;
  localparam RESET_CREDIT_TBL = 2;
  localparam RESET_TX_SCHED   = 3;
  localparam RESET_SPRAY      = 4;
  localparam RESET_IBUF_ARB   = 5;
  localparam RESET_REPLAY_RAM = 6;
  localparam RESET_EBUF_ARB   = 7;
  localparam RESET_RESEQ      = 8;
  localparam RESET_REASM      = 9;
  localparam RESET_EGR_SCHED  = 10;
  localparam RESET_PEER_CTL   = 11;
  localparam RESET_TOP        = 12;
  localparam RESET_REGS       = 13;
  localparam RESET_UNITS      = 14;

  reg  [RESET_UNITS-1:0]      unit_rst_n_reg;

  genvar                      reset_copy;
  generate
    for (reset_copy = 0; reset_copy < RESET_UNITS; reset_copy = reset_copy + 1) begin : g_unit_reset
      (* keep *)
      always @(posedge clk) unit_rst_n_reg[reset_copy] <= rst_n;
    end
  endgenerate

  wire                        seg_rst_n = unit_rst_n_reg[RESET_SEG] && rst_n;

  // ----------------------------------------------------------------------------
  // Ingress path
  // ----------------------------------------------------------------------------
  gsf_seg #(
      .NODES      (NODES),
      .CLASSES    (CLASSES),
      .IBUF_CELLS (IBUF_CELLS)
  ) u_seg (
      .clk               (clk),
      .rst_n             (seg_rst_n),
      .cfg_enable_next   (cfg_enable_next),
      .init_done         (init_done),
      .s_axis_tvalid     (s_axis_tvalid),
      .s_axis_tready     (s_axis_tready),
      .s_axis_tdata      (s_axis_tdata),
      .s_axis_tkeep      (s_axis_tkeep),
      .s_axis_tlast      (s_axis_tlast),
      .s_axis_tdest      (s_axis_tdest),
      .s_axis_tuser      (s_axis_tuser),
      .adm_req_valid     (adm_req_valid),
      .adm_req_ready     (adm_req_ready),
      .adm_req_voq       (adm_req_voq),
      .adm_rsp_valid     (adm_rsp_valid),
      .adm_rsp_accept    (adm_rsp_accept),
      .free_valid        (free_valid),
      .free_slot         (free_slot),
      .free_second_valid (free_second_valid),
      .free_second_slot  (free_second_slot),
      .free_pop          (free_pop),
      .lnk_wr_valid      (lnk_wr_valid),
      .lnk_wr_ready      (lnk_wr_ready),
      .lnk_wr_slot       (lnk_wr_slot),
      .lnk_wr_next       (lnk_wr_next),
      .lnk_wr_pos        (lnk_wr_pos),
      .lnk_wr_bcnt       (lnk_wr_bcnt),
      .lnk_wr_crc        (lnk_wr_crc),
      .buf_wr_valid      (seg_buf_wr_valid),
      .buf_wr_ready      (seg_buf_wr_ready),
      .buf_wr_slot       (seg_buf_wr_slot),
      .buf_wr_half       (seg_buf_wr_half),
      .buf_wr_data       (seg_buf_wr_data),
      .spl_valid         (spl_valid),
      .spl_ready         (spl_ready),
      .spl_voq           (spl_voq),
      .spl_head          (spl_head),
      .spl_tail          (spl_tail),
      .spl_cells         (spl_cells),
      .drop_valid        (drop_valid),
      .drop_ready        (drop_ready),
      .drop_head         (drop_head),
      .drop_tail         (drop_tail),
      .drop_cells        (drop_cells),
      .held_valid        (held_valid),
      .held_voq          (held_voq),
      .held_cells        (held_cells),
      .ev_pkt_in         (ev_node[`GSF_EV_PKT_IN]),
      .ev_drop_runt      (ev_node[`GSF_EV_DROP_RUNT]),
      .ev_drop_giant     (ev_node[`GSF_EV_DROP_GIANT]),
      .ev_drop_refused   (ev_node[`GSF_EV_DROP_REFUSED]),
      .ev_drop_nobuf     (ev_node[`GSF_EV_DROP_NOBUF]),
      .ev_drop_dest      (ev_node[`GSF_EV_DROP_DEST])
  );

  gsf_voq_mgr #(
      .NODES      (NODES),
      .CLASSES    (CLASSES),
      .LINKS      (LINKS),
      .IBUF_CELLS (IBUF_CELLS)
  ) u_voq_mgr (
      .clk               (clk),
      .rst_n             (unit_rst_n_reg[RESET_VOQ_MGR]),
      .init_done         (voq_init_done),
      .scrub_en          (scrub_en),
      .adm_req_valid     (adm_req_valid),
      .adm_req_ready     (adm_req_ready),
      .adm_req_voq       (adm_req_voq),
      .adm_rsp_valid     (adm_rsp_valid),
      .adm_rsp_accept    (adm_rsp_accept),
      .free_valid        (free_valid),
      .free_slot         (free_slot),
      .free_second_valid (free_second_valid),
      .free_second_slot  (free_second_slot),
      .free_pop          (free_pop),
      .lnk_wr_valid      (lnk_wr_valid),
      .lnk_wr_ready      (lnk_wr_ready),
      .lnk_wr_slot       (lnk_wr_slot),
      .lnk_wr_next       (lnk_wr_next),
      .lnk_wr_pos        (lnk_wr_pos),
      .lnk_wr_bcnt       (lnk_wr_bcnt),
      .lnk_wr_crc        (lnk_wr_crc),
      .spl_valid         (spl_valid),
      .spl_ready         (spl_ready),
      .spl_voq           (spl_voq),
      .spl_head          (spl_head),
      .spl_tail          (spl_tail),
      .spl_cells         (spl_cells),
      .drop_valid        (drop_valid),
      .drop_ready        (drop_ready),
      .drop_head         (drop_head),
      .drop_tail         (drop_tail),
      .drop_cells        (drop_cells),
      .held_valid        (held_valid),
      .held_voq          (held_voq),
      .held_cells        (held_cells),
      .pkt_valid         (pkt_valid),
      .pkt_voq           (pkt_voq),
      .pkt_first         (pkt_first),
      .pkt_cells         (pkt_cells),
      .cur_req_valid     (cur_req_valid),
      .cur_req_ready     (cur_req_ready),
      .cur_req_write     (cur_req_write),
      .cur_req_slot      (cur_req_slot),
      .cur_req_next      (cur_req_next),
      .cur_rsp_valid     (cur_rsp_valid),
      .cur_rsp_cells     (cur_rsp_cells),
      .cur_rsp_next      (cur_rsp_next),
      .deq_valid         (deq_valid),
      .deq_voq           (deq_voq),
      .deq_cnt_valid     (deq_cnt_valid),
      .deq_cnt_voq       (deq_cnt_voq),
      .deq_cnt_more      (deq_cnt_more),
      .deq_real          (deq_real),
      .deq_last          (deq_last),
      .deq_rsp_valid     (deq_rsp_valid),
      .deq_rsp_slot      (deq_rsp_slot),
      .deq_rsp_pos       (deq_rsp_pos),
      .deq_rsp_bcnt      (deq_rsp_bcnt),
      .deq_rsp_crc       (deq_rsp_crc),
      .deq_rsp_uncorr    (deq_rsp_uncorr),
      .ne_valid          (ne_valid),
      .ne_voq            (ne_voq),
      .flush_valid       (flush_valid),
      .flush_ready       (flush_ready),
      .flush_voq         (flush_voq),
      .flush_done_valid  (flush_done_valid),
      .flush_done_voq    (flush_done_voq),
      .flush_done_cells  (flush_done_cells),
      .rel_valid         (rel_valid),
      .rel_ready         (rel_ready),
      .rel_slot          (rel_slot),
      .rel_ctrl          (rel_ctrl),
      .cpool_valid       (cpool_valid),
      .cpool_slot        (cpool_slot),
      .cpool_pop         (cpool_pop),
      .ind_req_valid     (ind_req_valid),
      .ind_req_ready     (ind_req_ready),
      .ind_req_write     (ind_req_write),
      .ind_req_voq       (ind_req_voq),
      .ind_req_wdata     (ind_req_wdata),
      .ind_rsp_valid     (ind_rsp_valid),
      .ind_rsp_threshold (ind_rsp_threshold),
      .ind_rsp_occupancy (ind_rsp_occupancy),
      .free_count        (ibuf_free),
      .ecc_corr          (ecc_corr[`GSF_ECC_VOQ]),
      .ecc_uncorr        (ecc_uncorr[`GSF_ECC_VOQ]),
      .ecc_repair        (ecc_repair[`GSF_ECC_VOQ])
  );

  gsf_credit_tbl #(
      .NODES   (NODES),
      .CLASSES (CLASSES)
  ) u_credit_tbl (
      .clk              (clk),
      .rst_n            (unit_rst_n_reg[RESET_CREDIT_TBL]),
      .init_done        (credit_init_done),
      .scrub_en         (scrub_en),
      .cfg_age_time     (cfg_age_time),
      .cfg_refresh_time (cfg_refresh_time),
      .pkt_valid        (pkt_valid),
      .pkt_voq          (pkt_voq),
      .pkt_first        (pkt_first),
      .pkt_cells        (pkt_cells),
      .cur_req_valid    (cur_req_valid),
      .cur_req_ready    (cur_req_ready),
      .cur_req_write    (cur_req_write),
      .cur_req_slot     (cur_req_slot),
      .cur_req_next     (cur_req_next),
      .cur_rsp_valid    (cur_rsp_valid),
      .cur_rsp_cells    (cur_rsp_cells),
      .cur_rsp_next     (cur_rsp_next),
      .flush_done_valid (flush_done_valid),
      .flush_done_voq   (flush_done_voq),
      .flush_done_cells (flush_done_cells),
      .cdq_valid        (cdq_valid),
      .cdq_voq          (cdq_voq),
      .cdq_real         (deq_real),
      .cdq_last         (deq_last),
      .cdq_rsp_valid    (cdq_rsp_valid),
      .cdq_rsp_voq      (cdq_rsp_voq),
      .cdq_rsp_fseq     (cdq_rsp_fseq),
      .cdq_rsp_more     (cdq_rsp_more),
      .bal_valid        (bal_valid),
      .bal_voq          (bal_voq),
      .bal_clr_valid    (bal_clr_valid),
      .bal_clr_voq      (bal_clr_voq),
      .ce_out_valid     (ice_out_valid),
      .ce_out_ready     (ice_out_ready),
      .ce_out           (ice_out),
      .ce_in_valid      (ice_in_valid),
      .ce_in_ready      (ice_in_ready),
      .ce_in            (ice_in),
      .dest_frozen      (dest_frozen),
      .resync_req_valid (credit_resync_valid),
      .resync_req_peer  (credit_resync_peer),
      .ev_grant_late    (ev_node[`GSF_EV_GRANT_LATE]),
      .ecc_corr         (ecc_corr[`GSF_ECC_CREDIT]),
      .ecc_uncorr       (ecc_uncorr[`GSF_ECC_CREDIT]),
      .ecc_repair       (ecc_repair[`GSF_ECC_CREDIT])
  );

  gsf_tx_sched #(
      .NODES   (NODES),
      .CLASSES (CLASSES)
  ) u_tx_sched (
      .clk              (clk),
      .rst_n            (unit_rst_n_reg[RESET_TX_SCHED]),
      .cfg_enable       (cfg_enable),
      .cfg_strict_level (cfg_strict_level),
      .cfg_quantum      (cfg_quantum),
      .ne_valid         (ne_valid),
      .ne_voq           (ne_voq),
      .bal_valid        (bal_valid),
      .bal_voq          (bal_voq),
      .bal_clr_valid    (bal_clr_valid),
      .bal_clr_voq      (bal_clr_voq),
      .dest_blocked     (dest_frozen | dest_unreachable),
      .deq_valid        (deq_valid),
      .deq_voq          (deq_voq),
      .deq_cnt_valid    (deq_cnt_valid),
      .deq_cnt_voq      (deq_cnt_voq),
      .deq_cnt_more     (deq_cnt_more),
      .deq_rsp_valid    (deq_rsp_valid),
      .deq_rsp_slot     (deq_rsp_slot),
      .deq_rsp_pos      (deq_rsp_pos),
      .deq_rsp_bcnt     (deq_rsp_bcnt),
      .deq_rsp_crc      (deq_rsp_crc),
      .cdq_valid        (cdq_valid),
      .cdq_voq          (cdq_voq),
      .cdq_rsp_valid    (cdq_rsp_valid),
      .cdq_rsp_voq      (cdq_rsp_voq),
      .cdq_rsp_fseq     (cdq_rsp_fseq),
      .cdq_rsp_more     (cdq_rsp_more),
      .m_desc_valid     (sched_desc_valid),
      .m_desc_ready     (sched_desc_ready),
      .m_desc           (sched_desc)
  );

  gsf_spray #(
      .NODES (NODES),
      .LINKS (LINKS)
  ) u_spray (
      .clk              (clk),
      .rst_n            (unit_rst_n_reg[RESET_SPRAY]),
      .link_admit       (link_admit),
      .peer_mask        (peer_mask),
      .s_data_valid     (sched_desc_valid),
      .s_data_ready     (sched_desc_ready),
      .s_data_desc      (sched_desc),
      .s_ctrl_valid     (pc_cell_valid),
      .s_ctrl_ready     (pc_cell_ready),
      .s_ctrl_desc      (pc_cell_desc),
      .s_back_valid     (back_valid),
      .s_back_ready     (back_ready),
      .s_back_desc      (back_desc),
      .m_tx_valid       (tx_desc_valid),
      .m_tx_ready       (tx_desc_ready),
      .m_tx_desc        (tx_desc),
      .m_free_valid     (spray_free_valid),
      .m_free_ready     (spray_free_ready),
      .m_free_slot      (spray_free_slot),
      .m_free_ctrl      (spray_free_ctrl),
      .tx_start_wait    (tx_start_wait),
      .dest_unreachable (dest_unreachable),
      .ctrl_held        (spray_ctrl_held),
      .ctrl_discard     (spray_ctrl_discard)
  );

  // Slots of descriptors that the spray unit discards share the release
  // port of link 0. Link 0 goes first, but a discarded slot already offered
  // keeps the port until it is taken, so the port never changes its slot
  // while it waits for ready.
  reg  rel_spray_reg;
  wire rel_spray = rel_spray_reg || (spray_free_valid && !tx_rel_valid[0]);

  always @(posedge clk) begin
    if (!unit_rst_n_reg[RESET_SPRAY]) begin
      rel_spray_reg <= 1'b0;
    end else begin
      rel_spray_reg <= rel_spray && spray_free_valid && !rel_ready[0];
    end
  end

  assign rel_valid = {tx_rel_valid[LINKS-1:1], tx_rel_valid[0] || spray_free_valid};
  assign rel_slot = {tx_rel_slot[LINKS*SW-1:SW], rel_spray ? spray_free_slot : tx_rel_slot[0+:SW]};
  assign rel_ctrl = {tx_rel_ctrl[LINKS-1:1], rel_spray ? spray_free_ctrl : tx_rel_ctrl[0]};
  assign spray_free_ready = rel_ready[0] && rel_spray;
  assign tx_rel_ready = {rel_ready[LINKS-1:1], rel_ready[0] && !rel_spray};

  gsf_ibuf_arb #(
      .LINKS      (LINKS),
      .IBUF_CELLS (IBUF_CELLS)
  ) u_ibuf_arb (
      .clk           (clk),
      .rst_n         (unit_rst_n_reg[RESET_IBUF_ARB]),
      .scrub_en      (scrub_en),
      .seg_wr_valid  (seg_buf_wr_valid),
      .seg_wr_ready  (seg_buf_wr_ready),
      .seg_wr_slot   (seg_buf_wr_slot),
      .seg_wr_half   (seg_buf_wr_half),
      .seg_wr_data   (seg_buf_wr_data),
      .pc_wr_valid   (pc_buf_wr_valid),
      .pc_wr_ready   (pc_buf_wr_ready),
      .pc_wr_slot    (pc_buf_wr_slot),
      .pc_wr_half    (pc_buf_wr_half),
      .pc_wr_data    (pc_buf_wr_data),
      .tx_rd_valid   (tx_rd_valid),
      .tx_rd_slot    (tx_rd_slot),
      .tx_rd_half    (tx_rd_half),
      .tx_rsp_valid  (tx_rsp_valid),
      .tx_rsp_uncorr (tx_rsp_uncorr),
      .tx_rsp_data   (tx_rsp_data),
      .ecc_corr      (ecc_corr[`GSF_ECC_IBUF]),
      .ecc_uncorr    (ecc_uncorr[`GSF_ECC_IBUF])
  );

  assign ecc_repair[`GSF_ECC_IBUF]   = 1'b0;
  assign ecc_repair[`GSF_ECC_REPLAY] = 1'b0;
  assign ecc_repair[`GSF_ECC_EBUF]   = 1'b0;

  // ----------------------------------------------------------------------------
  // Links
  // ----------------------------------------------------------------------------
  gsf_top_links #(
      .NODES (NODES),
      .LINKS (LINKS)
  ) u_links (
      .clk                (clk),
      .rst_n              (rst_n),
      .replay_rst_n       (unit_rst_n_reg[RESET_REPLAY_RAM]),
      .back_rst_n         (unit_rst_n_reg[RESET_TOP]),
      .scrub_en           (scrub_en),
      .cfg_node_id        (cfg_node_id),
      .cfg_replay_timeout (cfg_replay_timeout),
      .cfg_replay_limit   (cfg_replay_limit),
      .cfg_ack_timer      (cfg_ack_timer),
      .drop_source        (drop_source),
      .link_state         (link_state),
      .train_state        (train_state),
      .tx_desc_valid      (tx_desc_valid),
      .tx_desc_ready      (tx_desc_ready),
      .tx_desc            (tx_desc),
      .tx_start_wait      (tx_start_wait),
      .back_valid         (back_valid),
      .back_ready         (back_ready),
      .back_desc          (back_desc),
      .tx_rd_valid        (tx_rd_valid),
      .tx_rd_slot         (tx_rd_slot),
      .tx_rd_half         (tx_rd_half),
      .tx_rsp_valid       (tx_rsp_valid),
      .tx_rsp_uncorr      (tx_rsp_uncorr),
      .tx_rsp_data        (tx_rsp_data),
      .rel_valid          (tx_rel_valid),
      .rel_ready          (tx_rel_ready),
      .rel_slot           (tx_rel_slot),
      .rel_ctrl           (tx_rel_ctrl),
      .pcs_tx_data        (pcs_tx_data),
      .pcs_tx_ctl         (pcs_tx_ctl),
      .pcs_tx_ready       (pcs_tx_ready),
      .pcs_rx_data        (pcs_rx_data),
      .pcs_rx_ctl         (pcs_rx_ctl),
      .pcs_rx_valid       (pcs_rx_valid),
      .replay_empty       (replay_empty),
      .peer_train_state   (peer_train_state),
      .peer_node_id       (peer_node_id),
      .peer_plane         (peer_plane),
      .rx_activity        (rx_activity),
      .dslot_req          (dslot_req),
      .dslot_valid        (dslot_valid),
      .dslot              (dslot),
      .cslot_valid        (cslot_valid),
      .cslot              (cslot),
      .cslot_pop          (cslot_pop),
      .rx_wr_valid        (rx_wr_valid),
      .rx_wr_ready        (rx_wr_ready),
      .rx_wr_slot         (rx_wr_slot),
      .rx_wr_half         (rx_wr_half),
      .rx_wr_data         (rx_wr_data),
      .ret_valid          (ret_valid),
      .ret_ready          (ret_ready),
      .ret_slot           (ret_slot),
      .ret_ctrl           (ret_ctrl),
      .rx_data_valid      (rx_data_valid),
      .rx_data_ready      (rx_data_ready),
      .rx_data_desc       (rx_data_desc),
      .rx_ctrl_valid      (rx_ctrl_valid),
      .rx_ctrl_ready      (rx_ctrl_ready),
      .rx_ctrl_desc       (rx_ctrl_desc),
      .ev_link            (ev_link),
      .replay_ecc_corr    (ecc_corr[`GSF_ECC_REPLAY]),
      .replay_ecc_uncorr  (ecc_uncorr[`GSF_ECC_REPLAY])
  );

  // ----------------------------------------------------------------------------
  // Egress path
  // ----------------------------------------------------------------------------
  gsf_ebuf_arb #(
      .LINKS      (LINKS),
      .EBUF_CELLS (EBUF_CELLS)
  ) u_ebuf_arb (
      .clk            (clk),
      .rst_n          (unit_rst_n_reg[RESET_EBUF_ARB]),
      .scrub_en       (scrub_en),
      .rx_wr_valid    (rx_wr_valid),
      .rx_wr_ready    (rx_wr_ready),
      .rx_wr_slot     (rx_wr_slot),
      .rx_wr_half     (rx_wr_half),
      .rx_wr_data     (rx_wr_data),
      .crc_rd_valid   (crc_rd_valid),
      .crc_rd_ready   (crc_rd_ready),
      .crc_rd_slot    (crc_rd_slot),
      .crc_rsp_valid  (crc_rsp_valid),
      .crc_rsp_uncorr (crc_rsp_uncorr),
      .crc_rsp_data   (crc_rsp_data),
      .out_rd_valid   (out_rd_valid),
      .out_rd_ready   (out_rd_ready),
      .out_rd_slot    (out_rd_slot),
      .out_rd_half    (out_rd_half),
      .out_rsp_valid  (out_rsp_valid),
      .out_rsp_uncorr (out_rsp_uncorr),
      .out_rsp_data   (out_rsp_data),
      .pc_rd_valid    (pc_rd_valid),
      .pc_rd_ready    (pc_rd_ready),
      .pc_rd_slot     (pc_rd_slot),
      .pc_rd_half     (pc_rd_half),
      .pc_rsp_valid   (pc_rsp_valid),
      .pc_rsp_uncorr  (pc_rsp_uncorr),
      .pc_rsp_data    (pc_rsp_data),
      .ev_write_late  (ev_node[`GSF_EV_WRITE_LATE]),
      .init_done      (ebuf_init_done),
      .ecc_corr       (ecc_corr[`GSF_ECC_EBUF]),
      .ecc_uncorr     (ecc_uncorr[`GSF_ECC_EBUF])
  );

  gsf_reseq #(
      .NODES   (NODES),
      .CLASSES (CLASSES),
      .LINKS   (LINKS)
  ) u_reseq (
      .clk              (clk),
      .rst_n            (unit_rst_n_reg[RESET_RESEQ]),
      .init_done        (reseq_init_done),
      .scrub_en         (scrub_en),
      .cfg_loss_timeout (cfg_loss_timeout),
      .s_data_valid     (rx_data_valid),
      .s_data_ready     (rx_data_ready),
      .s_data_desc      (rx_data_desc),
      .m_rel_valid      (rel_desc_valid),
      .m_rel_ready      (rel_desc_ready),
      .m_rel_desc       (rel_desc),
      .free_valid       (rsq_free_valid),
      .free_ready       (rsq_free_ready),
      .free_slot        (rsq_free_slot),
      .acct_valid       (acct_valid),
      .acct_flow        (acct_flow),
      .acct_lost        (acct_lost),
      .leave_valid      (leave_valid),
      .leave_flow       (leave_flow),
      .leave_ready      (leave_ready),
      .arm_valid        (arm_valid),
      .arm_ready        (arm_ready),
      .arm_flow         (arm_flow),
      .arm_seq          (arm_seq),
      .nxt_req_valid    (nxt_req_valid),
      .nxt_req_ready    (nxt_req_ready),
      .nxt_req_flow     (nxt_req_flow),
      .nxt_rsp_valid    (nxt_rsp_valid),
      .nxt_rsp_seq      (nxt_rsp_seq),
      .nxt_rsp_idle     (nxt_rsp_idle),
      .nxt_rsp_owed     (nxt_rsp_owed),
      .seta_valid       (seta_valid),
      .seta_ready       (seta_ready),
      .seta_flow        (seta_flow),
      .seta_seq         (seta_seq),
      .ev_duplicate     (ev_node[`GSF_EV_DUPLICATE]),
      .ev_stale         (ev_node[`GSF_EV_STALE]),
      .ev_beyond        (ev_node[`GSF_EV_BEYOND]),
      .ev_lost          (ev_node[`GSF_EV_LOST]),
      .ecc_corr         (ecc_corr[`GSF_ECC_RESEQ]),
      .ecc_uncorr       (ecc_uncorr[`GSF_ECC_RESEQ]),
      .ecc_repair       (ecc_repair[`GSF_ECC_RESEQ])
  );

  gsf_reasm #(
      .NODES      (NODES),
      .CLASSES    (CLASSES),
      .LINKS      (LINKS),
      .EBUF_CELLS (EBUF_CELLS)
  ) u_reasm (
      .clk            (clk),
      .rst_n          (unit_rst_n_reg[RESET_REASM]),
      .port_rst_n     (rst_n),
      .init_done      (reasm_init_done),
      .scrub_en       (scrub_en),
      .cfg_enable     (cfg_enable),
      .s_rel_valid    (rel_desc_valid),
      .s_rel_ready    (rel_desc_ready),
      .s_rel_desc     (rel_desc),
      .drop_valid     (open_drop_valid),
      .drop_ready     (open_drop_ready),
      .drop_flow      (open_drop_flow),
      .crc_rd_valid   (crc_rd_valid),
      .crc_rd_ready   (crc_rd_ready),
      .crc_rd_slot    (crc_rd_slot),
      .crc_rsp_valid  (crc_rsp_valid),
      .crc_rsp_uncorr (crc_rsp_uncorr),
      .crc_rsp_data   (crc_rsp_data),
      .out_rd_valid   (out_rd_valid),
      .out_rd_ready   (out_rd_ready),
      .out_rd_slot    (out_rd_slot),
      .out_rd_half    (out_rd_half),
      .out_rsp_valid  (out_rsp_valid),
      .out_rsp_uncorr (out_rsp_uncorr),
      .out_rsp_data   (out_rsp_data),
      .m_axis_tvalid  (m_axis_tvalid),
      .m_axis_tready  (m_axis_tready),
      .m_axis_tdata   (m_axis_tdata),
      .m_axis_tkeep   (m_axis_tkeep),
      .m_axis_tlast   (m_axis_tlast),
      .m_axis_tid     (m_axis_tid),
      .m_axis_tuser   (m_axis_tuser),
      .dslot_req      (dslot_req),
      .dslot_valid    (dslot_valid),
      .dslot          (dslot),
      .cslot_valid    (cslot_valid),
      .cslot          (cslot),
      .cslot_pop      (cslot_pop),
      .ret_valid      (ret_valid),
      .ret_ready      (ret_ready),
      .ret_slot       (ret_slot),
      .ret_ctrl       (ret_ctrl),
      .rsq_free_valid (rsq_free_valid),
      .rsq_free_ready (rsq_free_ready),
      .rsq_free_slot  (rsq_free_slot),
      .pc_free_valid  (pc_free_valid),
      .pc_free_ready  (pc_free_ready),
      .pc_free_slot   (pc_free_slot),
      .space_cells    (space_cells),
      .space_lost     (space_lost),
      .free_count     (ebuf_free),
      .ev_pkt_out     (ev_node[`GSF_EV_PKT_OUT]),
      .ev_crc_bad     (ev_node[`GSF_EV_CRC_BAD]),
      .ev_incomplete  (ev_node[`GSF_EV_INCOMPLETE]),
      .ev_headless    (ev_node[`GSF_EV_HEADLESS]),
      .ecc_corr       (ecc_corr[`GSF_ECC_REASM]),
      .ecc_uncorr     (ecc_uncorr[`GSF_ECC_REASM]),
      .ecc_repair     (ecc_repair[`GSF_ECC_REASM])
  );

  gsf_egr_sched #(
      .NODES      (NODES),
      .CLASSES    (CLASSES),
      .EBUF_CELLS (EBUF_CELLS)
  ) u_egr_sched (
      .clk              (clk),
      .rst_n            (unit_rst_n_reg[RESET_EGR_SCHED]),
      .init_done        (esched_init_done),
      .scrub_en         (scrub_en),
      .cfg_enable       (cfg_enable),
      .cfg_shaper_rate  (cfg_shaper_rate),
      .cfg_shaper_burst (cfg_shaper_burst),
      .cfg_class_weight (cfg_class_weight),
      .cfg_refresh_time (cfg_refresh_time),
      .ce_in_valid      (ece_in_valid),
      .ce_in_ready      (ece_in_ready),
      .ce_in            (ece_in),
      .ce_out_valid     (ece_out_valid),
      .ce_out_ready     (ece_out_ready),
      .ce_out           (ece_out),
      .acct_valid       (acct_valid),
      .acct_flow        (acct_flow),
      .acct_lost        (acct_lost),
      .leave_valid      (leave_valid),
      .leave_flow       (leave_flow),
      .leave_ready      (leave_ready),
      .space_cells      (space_cells),
      .space_lost       (space_lost),
      .mark_valid       (mark_valid),
      .mark_flow        (mark_flow),
      .mark_cells       (mark_cells),
      .unreserved       (ebuf_unreserved),
      .ev_reserve_wait  (ev_node[`GSF_EV_RESERVE_WAIT]),
      .ecc_corr         (esched_ecc_corr),
      .ecc_uncorr       (esched_ecc_uncorr),
      .ecc_repair       (esched_ecc_repair)
  );

  // The peer controller's RAMs count with the grant RAM
  assign ecc_corr[`GSF_ECC_GRANT]   = esched_ecc_corr | peer_ecc_corr;
  assign ecc_uncorr[`GSF_ECC_GRANT] = esched_ecc_uncorr | peer_ecc_uncorr;
  assign ecc_repair[`GSF_ECC_GRANT] = esched_ecc_repair | peer_ecc_repair;

  // ----------------------------------------------------------------------------
  // Control cell queues
  // ----------------------------------------------------------------------------
  // A receiver offers each control cell to its queue once and sheds it when
  // the queue is full, so data cells never wait behind it. The depth is the
  // most that keeps every control slot a receiver can hold (prefetch and
  // three hand-off stages) plus the one being read within the pool, so a
  // control cell never finds the pool empty.
  localparam CTRL_QUEUE_DEPTH = (`GSF_CTRL_SLOTS - 1) / LINKS - 4;
  localparam CTRL_QUEUE_CW = $clog2(CTRL_QUEUE_DEPTH + 1);

  wire [LINKS-1:0]               ctrl_queue_valid;
  wire [LINKS-1:0]               ctrl_queue_ready;
  wire [LINKS*`GSF_ECDESC_W-1:0] ctrl_queue_desc;
  wire [LINKS-1:0]               ctrl_shed;

  genvar queue;
  generate
    for (queue = 0; queue < LINKS; queue = queue + 1) begin : g_ctrl_queue
      wire                     queue_full;
      wire                     queue_empty;
      /* verilator lint_off UNUSEDSIGNAL */
      wire [CTRL_QUEUE_CW-1:0] queue_count;
      /* verilator lint_on UNUSEDSIGNAL */

      gsf_fifo #(
          .WIDTH(`GSF_ECDESC_W),
          .DEPTH(CTRL_QUEUE_DEPTH)
      ) u_queue (
          .clk      (clk),
          .rst_n    (unit_rst_n_reg[RESET_PEER_CTL]),
          .push     (rx_ctrl_valid[queue] && !queue_full),
          .push_data(rx_ctrl_desc[queue*`GSF_ECDESC_W+:`GSF_ECDESC_W]),
          .full     (queue_full),
          .pop      (ctrl_queue_ready[queue]),
          .pop_data (ctrl_queue_desc[queue*`GSF_ECDESC_W+:`GSF_ECDESC_W]),
          .empty    (queue_empty),
          .count    (queue_count)
      );

      assign rx_ctrl_ready[queue]    = !queue_full;
      assign ctrl_queue_valid[queue] = !queue_empty;
      assign ctrl_shed[queue]        = rx_ctrl_valid[queue] && queue_full;
    end
  endgenerate

  // ----------------------------------------------------------------------------
  // Control cell counts
  // ----------------------------------------------------------------------------
  // A shed cell counts as CTRL_RX and CTRL_DROP. Several can fall in the
  // cycle in which the peer controller counts its own, so each count keeps
  // a backlog and reports one event a cycle. The backlog stays below 32
  // because a link ends at most one cell in 16 cycles.
  localparam CTRL_BACKLOG_W = 6;

  wire                      peer_ctrl_rx;
  wire                      peer_ctrl_drop;
  reg  [CTRL_BACKLOG_W-1:0] shed_count;
  reg  [CTRL_BACKLOG_W-1:0] ctrl_rx_backlog_reg;
  reg  [CTRL_BACKLOG_W-1:0] ctrl_drop_backlog_reg;

  integer shed_link;
  always @(*) begin
    shed_count = {CTRL_BACKLOG_W{1'b0}};
    for (shed_link = 0; shed_link < LINKS; shed_link = shed_link + 1) begin
      shed_count = shed_count + {{(CTRL_BACKLOG_W - 1) {1'b0}}, ctrl_shed[shed_link]};
    end
  end

  wire ctrl_rx_report = (ctrl_rx_backlog_reg != {CTRL_BACKLOG_W{1'b0}});
  wire ctrl_drop_report = (ctrl_drop_backlog_reg != {CTRL_BACKLOG_W{1'b0}});

  always @(posedge clk) begin
    if (!unit_rst_n_reg[RESET_TOP]) begin
      ctrl_rx_backlog_reg   <= {CTRL_BACKLOG_W{1'b0}};
      ctrl_drop_backlog_reg <= {CTRL_BACKLOG_W{1'b0}};
    end else begin
      ctrl_rx_backlog_reg <= ctrl_rx_backlog_reg + shed_count +
          {{(CTRL_BACKLOG_W - 1) {1'b0}}, peer_ctrl_rx} -
          {{(CTRL_BACKLOG_W - 1) {1'b0}}, ctrl_rx_report};
      ctrl_drop_backlog_reg <= ctrl_drop_backlog_reg + shed_count +
          {{(CTRL_BACKLOG_W - 1) {1'b0}}, peer_ctrl_drop} -
          {{(CTRL_BACKLOG_W - 1) {1'b0}}, ctrl_drop_report};
    end
  end

  assign ev_node[`GSF_EV_CTRL_RX]   = ctrl_rx_report;
  assign ev_node[`GSF_EV_CTRL_DROP] = ctrl_drop_report;

  gsf_peer_ctl #(
      .NODES   (NODES),
      .CLASSES (CLASSES),
      .LINKS   (LINKS)
  ) u_peer_ctl (
      .clk              (clk),
      .rst_n            (unit_rst_n_reg[RESET_PEER_CTL]),
      .cfg_enable       (cfg_enable),
      .cfg_node_id      (cfg_node_id),
      .cfg_peer_present (cfg_peer_present),
      .cfg_resync_timer (cfg_resync_timer),
      .cfg_loss_timeout (cfg_loss_timeout),
      .cfg_ctrl_gap     (cfg_ctrl_gap),
      .local_mask       (local_mask),
      .resync_all       (resync_all),
      .resync_ask       (credit_resync_ask),
      .s_ice_valid      (ice_out_valid),
      .s_ice_ready      (ice_out_ready),
      .s_ice            (ice_out),
      .m_ice_valid      (ice_in_valid),
      .m_ice_ready      (ice_in_ready),
      .m_ice            (ice_in),
      .s_ece_valid      (ece_out_valid),
      .s_ece_ready      (ece_out_ready),
      .s_ece            (ece_out),
      .m_ece_valid      (ece_in_valid),
      .m_ece_ready      (ece_in_ready),
      .m_ece            (ece_in),
      .cpool_valid      (cpool_valid),
      .cpool_slot       (cpool_slot),
      .cpool_pop        (cpool_pop),
      .buf_wr_valid     (pc_buf_wr_valid),
      .buf_wr_ready     (pc_buf_wr_ready),
      .buf_wr_slot      (pc_buf_wr_slot),
      .buf_wr_half      (pc_buf_wr_half),
      .buf_wr_data      (pc_buf_wr_data),
      .m_cell_valid     (pc_cell_valid),
      .m_cell_ready     (pc_cell_ready),
      .m_cell_desc      (pc_cell_desc),
      .spray_held       (spray_ctrl_held),
      .spray_discard    (spray_ctrl_discard),
      .s_ctrl_valid     (ctrl_queue_valid),
      .s_ctrl_ready     (ctrl_queue_ready),
      .s_ctrl_desc      (ctrl_queue_desc),
      .buf_rd_valid     (pc_rd_valid),
      .buf_rd_ready     (pc_rd_ready),
      .buf_rd_slot      (pc_rd_slot),
      .buf_rd_half      (pc_rd_half),
      .buf_rsp_valid    (pc_rsp_valid),
      .buf_rsp_uncorr   (pc_rsp_uncorr),
      .buf_rsp_data     (pc_rsp_data),
      .free_valid       (pc_free_valid),
      .free_ready       (pc_free_ready),
      .free_slot        (pc_free_slot),
      .arm_valid        (arm_valid),
      .arm_ready        (arm_ready),
      .arm_flow         (arm_flow),
      .arm_seq          (arm_seq),
      .nxt_req_valid    (nxt_req_valid),
      .nxt_req_ready    (nxt_req_ready),
      .nxt_req_flow     (nxt_req_flow),
      .nxt_rsp_valid    (nxt_rsp_valid),
      .nxt_rsp_seq      (nxt_rsp_seq),
      .nxt_rsp_idle     (nxt_rsp_idle),
      .nxt_rsp_owed     (nxt_rsp_owed),
      .seta_valid       (seta_valid),
      .seta_ready       (seta_ready),
      .seta_flow        (seta_flow),
      .seta_seq         (seta_seq),
      .drop_valid       (open_drop_valid),
      .drop_ready       (open_drop_ready),
      .drop_flow        (open_drop_flow),
      .mark_valid       (mark_valid),
      .mark_flow        (mark_flow),
      .mark_cells       (mark_cells),
      .peer_mask        (peer_mask),
      .mask_acked       (mask_acked),
      .init_done        (peer_init_done),
      .drop_source      (drop_source),
      .peer_resync      (peer_resync),
      .ev_ctrl_tx       (ev_node[`GSF_EV_CTRL_TX]),
      .ev_ctrl_rx       (peer_ctrl_rx),
      .ev_stale_epoch   (ev_node[`GSF_EV_STALE_EPOCH]),
      .ev_resync        (ev_node[`GSF_EV_RESYNC]),
      .ev_ctrl_drop     (peer_ctrl_drop),
      .ev_request       (ev_node[`GSF_EV_REQUEST]),
      .ev_return        (ev_node[`GSF_EV_RETURN]),
      .ev_grant         (ev_node[`GSF_EV_GRANT]),
      .ecc_corr         (peer_ecc_corr),
      .ecc_uncorr       (peer_ecc_uncorr),
      .ecc_repair       (peer_ecc_repair)
  );

  // ----------------------------------------------------------------------------
  // Register file and link health
  // ----------------------------------------------------------------------------
  gsf_regs #(
      .NODES      (NODES),
      .CLASSES    (CLASSES),
      .LINKS      (LINKS),
      .IBUF_CELLS (IBUF_CELLS),
      .EBUF_CELLS (EBUF_CELLS)
  ) u_regs (
      .clk                (clk),
      .rst_n              (rst_n),
      .unit_rst_n         (unit_rst_n_reg[RESET_REGS]),
      .s_apb_psel         (s_apb_psel),
      .s_apb_penable      (s_apb_penable),
      .s_apb_pwrite       (s_apb_pwrite),
      .s_apb_paddr        (s_apb_paddr),
      .s_apb_pwdata       (s_apb_pwdata),
      .s_apb_pstrb        (s_apb_pstrb),
      .s_apb_pprot        (s_apb_pprot),
      .s_apb_prdata       (s_apb_prdata),
      .s_apb_pready       (s_apb_pready),
      .s_apb_pslverr      (s_apb_pslverr),
      .irq                (irq),
      .init_done          (init_done),
      .cfg_enable         (cfg_enable),
      .cfg_enable_next    (cfg_enable_next),
      .cfg_node_id        (cfg_node_id),
      .cfg_peer_present   (cfg_peer_present),
      .cfg_strict_level   (cfg_strict_level),
      .cfg_quantum        (cfg_quantum),
      .cfg_class_weight   (cfg_class_weight),
      .cfg_shaper_rate    (cfg_shaper_rate),
      .cfg_shaper_burst   (cfg_shaper_burst),
      .cfg_age_time       (cfg_age_time),
      .cfg_refresh_time   (cfg_refresh_time),
      .cfg_loss_timeout   (cfg_loss_timeout),
      .cfg_resync_timer   (cfg_resync_timer),
      .cfg_ctrl_gap       (cfg_ctrl_gap),
      .cfg_replay_timeout (cfg_replay_timeout),
      .cfg_replay_limit   (cfg_replay_limit),
      .cfg_ack_timer      (cfg_ack_timer),
      .scrub_en           (scrub_en),
      .flush_valid        (flush_valid),
      .flush_ready        (flush_ready),
      .flush_voq          (flush_voq),
      .ind_req_valid      (ind_req_valid),
      .ind_req_ready      (ind_req_ready),
      .ind_req_write      (ind_req_write),
      .ind_req_voq        (ind_req_voq),
      .ind_req_wdata      (ind_req_wdata),
      .ind_rsp_valid      (ind_rsp_valid),
      .ind_rsp_threshold  (ind_rsp_threshold),
      .ind_rsp_occupancy  (ind_rsp_occupancy),
      .pcs_lane_up        (pcs_lane_up),
      .pcs_rx_valid       (pcs_rx_valid),
      .pcs_rx_ctl         (pcs_rx_ctl),
      .pcs_rx_data        (pcs_rx_data),
      .pcs_tx_ready       (pcs_tx_ready),
      .peer_train_state   (peer_train_state),
      .rx_activity        (rx_activity),
      .peer_node_id       (peer_node_id),
      .peer_plane         (peer_plane),
      .replay_empty       (replay_empty),
      .mask_acked         (mask_acked),
      .link_state         (link_state),
      .train_state        (train_state),
      .link_admit         (link_admit),
      .local_mask         (local_mask),
      .resync_all         (resync_all),
      .ev_node            (ev_node),
      .ev_link            (ev_link),
      .ecc_corr           (ecc_corr),
      .ecc_uncorr         (ecc_uncorr),
      .ecc_repair         (ecc_repair),
      .ibuf_free          (ibuf_free),
      .ebuf_free          (ebuf_free),
      .ebuf_unreserved    (ebuf_unreserved),
      .peer_resync        (peer_resync)
  );

endmodule
