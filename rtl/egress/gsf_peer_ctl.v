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
    input wire [            7:0] cfg_ctrl_gap,
    input wire [`GSF_MASK_W-1:0] local_mask,
    input wire                   resync_all,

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

    // Reachable planes per peer, mask acknowledgement
    output wire [NODES*`GSF_MASK_W-1:0] peer_mask,
    output wire                         mask_acked,

    // Status and events
    output wire [NODES-1:0] peer_resync,
    output wire             ev_ctrl_tx,
    output wire             ev_ctrl_rx,
    output wire             ev_stale_epoch,
    output wire             ev_resync,
    output wire             ev_ctrl_drop
);

  localparam PEER_W = (NODES > 1) ? $clog2(NODES) : 1;
  localparam CLASS_IW = (CLASSES > 1) ? $clog2(CLASSES) : 1;
  localparam integer NODE_COUNT = NODES;
  localparam [`GSF_NODE_W:0] NODE_LIMIT = NODE_COUNT[`GSF_NODE_W:0];
  localparam integer CLASS_COUNT = CLASSES;
  localparam [`GSF_CLASS_W:0] CLASS_LIMIT = CLASS_COUNT[`GSF_CLASS_W:0];
  localparam EW = `GSF_EPOCH_W;
  localparam MW = `GSF_MASK_W;
  localparam CENT_W = `GSF_CENT_W;
  localparam [MW-1:0] ALL_PLANES = (1 << LINKS) - 1;
  localparam integer LAST_CLASS = CLASSES - 1;

  // Relation owner states, per peer
  localparam [1:0] RS_IDLE = 2'd0;
  localparam [1:0] RS_FREEZE = 2'd1;
  localparam [1:0] RS_DRAIN = 2'd2;
  localparam [1:0] RS_DONE = 2'd3;

  // Drain length in resync timer periods
  localparam [1:0] DRAIN_TICKS = 2'd2;



  // DONE sequence states
  localparam [1:0] DS_IDLE = 2'd0;
  localparam [1:0] DS_QUERY = 2'd1;
  localparam [1:0] DS_ECE = 2'd2;
  localparam [1:0] DS_ENTRY = 2'd3;

  // ----------------------------------------------------------------------------
  // Entry formats
  // ----------------------------------------------------------------------------
  // The peer field is dropped, as the batch address carries it
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [31:0] entry_word;
    input [CENT_W-1:0] ce;
    reg [2:0] kind;
    reg [`GSF_COUNT_W-1:0] count;
    begin
      kind       = ce[`GSF_CE_TYPE];
      count      = ce[`GSF_CE_COUNT];
      entry_word = {kind, ce[`GSF_CE_CLASS], count, ce[`GSF_CE_SEQ]};
      if (kind == `GSF_ET_STATE) begin
        entry_word = {
          kind, ce[`GSF_CE_CLASS], count[`GSF_COUNT_W-1], ce[`GSF_CE_EPOCH], 6'd0, ce[`GSF_CE_SEQ]
        };
      end
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Epochs run 1 to 255, 0 meaning none
  function automatic [EW-1:0] next_epoch;
    input [EW-1:0] epoch;
    begin
      next_epoch = (epoch == {EW{1'b1}}) ? {{(EW - 1) {1'b0}}, 1'b1} : epoch + 1'b1;
    end
  endfunction

  function automatic [CENT_W-1:0] make_ce;
    input [2:0] kind;
    input [EW-1:0] epoch;
    input [`GSF_FSEQ_W-1:0] seq;
    input [`GSF_COUNT_W-1:0] count;
    input [`GSF_CLASS_W-1:0] class_id;
    input [`GSF_NODE_W-1:0] peer;
    begin
      make_ce = {kind, epoch, seq, count, class_id, peer};
    end
  endfunction

  // ----------------------------------------------------------------------------
  // Per-peer state
  // ----------------------------------------------------------------------------
  reg     [   EW-1:0] own_epoch_reg                               [0:NODES-1];
  reg     [   EW-1:0] far_epoch_reg                               [0:NODES-1];
  reg     [   MW-1:0] peer_mask_reg                               [0:NODES-1];
  reg     [   MW-1:0] acked_mask_reg                              [0:NODES-1];
  reg     [      1:0] owner_state_reg                             [0:NODES-1];
  reg     [      1:0] drain_ticks_reg                             [0:NODES-1];
  reg     [NODES-1:0] ack_due_reg;
  reg     [NODES-1:0] advert_due_reg;
  reg     [NODES-1:0] freeze_cell_due_reg;
  reg     [NODES-1:0] freeze_ece_due_reg;
  reg     [NODES-1:0] done_cell_due_reg;
  reg     [NODES-1:0] state_due_reg;
  reg     [NODES-1:0] ask_due_reg;
  reg     [NODES-1:0] start_due_reg;
  reg     [NODES-1:0] frozen_reg;
  reg     [NODES-1:0] reset_mark_reg;
  reg     [NODES-1:0] asking_reg;
  reg     [NODES-1:0] refreeze_due_reg;
  reg     [NODES-1:0] redone_due_reg;
  reg     [   MW-1:0] last_mask_reg;
  reg     [     15:0] tick_timer_reg;
  integer             p_pick;
  integer             p_ack;
  integer             p_seq;
  integer             p_acked;

  wire                tick = (tick_timer_reg >= cfg_resync_timer);

  always @(posedge clk) begin
    if (!rst_n) begin
      tick_timer_reg <= 16'd0;
    end else if (tick) begin
      tick_timer_reg <= 16'd0;
    end else begin
      tick_timer_reg <= tick_timer_reg + 16'd1;
    end
  end

  // ----------------------------------------------------------------------------
  // Received items
  // ----------------------------------------------------------------------------
  wire item_valid;
  wire item_header;
  wire [`GSF_NODE_W-1:0] item_src;
  wire [2:0] item_opcode;
  wire [MW-1:0] item_mask;
  wire [31:0] item_word;
  wire item_ready;

  wire [PEER_W-1:0] src = item_src[PEER_W-1:0];
  wire [2:0] item_type = item_word[`GSF_ENT_TYPE];
  wire [`GSF_CLASS_W-1:0] item_class = item_word[`GSF_ENT_CLASS];
  wire [`GSF_FSEQ_W-1:0] item_seq = item_word[`GSF_ENT_SEQ];
  wire [EW-1:0] item_fwd = item_word[`GSF_CC_EPOCH_FWD];
  wire [EW-1:0] item_rev = item_word[`GSF_CC_EPOCH_REV];
  wire item_class_ok = ({1'b0, item_class} < CLASS_LIMIT);

  // Epoch checks are taken at the header so that an epoch change made by
  // an entry does not turn the rest of the same cell stale.
  reg cell_fwd_ok_reg;
  reg cell_rev_ok_reg;
  reg cell_done_ok_reg;
  reg cell_reset_reg;
  reg cell_marked_reg;
  reg [EW-1:0] item_fwd_epoch_reg;
  reg [EW-1:0] item_rev_epoch_reg;

  // Output registers
  reg m_ice_valid_reg;
  reg [CENT_W-1:0] m_ice_reg;
  reg m_ece_valid_reg;
  reg [CENT_W-1:0] m_ece_reg;
  wire ice_free = !m_ice_valid_reg || m_ice_ready;
  wire ece_free = !m_ece_valid_reg || m_ece_ready;

  // Internal m_ice and m_ece users
  reg internal_ice;
  reg [CENT_W-1:0] internal_ice_entry;
  reg internal_ece;
  reg [CENT_W-1:0] internal_ece_entry;

  // Timer job port
  wire arm_idle;
  reg [1:0] done_state_reg;

  wire [FLOW_W-1:0] item_flow = {src, item_class[CLASS_IW-1:0]};

  // While frozen, far_epoch_reg holds the latest freeze epoch, else the
  // current epoch of the relation toward the peer. A FREEZE with the
  // current epoch is a late copy. A DONE counts only when frozen and
  // carrying the latest freeze epoch.
  wire freeze_new = frozen_reg[src] || (item_rev != far_epoch_reg[src]);
  wire done_accept = frozen_reg[src] && (item_rev == far_epoch_reg[src])
                   && (item_opcode == `GSF_OP_DONE);
  wire item_owner_idle = (owner_state_reg[src] == RS_IDLE);
  wire item_owner_waiting = (owner_state_reg[src] == RS_FREEZE)
                          || (owner_state_reg[src] == RS_DRAIN);

  wire item_to_ice;
  wire item_to_ece;
  wire item_stale;
  wire item_arm;
  wire [CENT_W-1:0] item_entry;
  wire ece_for_items = ece_free && !internal_ece;
  // The DONE sequence owns the timer port while it runs
  wire arm_for_items = arm_idle && (done_state_reg == DS_IDLE);

  gsf_peer_route u_route (
      .item_header  (item_header),
      .item_opcode  (item_opcode),
      .item_src     (item_src),
      .item_word    (item_word),
      .fwd_epoch    (item_fwd_epoch_reg),
      .rev_epoch    (item_rev_epoch_reg),
      .cell_fwd_ok  (cell_fwd_ok_reg),
      .cell_rev_ok  (cell_rev_ok_reg),
      .cell_done_ok (cell_done_ok_reg),
      .state_arm_ok (!cell_marked_reg),
      .freeze_new   (freeze_new),
      .class_ok     (item_class_ok),
      .frozen       (frozen_reg[src]),
      .owner_idle   (item_owner_idle),
      .owner_waiting(item_owner_waiting),
      .ice_free     (ice_free && !internal_ice),
      .ece_free     (ece_for_items),
      .arm_free     (arm_for_items),
      .ready        (item_ready),
      .to_ice       (item_to_ice),
      .to_ece       (item_to_ece),
      .stale        (item_stale),
      .arm          (item_arm),
      .entry        (item_entry)
  );

  wire item_take = item_valid && item_ready;

  always @(posedge clk) begin
    if (item_take && item_header) begin
      item_fwd_epoch_reg <= item_fwd;
      item_rev_epoch_reg <= item_rev;
      cell_fwd_ok_reg <= (item_fwd == own_epoch_reg[src]);
      cell_rev_ok_reg <= (item_rev == far_epoch_reg[src]);
      cell_done_ok_reg <= done_accept;
      cell_reset_reg <= (own_epoch_reg[src] == {EW{1'b0}});
      cell_marked_reg <= reset_mark_reg[src];
    end
  end

  // ----------------------------------------------------------------------------
  // Outputs to the credit units
  // ----------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      m_ice_valid_reg <= 1'b0;
      m_ece_valid_reg <= 1'b0;
    end else begin
      if (internal_ice || (item_take && item_to_ice)) begin
        m_ice_valid_reg <= 1'b1;
      end else if (m_ice_ready) begin
        m_ice_valid_reg <= 1'b0;
      end
      if (internal_ece || (item_take && item_to_ece)) begin
        m_ece_valid_reg <= 1'b1;
      end else if (m_ece_ready) begin
        m_ece_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (internal_ice) begin
      m_ice_reg <= internal_ice_entry;
    end else if (item_take && item_to_ice) begin
      m_ice_reg <= item_entry;
    end
    if (internal_ece) begin
      m_ece_reg <= internal_ece_entry;
    end else if (item_take && item_to_ece) begin
      m_ece_reg <= item_entry;
    end
  end

  assign m_ice_valid = m_ice_valid_reg;
  assign m_ice       = m_ice_reg;
  assign m_ece_valid = m_ece_valid_reg;
  assign m_ece       = m_ece_reg;

  // ----------------------------------------------------------------------------
  // Loss timer jobs and next-expected queries
  // ----------------------------------------------------------------------------
  reg               done_query;
  reg  [FLOW_W-1:0] done_query_flow;
  wire              done_answer;
  wire              job_load = item_take && item_arm;

  gsf_peer_arm #(
      .FLOW_W(FLOW_W)
  ) u_arm (
      .clk          (clk),
      .rst_n        (rst_n),
      .job_load     (job_load),
      .job_flow     (item_flow),
      .job_seq      (item_seq),
      .job_direct   (item_type == `GSF_ET_STATE),
      .query_load   (done_query),
      .query_flow   (done_query_flow),
      .idle         (arm_idle),
      .query_answer (done_answer),
      .nxt_req_valid(nxt_req_valid),
      .nxt_req_ready(nxt_req_ready),
      .nxt_req_flow (nxt_req_flow),
      .nxt_rsp_valid(nxt_rsp_valid),
      .nxt_rsp_seq  (nxt_rsp_seq),
      .nxt_rsp_idle (nxt_rsp_idle),
      .arm_valid    (arm_valid),
      .arm_ready    (arm_ready),
      .arm_flow     (arm_flow),
      .arm_seq      (arm_seq)
  );

  // ----------------------------------------------------------------------------
  // Relation owner: FREEZE, drain, DONE
  // ----------------------------------------------------------------------------
  // Lowest peer with a start or a FREEZE for the egress scheduler pending
  reg [PEER_W-1:0] start_peer;
  reg              start_any;
  reg [PEER_W-1:0] freeze_peer;
  reg              freeze_any;
  reg [PEER_W-1:0] done_pick;
  reg              done_pick_any;
  reg [PEER_W-1:0] refreeze_peer;
  reg              refreeze_any;

  always @(*) begin
    start_peer    = {PEER_W{1'b0}};
    start_any     = 1'b0;
    freeze_peer   = {PEER_W{1'b0}};
    freeze_any    = 1'b0;
    done_pick     = {PEER_W{1'b0}};
    done_pick_any = 1'b0;
    refreeze_peer = {PEER_W{1'b0}};
    refreeze_any  = 1'b0;
    for (p_pick = NODES - 1; p_pick >= 0; p_pick = p_pick - 1) begin
      if (start_due_reg[p_pick] && (owner_state_reg[p_pick] == RS_IDLE)) begin
        start_peer = p_pick[PEER_W-1:0];
        start_any  = 1'b1;
      end
      if (freeze_ece_due_reg[p_pick]) begin
        freeze_peer = p_pick[PEER_W-1:0];
        freeze_any  = 1'b1;
      end
      if ((owner_state_reg[p_pick] == RS_DONE) || redone_due_reg[p_pick]) begin
        done_pick     = p_pick[PEER_W-1:0];
        done_pick_any = 1'b1;
      end
      if (refreeze_due_reg[p_pick]) begin
        refreeze_peer = p_pick[PEER_W-1:0];
        refreeze_any  = 1'b1;
      end
    end
  end

  wire start_go = start_any;

  // DONE sequence, one peer and one class at a time
  reg [PEER_W-1:0] done_peer_reg;
  reg [CLASS_IW-1:0] done_class_reg;
  reg done_idle_reg;
  reg done_resend_reg;
  reg [`GSF_FSEQ_W-1:0] done_seq_reg[0:CLASSES-1];
  wire done_entry_take;
  wire done_last = (done_class_reg == LAST_CLASS[CLASS_IW-1:0]);
  wire [`GSF_FSEQ_W-1:0] done_seq = done_seq_reg[done_class_reg];

  // Every class of the source must be idle at the resequencer (no cell
  // present, no timer) before DONE goes out. Otherwise the drain waits
  // one more timer period and the classes are asked again.
  wire done_all_idle = done_idle_reg && nxt_rsp_idle;
  wire done_abort = (done_state_reg == DS_QUERY) && done_answer && done_last && !done_all_idle
                  && !done_resend_reg;

  // A frozen source repeats its STATE answer every timer period: the
  // FREEZE goes to the credit table again, which answers it again
  always @(*) begin
    internal_ice = refreeze_any && ice_free && !(item_valid && item_to_ice);
    internal_ice_entry = make_ce(
      `GSF_ET_FREEZE,
      far_epoch_reg[refreeze_peer],
      {`GSF_FSEQ_W{1'b0}},
      {`GSF_COUNT_W{1'b0}},
      {`GSF_CLASS_W{1'b0}},
      {
        {(`GSF_NODE_W - PEER_W) {1'b0}}, refreeze_peer
      }
    );
  end

  wire refreeze_sent = internal_ice;

  always @(*) begin
    done_query         = (done_state_reg == DS_QUERY) && arm_idle;
    done_query_flow    = {done_peer_reg, done_class_reg};
    internal_ece       = 1'b0;
    internal_ece_entry = {CENT_W{1'b0}};
    if ((done_state_reg == DS_ECE) && ece_free) begin
      internal_ece = 1'b1;
      internal_ece_entry = make_ce(
        `GSF_ET_DONE,
        own_epoch_reg[done_peer_reg],
        done_seq,
        {`GSF_COUNT_W{1'b0}},
        {
          {(`GSF_CLASS_W - CLASS_IW) {1'b0}}, done_class_reg
        },
        {
          {(`GSF_NODE_W - PEER_W) {1'b0}}, done_peer_reg
        }
      );
    end else if ((done_state_reg != DS_ECE) && freeze_any && ece_free
                 && !(item_valid && item_to_ece)) begin
      internal_ece = 1'b1;
      internal_ece_entry = make_ce(
        `GSF_ET_FREEZE,
        own_epoch_reg[freeze_peer],
        {`GSF_FSEQ_W{1'b0}},
        {`GSF_COUNT_W{1'b0}},
        {`GSF_CLASS_W{1'b0}},
        {
          {(`GSF_NODE_W - PEER_W) {1'b0}}, freeze_peer
        }
      );
    end
  end

  wire freeze_ece_sent = internal_ece && (done_state_reg != DS_ECE);

  always @(posedge clk) begin
    if (!rst_n) begin
      done_state_reg  <= DS_IDLE;
      done_peer_reg   <= {PEER_W{1'b0}};
      done_class_reg  <= {CLASS_IW{1'b0}};
      done_idle_reg   <= 1'b0;
      done_resend_reg <= 1'b0;
    end else begin
      case (done_state_reg)
        DS_IDLE: begin
          if (done_pick_any) begin
            done_state_reg  <= DS_QUERY;
            done_peer_reg   <= done_pick;
            done_class_reg  <= {CLASS_IW{1'b0}};
            done_idle_reg   <= 1'b1;
            done_resend_reg <= (owner_state_reg[done_pick] != RS_DONE);
          end
        end
        DS_QUERY: begin
          if (done_answer) begin
            done_idle_reg  <= done_all_idle;
            done_class_reg <= done_class_reg + 1'b1;
            if (done_last) begin
              done_class_reg <= {CLASS_IW{1'b0}};
              if (done_resend_reg) begin
                done_state_reg <= DS_ENTRY;
              end else begin
                done_state_reg <= done_all_idle ? DS_ECE : DS_IDLE;
              end
            end
          end
        end
        DS_ECE: begin
          if (internal_ece) begin
            done_state_reg <= DS_ENTRY;
          end
        end
        DS_ENTRY: begin
          if (done_entry_take) begin
            if (done_last) begin
              done_state_reg <= DS_IDLE;
            end else begin
              done_state_reg <= done_resend_reg ? DS_ENTRY : DS_ECE;
              done_class_reg <= done_class_reg + 1'b1;
            end
          end
        end
        default: done_state_reg <= DS_IDLE;
      endcase
    end
  end

  wire done_finish = (done_state_reg == DS_ENTRY) && done_entry_take && done_last;

  always @(posedge clk) begin
    if ((done_state_reg == DS_QUERY) && done_answer) begin
      done_seq_reg[done_class_reg] <= nxt_rsp_seq;
    end
  end

  // ----------------------------------------------------------------------------
  // Entries into the batches
  // ----------------------------------------------------------------------------
  reg [PEER_W-1:0] ack_peer;
  reg ack_any;

  always @(*) begin
    ack_peer = {PEER_W{1'b0}};
    ack_any  = 1'b0;
    for (p_ack = NODES - 1; p_ack >= 0; p_ack = p_ack - 1) begin
      if (ack_due_reg[p_ack]) begin
        ack_peer = p_ack[PEER_W-1:0];
        ack_any  = 1'b1;
      end
    end
  end

  wire [`GSF_NODE_W-1:0] ice_peer = s_ice[`GSF_CE_PEER];
  wire [`GSF_NODE_W-1:0] ece_peer = s_ece[`GSF_CE_PEER];
  wire [2:0] ice_type = s_ice[`GSF_CE_TYPE];
  wire [2:0] ece_type = s_ece[`GSF_CE_TYPE];
  wire ice_keep = ({1'b0, ice_peer} < NODE_LIMIT) && cfg_peer_present[ice_peer[PEER_W-1:0]]
                && ((ice_type == `GSF_ET_REQUEST) || (ice_type == `GSF_ET_RETURN)
                    || (ice_type == `GSF_ET_STATE));
  wire ece_keep = ({1'b0, ece_peer} < NODE_LIMIT) && cfg_peer_present[ece_peer[PEER_W-1:0]]
                && (ece_type == `GSF_ET_GRANT);

  reg turn_reg;
  reg ent_valid;
  reg [`GSF_NODE_W-1:0] ent_peer;
  reg [31:0] ent_word;
  reg sel_done;
  reg sel_ack;
  reg sel_ice;
  reg sel_ece;
  wire ent_ready;

  always @(*) begin
    sel_done  = (done_state_reg == DS_ENTRY);
    sel_ack   = !sel_done && ack_any;
    sel_ice   = !sel_done && !sel_ack && s_ice_valid && (!s_ece_valid || !turn_reg);
    sel_ece   = !sel_done && !sel_ack && !sel_ice && s_ece_valid;
    ent_valid = 1'b0;
    ent_peer  = {`GSF_NODE_W{1'b0}};
    ent_word  = 32'd0;
    if (sel_done) begin
      ent_valid = 1'b1;
      ent_peer = {{(`GSF_NODE_W - PEER_W) {1'b0}}, done_peer_reg};
      ent_word = {
        `GSF_ET_DONE,
        {{(`GSF_CLASS_W - CLASS_IW) {1'b0}}, done_class_reg},
        {`GSF_COUNT_W{1'b0}},
        done_seq
      };
    end else if (sel_ack) begin
      ent_valid = 1'b1;
      ent_peer = {{(`GSF_NODE_W - PEER_W) {1'b0}}, ack_peer};
      ent_word = {
        `GSF_ET_MASK_ACK, {`GSF_CLASS_W{1'b0}}, {(26 - MW) {1'b0}}, peer_mask_reg[ack_peer]
      };
    end else if (sel_ice) begin
      ent_valid = ice_keep;
      ent_peer  = ice_peer;
      ent_word  = entry_word(s_ice);
    end else if (sel_ece) begin
      ent_valid = ece_keep;
      ent_peer  = ece_peer;
      ent_word  = entry_word(s_ece);
    end
  end

  wire ent_take = ent_valid && ent_ready;

  assign done_entry_take = sel_done && ent_ready;
  assign s_ice_ready     = sel_ice && (!ice_keep || ent_ready);
  assign s_ece_ready     = sel_ece && (!ece_keep || ent_ready);

  always @(posedge clk) begin
    if (!rst_n) begin
      turn_reg <= 1'b0;
    end else if ((s_ice_valid && s_ice_ready) || (s_ece_valid && s_ece_ready)) begin
      turn_reg <= s_ice_valid && s_ice_ready;
    end
  end

  // ----------------------------------------------------------------------------
  // Cell composition
  // ----------------------------------------------------------------------------
  wire tx_start;
  wire [PEER_W-1:0] tx_peer;
  reg [2:0] tx_opcode;
  wire [NODES-1:0] force_cell = advert_due_reg | freeze_cell_due_reg | done_cell_due_reg
                              | ask_due_reg | state_due_reg;
  wire tx_ecc_corr;
  wire tx_ecc_uncorr;

  // One opcode per cell. DONE goes first because its entries count only
  // in a DONE cell. STATE entries count in any cell, and a waiting opcode
  // goes out with the next cell.
  always @(*) begin
    if (done_cell_due_reg[tx_peer]) begin
      tx_opcode = `GSF_OP_DONE;
    end else if (freeze_cell_due_reg[tx_peer]) begin
      tx_opcode = `GSF_OP_FREEZE;
    end else if (ask_due_reg[tx_peer]) begin
      tx_opcode = `GSF_OP_RESYNC_REQ;
    end else if (state_due_reg[tx_peer]) begin
      tx_opcode = `GSF_OP_STATE;
    end else if (advert_due_reg[tx_peer]) begin
      tx_opcode = `GSF_OP_MASK;
    end else begin
      tx_opcode = `GSF_OP_NONE;
    end
  end

  gsf_peer_tx #(
      .NODES(NODES)
  ) u_tx (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg_enable  (cfg_enable),
      .cfg_ctrl_gap(cfg_ctrl_gap),
      .ent_valid   (ent_valid),
      .ent_ready   (ent_ready),
      .ent_peer    (ent_peer),
      .ent_word    (ent_word),
      .force_cell  (force_cell),
      .peer_present(cfg_peer_present),
      .start       (tx_start),
      .start_peer  (tx_peer),
      .start_opcode(tx_opcode),
      .start_word0 ({16'd0, own_epoch_reg[tx_peer], far_epoch_reg[tx_peer]}),
      .start_mask  (local_mask),
      .cpool_valid (cpool_valid),
      .cpool_slot  (cpool_slot),
      .cpool_pop   (cpool_pop),
      .buf_wr_valid(buf_wr_valid),
      .buf_wr_ready(buf_wr_ready),
      .buf_wr_slot (buf_wr_slot),
      .buf_wr_half (buf_wr_half),
      .buf_wr_data (buf_wr_data),
      .m_cell_valid(m_cell_valid),
      .m_cell_ready(m_cell_ready),
      .m_cell_desc (m_cell_desc),
      .ecc_corr    (tx_ecc_corr),
      .ecc_uncorr  (tx_ecc_uncorr)
  );

  assign ev_ctrl_tx = m_cell_valid && m_cell_ready;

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
      .item_src        (item_src),
      .item_opcode     (item_opcode),
      .item_mask       (item_mask),
      .item_word       (item_word),
      .ev_ctrl_rx      (ev_ctrl_rx),
      .ev_ctrl_drop    (ev_ctrl_drop)
  );

  // ----------------------------------------------------------------------------
  // Per-peer state update
  // ----------------------------------------------------------------------------
  wire mask_changed = (local_mask != last_mask_reg);
  wire header_take = item_take && item_header;
  wire state_take = item_take && !item_header && (item_type == `GSF_ET_STATE) && item_to_ece;
  wire ack_take = item_take && !item_header && (item_type == `GSF_ET_MASK_ACK);
  wire [EW-1:0] reported_epoch = item_word[`GSF_ENT_EPOCH];
  wire entry_take = item_take && !item_header;
  wire credit_entry = (item_type == `GSF_ET_REQUEST) || (item_type == `GSF_ET_RETURN);
  wire redone_take = header_take && (item_opcode == `GSF_OP_STATE) && item_owner_idle
                   && (item_fwd == own_epoch_reg[src]) && (own_epoch_reg[src] != {EW{1'b0}});
  wire wrong_forward = entry_take && credit_entry && !cell_fwd_ok_reg && item_owner_idle;
  wire wrong_reverse = entry_take && (item_type == `GSF_ET_GRANT) && !cell_rev_ok_reg
                     && !frozen_reg[src];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (p_seq = 0; p_seq < NODES; p_seq = p_seq + 1) begin
        own_epoch_reg[p_seq]   <= {EW{1'b0}};
        far_epoch_reg[p_seq]   <= {EW{1'b0}};
        peer_mask_reg[p_seq]   <= ALL_PLANES;
        acked_mask_reg[p_seq]  <= {MW{1'b0}};
        owner_state_reg[p_seq] <= RS_IDLE;
        drain_ticks_reg[p_seq] <= 2'd0;
      end
      ack_due_reg         <= {NODES{1'b0}};
      advert_due_reg      <= {NODES{1'b0}};
      freeze_cell_due_reg <= {NODES{1'b0}};
      freeze_ece_due_reg  <= {NODES{1'b0}};
      done_cell_due_reg   <= {NODES{1'b0}};
      state_due_reg       <= {NODES{1'b0}};
      ask_due_reg         <= {NODES{1'b0}};
      start_due_reg       <= {NODES{1'b0}};
      frozen_reg          <= {NODES{1'b0}};
      reset_mark_reg      <= {NODES{1'b1}};
      asking_reg          <= {NODES{1'b0}};
      refreeze_due_reg    <= {NODES{1'b0}};
      redone_due_reg      <= {NODES{1'b0}};
      last_mask_reg       <= {MW{1'b0}};
    end else begin
      // Mask advertisement
      last_mask_reg <= local_mask;
      if (mask_changed) begin
        advert_due_reg <= cfg_peer_present;
      end
      for (p_seq = 0; p_seq < NODES; p_seq = p_seq + 1) begin
        if (tick && cfg_peer_present[p_seq] && (acked_mask_reg[p_seq] != local_mask)) begin
          advert_due_reg[p_seq] <= 1'b1;
        end
      end

      // Resync requests
      if (resync_all) begin
        start_due_reg <= start_due_reg | cfg_peer_present;
        ask_due_reg   <= ask_due_reg | cfg_peer_present;
        asking_reg    <= asking_reg | cfg_peer_present;
      end
      if (refreeze_sent) begin
        refreeze_due_reg[refreeze_peer] <= 1'b0;
      end

      // Owner start, one peer per cycle
      if (start_go) begin
        start_due_reg[start_peer] <= 1'b0;
        own_epoch_reg[start_peer]       <= (own_epoch_reg[start_peer] == {EW{1'b0}}) ?
            {EW{1'b0}} : next_epoch(
            own_epoch_reg[start_peer]
        );
        owner_state_reg[start_peer] <= RS_FREEZE;
        freeze_cell_due_reg[start_peer] <= 1'b1;
        freeze_ece_due_reg[start_peer] <= 1'b1;
      end
      if (freeze_ece_sent) begin
        freeze_ece_due_reg[freeze_peer] <= 1'b0;
      end

      // Timer period actions
      for (p_seq = 0; p_seq < NODES; p_seq = p_seq + 1) begin
        if (tick && frozen_reg[p_seq]) begin
          refreeze_due_reg[p_seq] <= 1'b1;
        end
        if (tick && asking_reg[p_seq] && !frozen_reg[p_seq] && cfg_peer_present[p_seq]) begin
          ask_due_reg[p_seq] <= 1'b1;
        end
        if (tick && (owner_state_reg[p_seq] == RS_FREEZE)) begin
          freeze_cell_due_reg[p_seq] <= 1'b1;
        end
        if (tick && (owner_state_reg[p_seq] == RS_DRAIN)) begin
          if (drain_ticks_reg[p_seq] == DRAIN_TICKS - 2'd1) begin
            owner_state_reg[p_seq] <= RS_DONE;
          end
          drain_ticks_reg[p_seq] <= drain_ticks_reg[p_seq] + 2'd1;
        end
      end
      // The reset mark of a relation clears with its first DONE. Until then
      // the owner arms no loss timer.
      if (done_finish && !done_resend_reg) begin
        reset_mark_reg[done_peer_reg] <= 1'b0;
      end
      if (done_finish) begin
        owner_state_reg[done_peer_reg]   <= RS_IDLE;
        done_cell_due_reg[done_peer_reg] <= 1'b1;
      end
      if (done_abort) begin
        owner_state_reg[done_peer_reg] <= RS_DRAIN;
        drain_ticks_reg[done_peer_reg] <= DRAIN_TICKS - 2'd1;
      end

      // Cell started toward a peer
      if (tx_start) begin
        state_due_reg[tx_peer] <= 1'b0;
        if (tx_opcode == `GSF_OP_MASK) begin
          advert_due_reg[tx_peer] <= 1'b0;
        end
        if (tx_opcode == `GSF_OP_FREEZE) begin
          freeze_cell_due_reg[tx_peer] <= 1'b0;
        end
        if (tx_opcode == `GSF_OP_RESYNC_REQ) begin
          ask_due_reg[tx_peer] <= 1'b0;
        end
        if (tx_opcode == `GSF_OP_DONE) begin
          done_cell_due_reg[tx_peer] <= 1'b0;
        end
      end
      if (sel_ack && ent_ready) begin
        ack_due_reg[ack_peer] <= 1'b0;
      end
      // The STATE cell leaves once the answer for the last class is in
      if (sel_ice && ent_take && (ice_type == `GSF_ET_STATE)
          && (s_ice[`GSF_CE_CLASS] == LAST_CLASS[`GSF_CLASS_W-1:0])) begin
        state_due_reg[ice_peer[PEER_W-1:0]] <= 1'b1;
      end

      // Received cells
      if (header_take) begin
        peer_mask_reg[src] <= item_mask;
        if (item_opcode == `GSF_OP_MASK) begin
          ack_due_reg[src] <= 1'b1;
        end
        if ((item_opcode == `GSF_OP_FREEZE) && freeze_new) begin
          far_epoch_reg[src] <= item_rev;
          frozen_reg[src]    <= 1'b1;
          asking_reg[src]    <= 1'b0;
        end
        if (done_accept) begin
          frozen_reg[src] <= 1'b0;
        end
        if ((item_opcode == `GSF_OP_RESYNC_REQ) && (owner_state_reg[src] == RS_IDLE)) begin
          start_due_reg[src] <= 1'b1;
        end
      end
      if (ack_take) begin
        acked_mask_reg[src] <= item_word[`GSF_ENT_MASK];
      end
      // A reset owner takes one past the epoch the source reported and
      // freezes again with it. Otherwise the drain starts.
      if (state_take) begin
        if (cell_reset_reg) begin
          own_epoch_reg[src] <= item_word[`GSF_ENT_VALID_BIT] ? next_epoch(reported_epoch) : 8'd1;
          freeze_cell_due_reg[src] <= 1'b1;
        end else if (owner_state_reg[src] == RS_FREEZE) begin
          owner_state_reg[src] <= RS_DRAIN;
          drain_ticks_reg[src] <= 2'd0;
        end
      end
      if ((done_state_reg == DS_IDLE) && done_pick_any) begin
        redone_due_reg[done_pick] <= 1'b0;
      end
      if (redone_take) begin
        redone_due_reg[src] <= 1'b1;
      end

      // A wrong epoch on a request or return starts a resync as owner, and
      // a wrong epoch on a grant asks the owner for one
      if (wrong_forward) begin
        start_due_reg[src] <= 1'b1;
      end
      if (wrong_reverse) begin
        ask_due_reg[src] <= 1'b1;
        asking_reg[src]  <= 1'b1;
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Status
  // ----------------------------------------------------------------------------
  reg all_acked;
  genvar g;

  always @(*) begin
    all_acked = 1'b1;
    for (p_acked = 0; p_acked < NODES; p_acked = p_acked + 1) begin
      if (cfg_peer_present[p_acked] && (acked_mask_reg[p_acked] != local_mask)) begin
        all_acked = 1'b0;
      end
    end
  end

  generate
    for (g = 0; g < NODES; g = g + 1) begin : gen_status
      assign peer_mask[g*MW+:MW] = peer_mask_reg[g];
      assign peer_resync[g]      = (owner_state_reg[g] != RS_IDLE) || frozen_reg[g];
    end
  endgenerate

  assign mask_acked     = all_acked && !mask_changed;
  assign ev_stale_epoch = item_take && item_stale;
  assign ev_resync      = start_go;

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, cfg_node_id, tx_ecc_corr, tx_ecc_uncorr, item_owner_idle};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
