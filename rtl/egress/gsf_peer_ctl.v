// ============================================================================
// gsf_peer_ctl.v
// Control cells, per-peer epochs and resync
// ============================================================================
`include "gsf_defs.vh"

module gsf_peer_ctl #(
    parameter NODES   = 16,
    parameter CLASSES = 4,
    parameter LINKS   = 4,
    parameter FLOW_W  = $clog2(NODES * CLASSES)
) (
    input wire clk,
    input wire rst_n,

    // Configuration
    input wire                   cfg_enable,
    input wire [`GSF_NODE_W-1:0] cfg_node_id,
    input wire [      NODES-1:0] cfg_peer_present,
    input wire [           15:0] cfg_resync_timer,
    input wire [           15:0] cfg_loss_timeout,
    input wire [            7:0] cfg_ctrl_gap,
    input wire [`GSF_MASK_W-1:0] local_mask,
    input wire                   resync_all,
    input wire [      NODES-1:0] resync_ask,

    // Ingress credit entries (requests and returns out, grants in)
    input  wire                   s_ice_valid,
    output wire                   s_ice_ready,
    input  wire [`GSF_CENT_W-1:0] s_ice,
    output wire                   m_ice_valid,
    input  wire                   m_ice_ready,
    output wire [`GSF_CENT_W-1:0] m_ice,

    // Egress credit entries (grants out, requests and returns in)
    input  wire                   s_ece_valid,
    output wire                   s_ece_ready,
    input  wire [`GSF_CENT_W-1:0] s_ece,
    output wire                   m_ece_valid,
    input  wire                   m_ece_ready,
    output wire [`GSF_CENT_W-1:0] m_ece,

    // Control cell composition
    input  wire                    cpool_valid,
    input  wire [ `GSF_SLOT_W-1:0] cpool_slot,
    output wire                    cpool_pop,
    output wire                    buf_wr_valid,
    input  wire                    buf_wr_ready,
    output wire [ `GSF_SLOT_W-1:0] buf_wr_slot,
    output wire                    buf_wr_half,
    output wire [ `GSF_HALF_W-1:0] buf_wr_data,
    output wire                    m_cell_valid,
    input  wire                    m_cell_ready,
    output wire [`GSF_IDESC_W-1:0] m_cell_desc,
    input  wire                    spray_held,
    input  wire                    spray_discard,

    // Received control cells
    input  wire [              LINKS-1:0] s_ctrl_valid,
    output wire [              LINKS-1:0] s_ctrl_ready,
    input  wire [LINKS*`GSF_ECDESC_W-1:0] s_ctrl_desc,
    output wire                           buf_rd_valid,
    input  wire                           buf_rd_ready,
    output wire [        `GSF_SLOT_W-1:0] buf_rd_slot,
    output wire                           buf_rd_half,
    input  wire                           buf_rsp_valid,
    input  wire                           buf_rsp_uncorr,
    input  wire [        `GSF_HALF_W-1:0] buf_rsp_data,
    output wire                           free_valid,
    input  wire                           free_ready,
    output wire [        `GSF_SLOT_W-1:0] free_slot,

    // Loss timer arming and next-expected query at the resequencer
    output wire                   arm_valid,
    input  wire                   arm_ready,
    output wire [     FLOW_W-1:0] arm_flow,
    output wire [`GSF_FSEQ_W-1:0] arm_seq,
    output wire                   nxt_req_valid,
    input  wire                   nxt_req_ready,
    output wire [     FLOW_W-1:0] nxt_req_flow,
    input  wire                   nxt_rsp_valid,
    input  wire [`GSF_FSEQ_W-1:0] nxt_rsp_seq,
    input  wire                   nxt_rsp_idle,
    input  wire                   nxt_rsp_owed,

    // Set-A at the resequencer, open packet discard at reassembly
    output wire                   seta_valid,
    input  wire                   seta_ready,
    output wire [     FLOW_W-1:0] seta_flow,
    output wire [`GSF_FSEQ_W-1:0] seta_seq,
    output wire                   drop_valid,
    input  wire                   drop_ready,
    output wire [     FLOW_W-1:0] drop_flow,

    // Cells granted and not accounted, from the egress scheduler
    input wire                   mark_valid,
    input wire [     FLOW_W-1:0] mark_flow,
    input wire [`GSF_FSEQ_W-1:0] mark_cells,

    // Reachable planes per peer, mask acknowledgement
    output wire [NODES*`GSF_MASK_W-1:0] peer_mask,
    output wire                         mask_acked,

    // Status and events
    output wire             init_done,
    output wire [NODES-1:0] drop_source,
    output wire [NODES-1:0] peer_resync,
    output wire             ev_ctrl_tx,
    output wire             ev_ctrl_rx,
    output wire             ev_stale_epoch,
    output wire             ev_resync,
    output wire             ev_ctrl_drop,
    output wire             ev_request,
    output wire             ev_return,
    output wire             ev_grant,
    output wire             ecc_corr,
    output wire             ecc_uncorr,
    output wire             ecc_repair
);

  localparam PEER_W = (NODES > 1) ? $clog2(NODES) : 1;
  localparam CLASS_IW = (CLASSES > 1) ? $clog2(CLASSES) : 1;
  localparam integer CLASS_COUNT = CLASSES;
  localparam [`GSF_CLASS_W:0] CLASS_LIMIT = CLASS_COUNT[`GSF_CLASS_W:0];
  localparam EW = `GSF_EPOCH_W;
  localparam MW = `GSF_MASK_W;
  localparam CENT_W = `GSF_CENT_W;
  localparam FLOWS = NODES * CLASSES;

  localparam [1:0] JOB_STATE = 2'd1;
  localparam [1:0] JOB_CHECK = 2'd2;

  // ----------------------------------------------------------------------------
  // Timer period and triggers
  // ----------------------------------------------------------------------------
  reg  [     15:0] tick_timer_reg;
  reg              enable_reg;
  reg  [NODES-1:0] present_reg;
  wire             tick = (tick_timer_reg >= cfg_resync_timer);

  always @(posedge clk) begin
    if (!rst_n) begin
      tick_timer_reg <= 16'd0;
    end else begin
      tick_timer_reg <= tick ? 16'd0 : tick_timer_reg + 16'd1;
    end
  end

  // The edge detectors follow their inputs through reset, which the
  // register file holds at zero, so the first rise after reset is seen.
  always @(posedge clk) begin
    enable_reg  <= cfg_enable;
    present_reg <= cfg_peer_present;
  end

  // Both directions resync with every present peer on an own link failure
  // or CTRL.ENABLE rising, and with a peer that becomes present while enabled
  wire                    enable_rise = cfg_enable && !enable_reg;
  wire [       NODES-1:0] present_rise = cfg_peer_present & ~present_reg & {NODES{cfg_enable}};
  wire [       NODES-1:0] all_start = {NODES{resync_all || enable_rise}} | present_rise;

  // ----------------------------------------------------------------------------
  // Received items
  // ----------------------------------------------------------------------------
  wire                    item_valid;
  wire                    item_header;
  wire                    item_last;
  wire [ `GSF_NODE_W-1:0] item_src;
  wire [             2:0] item_opcode;
  wire [          MW-1:0] item_mask;
  wire [            31:0] item_word;
  wire                    item_ready;

  wire [      PEER_W-1:0] src = item_src[PEER_W-1:0];
  wire [             2:0] item_type = item_word[`GSF_ENT_TYPE];
  wire [`GSF_CLASS_W-1:0] item_class = item_word[`GSF_ENT_CLASS];
  wire [ `GSF_FSEQ_W-1:0] item_seq = item_word[`GSF_ENT_SEQ];
  wire [          EW-1:0] item_fwd = item_word[`GSF_CC_EPOCH_FWD];
  wire [          EW-1:0] item_rev = item_word[`GSF_CC_EPOCH_REV];
  wire                    item_held = item_word[`GSF_CC_HELD_BIT];
  wire [          EW-1:0] item_held_epoch = item_word[`GSF_CC_HELD_EPOCH];
  wire                    item_class_ok = ({1'b0, item_class} < CLASS_LIMIT);
  wire [      FLOW_W-1:0] item_flow = {src, item_class[CLASS_IW-1:0]};

  wire                    item_take;
  wire                    header_take;
  wire                    item_to_ece;
  wire                    item_arm;
  wire [             1:0] item_arm_kind;
  wire [          EW-1:0] item_fwd_epoch;
  wire                    cell_reset;
  wire                    cell_held;
  wire                    cell_done;
  wire [     CLASSES-1:0] class_seen;
  wire                    fill_go;
  wire [    CLASS_IW-1:0] fill_class;
  wire [          EW-1:0] fill_epoch;
  wire                    ece_free;
  wire                    arm_idle;
  wire                    done_checking;
  wire                    done_busy;

  wire                    freeze_new;
  wire                    done_accept;
  wire                    rev_ok;
  wire                    src_frozen;
  wire                    src_thawing;
  wire                    fwd_ok;
  wire                    src_idle;
  wire                    src_freezing;
  wire                    src_reset;
  wire                    wrong_forward;
  wire                    wrong_reverse;

  wire                    refreeze_any;
  wire [      PEER_W-1:0] refreeze_peer;
  wire [          EW-1:0] refreeze_epoch;
  wire                    internal_ice;
  wire                    internal_ece;
  wire [      CENT_W-1:0] internal_ece_entry;

  // The DONE sequence owns the job port only while it checks the flows.
  // Its later steps wait for batch room, which can wait for received
  // entries to be taken.
  wire                    arm_for_items = arm_idle && !done_checking;

  gsf_peer_ctl_items #(
      .CLASSES (CLASSES),
      .PEER_W  (PEER_W),
      .CLASS_IW(CLASS_IW)
  ) u_items (
      .clk               (clk),
      .rst_n             (rst_n),
      .item_valid        (item_valid),
      .item_ready        (item_ready),
      .item_header       (item_header),
      .item_last         (item_last),
      .item_src          (item_src),
      .item_opcode       (item_opcode),
      .item_word         (item_word),
      .item_class_ok     (item_class_ok),
      .item_take         (item_take),
      .header_take       (header_take),
      .fwd_ok            (fwd_ok),
      .rev_ok            (rev_ok),
      .done_accept       (done_accept),
      .freeze_new        (freeze_new),
      .src_frozen        (src_frozen),
      .src_thawing       (src_thawing),
      .src_idle          (src_idle),
      .src_freezing      (src_freezing),
      .src_reset         (src_reset),
      .arm_free          (arm_for_items),
      .item_to_ece       (item_to_ece),
      .item_arm          (item_arm),
      .item_arm_kind     (item_arm_kind),
      .wrong_forward     (wrong_forward),
      .wrong_reverse     (wrong_reverse),
      .fwd_epoch         (item_fwd_epoch),
      .cell_reset        (cell_reset),
      .cell_held         (cell_held),
      .cell_done         (cell_done),
      .class_seen        (class_seen),
      .fill_go           (fill_go),
      .fill_class        (fill_class),
      .fill_epoch        (fill_epoch),
      .refreeze_any      (refreeze_any),
      .refreeze_peer     (refreeze_peer),
      .refreeze_epoch    (refreeze_epoch),
      .internal_ice      (internal_ice),
      .internal_ece      (internal_ece),
      .internal_ece_entry(internal_ece_entry),
      .ece_free          (ece_free),
      .m_ice_valid       (m_ice_valid),
      .m_ice_ready       (m_ice_ready),
      .m_ice             (m_ice),
      .m_ece_valid       (m_ece_valid),
      .m_ece_ready       (m_ece_ready),
      .m_ece             (m_ece),
      .ev_stale_epoch    (ev_stale_epoch)
  );

  wire ack_take = item_take && !item_header && (item_type == `GSF_ET_MASK_ACK);

  // ----------------------------------------------------------------------------
  // Source side
  // ----------------------------------------------------------------------------
  wire state_last;
  wire [PEER_W-1:0] state_peer;
  wire state_frozen;
  wire [`GSF_CE_STAMP_W-1:0] state_stamp;
  wire set_drop;
  wire tx_start;
  wire [PEER_W-1:0] tx_peer;
  reg [2:0] tx_opcode;
  wire [EW-1:0] tx_fwd_epoch;
  wire [EW-1:0] tx_held_epoch;
  wire tx_held;
  wire [NODES-1:0] ask_due;
  wire [NODES-1:0] state_due;
  wire [NODES-1:0] frozen;
  wire [NODES-1:0] thawing;

  // Requests, returns and resync requests stop only until the DONE cell
  wire [NODES-1:0] frozen_whole = frozen & ~thawing;
  wire              thaw_take = item_take && !item_header && cell_done
                              && (item_type == `GSF_ET_DONE) && item_class_ok;

  // No resync request goes to a peer while frozen toward it, because the
  // resync that froze the relation covers the trigger. The request would be
  // ignored there and then repeated after the DONE, starting another one.
  wire [NODES-1:0] ask_start = (all_start | resync_ask) & ~frozen_whole;

  gsf_peer_source #(
      .NODES   (NODES),
      .CLASSES (CLASSES),
      .PEER_W  (PEER_W),
      .CLASS_IW(CLASS_IW)
  ) u_source (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_peer_present(cfg_peer_present),
      .tick            (tick),
      .ask_start       (ask_start),
      .header_take     (header_take),
      .item_opcode     (item_opcode),
      .src             (src),
      .item_rev        (item_rev),
      .freeze_new      (freeze_new),
      .done_accept     (done_accept),
      .rev_ok          (rev_ok),
      .src_frozen      (src_frozen),
      .src_thawing     (src_thawing),
      .thaw_take       (thaw_take),
      .thaw_class      (item_class[CLASS_IW-1:0]),
      .class_seen      (class_seen),
      .wrong_reverse   (wrong_reverse),
      .refreeze_any    (refreeze_any),
      .refreeze_peer   (refreeze_peer),
      .refreeze_epoch  (refreeze_epoch),
      .refreeze_sent   (internal_ice),
      .state_last      (state_last),
      .state_peer      (state_peer),
      .state_frozen    (state_frozen),
      .state_stamp     (state_stamp),
      .set_drop        (set_drop),
      .tx_start        (tx_start),
      .tx_peer         (tx_peer),
      .tx_opcode       (tx_opcode),
      .tx_fwd_epoch    (tx_fwd_epoch),
      .tx_held_epoch   (tx_held_epoch),
      .tx_held         (tx_held),
      .ask_due         (ask_due),
      .state_due       (state_due),
      .frozen          (frozen),
      .thawing         (thawing)
  );


  // ----------------------------------------------------------------------------
  // Owner side
  // ----------------------------------------------------------------------------
  wire [ NODES-1:0] owner_start;
  wire              start_go;
  wire              freeze_any;
  wire [PEER_W-1:0] freeze_peer;
  wire [    EW-1:0] freeze_epoch;
  wire              freeze_ece_sent;
  wire              done_pick_take;
  wire [PEER_W-1:0] done_pick;
  wire [PEER_W-1:0] done_peer;
  wire              done_finish;
  wire              done_resend;
  wire              done_abort;
  wire [    EW-1:0] done_epoch;
  wire              done_no_state;
  wire [ NODES-1:0] check_due;
  wire [ NODES-1:0] redone_due;
  wire [    EW-1:0] tx_own_epoch;
  wire [ NODES-1:0] freeze_cell_due;
  wire [ NODES-1:0] done_cell_due;
  wire [ NODES-1:0] owner_busy;

  // A resync request from a peer starts its relation as owner
  wire              request_take = header_take && (item_opcode == `GSF_OP_RESYNC_REQ);

  assign owner_start = all_start | (({{(NODES - 1) {1'b0}}, 1'b1} << src) & {NODES{request_take}});

  gsf_peer_owner #(
      .NODES (NODES),
      .PEER_W(PEER_W)
  ) u_owner (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_peer_present(cfg_peer_present),
      .cfg_loss_timeout(cfg_loss_timeout),
      .tick            (tick),
      .owner_start     (owner_start),
      .header_take     (header_take),
      .item_opcode     (item_opcode),
      .src             (src),
      .item_fwd        (item_fwd),
      .item_held       (item_held),
      .item_held_epoch (item_held_epoch),
      .fwd_ok          (fwd_ok),
      .src_idle        (src_idle),
      .src_freezing    (src_freezing),
      .src_reset       (src_reset),
      .wrong_forward   (wrong_forward),
      .start_go        (start_go),
      .freeze_any      (freeze_any),
      .freeze_peer     (freeze_peer),
      .freeze_epoch    (freeze_epoch),
      .freeze_sent     (freeze_ece_sent),
      .done_pick_take  (done_pick_take),
      .done_pick       (done_pick),
      .done_peer       (done_peer),
      .done_finish     (done_finish),
      .done_resend     (done_resend),
      .done_abort      (done_abort),
      .done_busy       (done_busy),
      .done_epoch      (done_epoch),
      .done_no_state   (done_no_state),
      .check_due       (check_due),
      .redone_due      (redone_due),
      .tx_start        (tx_start),
      .tx_peer         (tx_peer),
      .tx_opcode       (tx_opcode),
      .tx_own_epoch    (tx_own_epoch),
      .freeze_cell_due (freeze_cell_due),
      .done_cell_due   (done_cell_due),
      .busy            (owner_busy),
      .drop_source     (drop_source)
  );

  // ----------------------------------------------------------------------------
  // Loss timer marks and drain checks
  // ----------------------------------------------------------------------------
  wire                   done_query;
  wire [     FLOW_W-1:0] done_query_flow;
  wire                   done_answer;
  wire [`GSF_FSEQ_W-1:0] answer_seq;
  wire                   answer_reached;
  wire                   answer_discard;
  wire                   job_load = done_query || fill_go || (item_take && item_arm);
  wire [     FLOW_W-1:0] fill_flow = {src, fill_class};
  wire                   mark_ecc_corr;
  wire                   mark_ecc_uncorr;

  gsf_peer_mark #(
      .FLOWS (FLOWS),
      .FLOW_W(FLOW_W)
  ) u_mark (
      .clk           (clk),
      .rst_n         (rst_n),
      .init_done     (init_done),
      .job_load      (job_load),
      .job_kind      (done_query ? JOB_CHECK : fill_go ? JOB_STATE : item_arm_kind),
      .job_flow      (done_query ? done_query_flow : fill_go ? fill_flow : item_flow),
      .job_seq       (item_seq),
      .job_epoch     (done_query ? done_epoch : fill_go ? fill_epoch : item_fwd_epoch),
      .job_reset     (cell_reset && !fill_go),
      .job_held      (cell_held && !fill_go),
      .job_inside    (item_word[`GSF_ENT_INSIDE_BIT] && !fill_go),
      .idle          (arm_idle),
      .answer_valid  (done_answer),
      .answer_seq    (answer_seq),
      .answer_reached(answer_reached),
      .answer_discard(answer_discard),
      .owed_valid    (mark_valid),
      .owed_cells    (mark_cells),
      .nxt_req_valid (nxt_req_valid),
      .nxt_req_ready (nxt_req_ready),
      .nxt_req_flow  (nxt_req_flow),
      .nxt_rsp_valid (nxt_rsp_valid),
      .nxt_rsp_seq   (nxt_rsp_seq),
      .nxt_rsp_idle  (nxt_rsp_idle),
      .nxt_rsp_owed  (nxt_rsp_owed),
      .arm_valid     (arm_valid),
      .arm_ready     (arm_ready),
      .arm_flow      (arm_flow),
      .arm_seq       (arm_seq),
      .seta_valid    (seta_valid),
      .seta_ready    (seta_ready),
      .seta_flow     (seta_flow),
      .seta_seq      (seta_seq),
      .ecc_corr      (mark_ecc_corr),
      .ecc_uncorr    (mark_ecc_uncorr)
  );

  // ----------------------------------------------------------------------------
  // Drain check and DONE sequence
  // ----------------------------------------------------------------------------
  wire        done_entry_due;
  wire        done_entry_take;
  wire [31:0] done_word;

  gsf_peer_done #(
      .NODES   (NODES),
      .CLASSES (CLASSES),
      .PEER_W  (PEER_W),
      .CLASS_IW(CLASS_IW)
  ) u_done (
      .clk               (clk),
      .rst_n             (rst_n),
      .check_due         (check_due),
      .redone_due        (redone_due),
      .done_pick_take    (done_pick_take),
      .done_pick         (done_pick),
      .done_epoch        (done_epoch),
      .done_no_state     (done_no_state),
      .done_peer         (done_peer),
      .done_finish       (done_finish),
      .done_resend       (done_resend),
      .done_abort        (done_abort),
      .done_busy         (done_busy),
      .arm_idle          (arm_idle),
      .done_checking     (done_checking),
      .done_query        (done_query),
      .done_query_flow   (done_query_flow),
      .done_answer       (done_answer),
      .answer_seq        (answer_seq),
      .answer_reached    (answer_reached),
      .answer_discard    (answer_discard),
      .ece_free          (ece_free),
      .item_to_ece       (item_valid && item_to_ece),
      .freeze_any        (freeze_any),
      .freeze_peer       (freeze_peer),
      .freeze_epoch      (freeze_epoch),
      .internal_ece      (internal_ece),
      .internal_ece_entry(internal_ece_entry),
      .freeze_ece_sent   (freeze_ece_sent),
      .drop_valid        (drop_valid),
      .drop_ready        (drop_ready),
      .drop_flow         (drop_flow),
      .sel_done          (done_entry_due),
      .done_entry_take   (done_entry_take),
      .done_word         (done_word)
  );

  // ----------------------------------------------------------------------------
  // Entry batches, cell composition and plane masks
  // ----------------------------------------------------------------------------
  wire tx_ecc_corr;
  wire tx_ecc_uncorr;

  gsf_peer_batch #(
      .NODES  (NODES),
      .CLASSES(CLASSES),
      .LINKS  (LINKS),
      .PEER_W (PEER_W)
  ) u_batch (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_enable      (cfg_enable),
      .cfg_peer_present(cfg_peer_present),
      .cfg_ctrl_gap    (cfg_ctrl_gap),
      .local_mask      (local_mask),
      .tick            (tick),
      .s_ice_valid     (s_ice_valid),
      .s_ice_ready     (s_ice_ready),
      .s_ice           (s_ice),
      .s_ece_valid     (s_ece_valid),
      .s_ece_ready     (s_ece_ready),
      .s_ece           (s_ece),
      .done_entry_due  (done_entry_due),
      .done_busy       (done_busy),
      .done_peer       (done_peer),
      .done_word       (done_word),
      .done_entry_take (done_entry_take),
      .frozen          (frozen_whole),
      .owner_busy      (owner_busy),
      .done_cell_due   (done_cell_due),
      .freeze_cell_due (freeze_cell_due),
      .ask_due         (ask_due),
      .state_due       (state_due),
      .state_last      (state_last),
      .state_peer      (state_peer),
      .state_frozen    (state_frozen),
      .state_stamp     (state_stamp),
      .set_drop        (set_drop),
      .header_take     (header_take),
      .src             (src),
      .item_opcode     (item_opcode),
      .item_mask       (item_mask),
      .ack_take        (ack_take),
      .ack_mask        (item_word[`GSF_ENT_MASK]),
      .tx_start        (tx_start),
      .tx_peer         (tx_peer),
      .tx_opcode       (tx_opcode),
      .tx_own_epoch    (tx_own_epoch),
      .tx_fwd_epoch    (tx_fwd_epoch),
      .tx_held_epoch   (tx_held_epoch),
      .tx_held         (tx_held),
      .cpool_valid     (cpool_valid),
      .cpool_slot      (cpool_slot),
      .cpool_pop       (cpool_pop),
      .buf_wr_valid    (buf_wr_valid),
      .buf_wr_ready    (buf_wr_ready),
      .buf_wr_slot     (buf_wr_slot),
      .buf_wr_half     (buf_wr_half),
      .buf_wr_data     (buf_wr_data),
      .m_cell_valid    (m_cell_valid),
      .m_cell_ready    (m_cell_ready),
      .m_cell_desc     (m_cell_desc),
      .spray_held      (spray_held),
      .spray_discard   (spray_discard),
      .peer_mask       (peer_mask),
      .mask_acked      (mask_acked),
      .ev_ctrl_tx      (ev_ctrl_tx),
      .ev_request      (ev_request),
      .ev_return       (ev_return),
      .ev_grant        (ev_grant),
      .ecc_corr        (tx_ecc_corr),
      .ecc_uncorr      (tx_ecc_uncorr)
  );

  assign ecc_corr   = tx_ecc_corr || mark_ecc_corr;
  assign ecc_uncorr = tx_ecc_uncorr || mark_ecc_uncorr;
  assign ecc_repair = 1'b0;

  // ----------------------------------------------------------------------------
  // Cell read-out
  // ----------------------------------------------------------------------------
  gsf_peer_rx #(
      .NODES(NODES),
      .LINKS(LINKS)
  ) u_rx (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_peer_present(cfg_peer_present),
      .s_ctrl_valid    (s_ctrl_valid),
      .s_ctrl_ready    (s_ctrl_ready),
      .s_ctrl_desc     (s_ctrl_desc),
      .buf_rd_valid    (buf_rd_valid),
      .buf_rd_ready    (buf_rd_ready),
      .buf_rd_slot     (buf_rd_slot),
      .buf_rd_half     (buf_rd_half),
      .buf_rsp_valid   (buf_rsp_valid),
      .buf_rsp_uncorr  (buf_rsp_uncorr),
      .buf_rsp_data    (buf_rsp_data),
      .free_valid      (free_valid),
      .free_ready      (free_ready),
      .free_slot       (free_slot),
      .item_valid      (item_valid),
      .item_ready      (item_ready),
      .item_header     (item_header),
      .item_last       (item_last),
      .item_src        (item_src),
      .item_opcode     (item_opcode),
      .item_mask       (item_mask),
      .item_word       (item_word),
      .ev_ctrl_rx      (ev_ctrl_rx),
      .ev_ctrl_drop    (ev_ctrl_drop)
  );

  // ----------------------------------------------------------------------------
  // Status
  // ----------------------------------------------------------------------------
  assign peer_resync = owner_busy | frozen;
  assign ev_resync   = start_go;

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, cfg_node_id, mark_flow};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
