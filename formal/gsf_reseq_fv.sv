// ============================================================================
// gsf_reseq_fv.sv
// Resequencer proof harness with slot shadow
// ============================================================================
`include "gsf_defs.vh"

module gsf_reseq_fv #(
    parameter NODES   = 4,
    parameter CLASSES = 2,
    parameter LINKS   = 2,
    parameter SLOTS   = 16,
    parameter LOSS_TIMEOUT = 2,
    parameter TRAFFIC = {(NODES * CLASSES) {1'b1}},
    parameter NEAR    = 0,
    parameter CLEAR   = 0,
    parameter PRELUDE = 0,
    parameter START   = 2045,
    parameter FLOW_W  = $clog2(NODES * CLASSES),
    parameter SLOTS_W = $clog2(SLOTS)
) (
    input wire clk,
    input wire rst_n,

    // Free choices of the environment
    input wire [             LINKS-1:0] env_valid,
    input wire [     LINKS*SLOTS_W-1:0] env_slot,
    input wire [ LINKS*`GSF_NODE_W-1:0] env_src,
    input wire [LINKS*`GSF_CLASS_W-1:0] env_class,
    input wire [           LINKS*2-1:0] env_kind,
    input wire [ LINKS*`GSF_FSEQ_W-1:0] env_offset,
    input wire [  LINKS*`GSF_POS_W-1:0] env_pos,
    input wire [ LINKS*`GSF_BCNT_W-1:0] env_bcnt,
    input wire                          env_rel_ready,
    input wire                          env_free_ready,
    input wire                          env_arm_valid,
    input wire [            FLOW_W-1:0] env_arm_flow,
    input wire                          env_arm_stale,
    input wire [       `GSF_FSEQ_W-1:0] env_arm_offset,
    input wire                          env_nxt_valid,
    input wire [            FLOW_W-1:0] env_nxt_flow,
    input wire                          env_seta_valid,
    input wire [            FLOW_W-1:0] env_seta_flow,
    input wire [       `GSF_FSEQ_W-1:0] env_seta_seq,
    input wire                          env_scrub,
    input wire [                  15:0] env_loss_timeout
);

  // ----------------------------------------------------------------------------
  // Sizes
  // ----------------------------------------------------------------------------
  localparam FLOWS = NODES * CLASSES;
  localparam NODE_IW = $clog2(NODES);
  localparam CLASS_IW = $clog2(CLASSES);
  localparam INFO_W = `GSF_POS_W + `GSF_BCNT_W;
  localparam SEQ_W = `GSF_FSEQ_W;
  localparam SW = `GSF_SLOT_W;
  localparam EDW = `GSF_EDESC_W;
  localparam RDW = `GSF_RDESC_W;

  localparam [SEQ_W-1:0] WINDOW = `GSF_WINDOW;
  localparam [SEQ_W-1:0] SEQ_HALF = 1 << (SEQ_W - 1);

  // Offset kinds from the oldest sequence still in the window
  localparam [1:0] KIND_GRANTED = 2'd0;
  localparam [1:0] KIND_STALE = 2'd1;
  localparam [1:0] KIND_BEYOND = 2'd2;

  // Slot owner states
  localparam [1:0] SLOT_FREE = 2'd0;
  localparam [1:0] SLOT_SENT = 2'd1;
  localparam [1:0] SLOT_HELD = 2'd2;
  localparam [1:0] SLOT_DROPPED = 2'd3;

  // Prelude steps
  localparam [1:0] PRE_SETA = 2'd0;
  localparam [1:0] PRE_FIRST = 2'd1;
  localparam [1:0] PRE_SECOND = 2'd2;
  localparam [1:0] PRE_WAIT = 2'd3;

  // ----------------------------------------------------------------------------
  // Inputs seen by the harness
  // ----------------------------------------------------------------------------
  // For the first PRELUDE cycles a fixed script replaces the free inputs.
  // It starts flow 0 at START and offers the cells START + 2 and START + 3
  // on link 0, so that they are held behind a gap with a loss timer armed.
  // The warm tasks simulate the prelude from reset and start the proof from
  // the state it leaves.
  reg  [                   7:0] prelude_count_reg;
  reg  [                   1:0] prelude_reg;
  wire                          scripted = (prelude_count_reg != PRELUDE);
  wire                          script_cell = (prelude_reg == PRE_FIRST) ||
                                              (prelude_reg == PRE_SECOND);
  wire [             SEQ_W-1:0] script_offset = (prelude_reg == PRE_FIRST) ? 11'd2 : 11'd3;
  wire [           SLOTS_W-1:0] script_slot = (prelude_reg == PRE_FIRST) ? 0 : 1;

  wire [             LINKS-1:0] drive_valid = scripted ? {{(LINKS - 1) {1'b0}}, script_cell} :
                                                        env_valid;
  wire [     LINKS*SLOTS_W-1:0] drive_slot = scripted ?
                                             {{((LINKS - 1) * SLOTS_W) {1'b0}}, script_slot} :
                                             env_slot;
  wire [ LINKS*`GSF_NODE_W-1:0] drive_src = scripted ? {(LINKS * `GSF_NODE_W) {1'b0}} : env_src;
  wire [LINKS*`GSF_CLASS_W-1:0] drive_class = scripted ? {(LINKS * `GSF_CLASS_W) {1'b0}} :
                                                        env_class;
  wire [           LINKS*2-1:0] drive_kind = scripted ? {(LINKS * 2) {1'b0}} : env_kind;
  wire [ LINKS*`GSF_FSEQ_W-1:0] drive_offset = scripted ?
                                               {{((LINKS - 1) * SEQ_W) {1'b0}}, script_offset} :
                                               env_offset;
  wire [  LINKS*`GSF_POS_W-1:0] drive_pos = scripted ? {(LINKS * `GSF_POS_W) {1'b1}} : env_pos;
  wire [ LINKS*`GSF_BCNT_W-1:0] drive_bcnt = scripted ? {(LINKS * `GSF_BCNT_W) {1'b1}} : env_bcnt;
  wire                          drive_rel_ready = scripted || env_rel_ready;
  wire                          drive_free_ready = scripted || env_free_ready;
  wire                          drive_arm_valid = !scripted && env_arm_valid;
  wire [            FLOW_W-1:0] drive_arm_flow = env_arm_flow;
  wire                          drive_arm_stale = env_arm_stale;
  wire [       `GSF_FSEQ_W-1:0] drive_arm_offset = env_arm_offset;
  wire                          drive_nxt_valid = !scripted && env_nxt_valid;
  wire [            FLOW_W-1:0] drive_nxt_flow = env_nxt_flow;
  wire                          drive_seta_valid = scripted ? (prelude_reg == PRE_SETA) :
                                                             env_seta_valid;
  wire [            FLOW_W-1:0] drive_seta_flow = scripted ? {FLOW_W{1'b0}} : env_seta_flow;
  wire [       `GSF_FSEQ_W-1:0] drive_seta_seq = scripted ? START[SEQ_W-1:0] : env_seta_seq;
  wire                          drive_scrub = !scripted && env_scrub;
  wire [                  15:0] drive_loss_timeout = scripted ? LOSS_TIMEOUT[15:0] :
                                                               env_loss_timeout;

  // ----------------------------------------------------------------------------
  // Device under test
  // ----------------------------------------------------------------------------
  wire                 init_done;
  wire [    LINKS-1:0] s_data_valid;
  wire [    LINKS-1:0] s_data_ready;
  wire [LINKS*EDW-1:0] s_data_desc;
  wire                 m_rel_valid;
  wire [      RDW-1:0] m_rel_desc;
  wire                 free_valid;
  wire [       SW-1:0] free_slot;
  wire                 acct_valid;
  wire [   FLOW_W-1:0] acct_flow;
  wire                 acct_lost;
  wire                 leave_valid;
  wire [   FLOW_W-1:0] leave_flow;
  wire                 arm_valid;
  wire                 arm_ready;
  wire [    SEQ_W-1:0] arm_seq;
  wire                 nxt_req_ready;
  wire                 nxt_rsp_valid;
  wire [    SEQ_W-1:0] nxt_rsp_seq;
  wire                 nxt_rsp_idle;
  wire                 seta_valid;
  wire                 seta_ready;
  wire                 ev_duplicate;
  wire                 ev_stale;
  wire                 ev_beyond;
  wire                 ev_lost;
  wire                 ecc_corr;
  wire                 ecc_uncorr;
  wire                 ecc_repair;

  // The window banks are left unwritten at initialization, so that the
  // RAM read check catches a release of an entry no arrival wrote. The
  // clear task alone sets CLEAR.
  gsf_reseq #(
      .NODES       (NODES),
      .CLASSES     (CLASSES),
      .LINKS       (LINKS),
      .WINDOW_CLEAR(CLEAR)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .init_done       (init_done),
      .scrub_en        (drive_scrub),
      .cfg_loss_timeout(drive_loss_timeout),
      .s_data_valid    (s_data_valid),
      .s_data_ready    (s_data_ready),
      .s_data_desc     (s_data_desc),
      .m_rel_valid     (m_rel_valid),
      .m_rel_ready     (drive_rel_ready),
      .m_rel_desc      (m_rel_desc),
      .free_valid      (free_valid),
      .free_ready      (drive_free_ready),
      .free_slot       (free_slot),
      .acct_valid      (acct_valid),
      .acct_flow       (acct_flow),
      .acct_lost       (acct_lost),
      .leave_valid     (leave_valid),
      .leave_flow      (leave_flow),
      .leave_ready     (1'b1),
      .arm_valid       (arm_valid),
      .arm_ready       (arm_ready),
      .arm_flow        (drive_arm_flow),
      .arm_seq         (arm_seq),
      .nxt_req_valid   (drive_nxt_valid),
      .nxt_req_ready   (nxt_req_ready),
      .nxt_req_flow    (drive_nxt_flow),
      .nxt_rsp_valid   (nxt_rsp_valid),
      .nxt_rsp_seq     (nxt_rsp_seq),
      .nxt_rsp_idle    (nxt_rsp_idle),
      .seta_valid      (seta_valid),
      .seta_ready      (seta_ready),
      .seta_flow       (drive_seta_flow),
      .seta_seq        (drive_seta_seq),
      .ev_duplicate    (ev_duplicate),
      .ev_stale        (ev_stale),
      .ev_beyond       (ev_beyond),
      .ev_lost         (ev_lost),
      .ecc_corr        (ecc_corr),
      .ecc_uncorr      (ecc_uncorr),
      .ecc_repair      (ecc_repair)
  );

  // ----------------------------------------------------------------------------
  // Shadow state
  // ----------------------------------------------------------------------------
  reg     [          1:0] slot_state_reg  [0:SLOTS-1];
  reg     [   FLOW_W-1:0] slot_flow_reg   [0:SLOTS-1];
  reg     [    SEQ_W-1:0] slot_seq_reg    [0:SLOTS-1];
  reg     [   INFO_W-1:0] slot_info_reg   [0:SLOTS-1];
  reg                     slot_foreign_reg[0:SLOTS-1];
  reg     [          1:0] slot_kind_reg   [0:SLOTS-1];

  // Sequences that left the window (leave) and that were output (release)
  reg     [    SEQ_W-1:0] left_seq_reg    [0:FLOWS-1];
  reg     [    SEQ_W-1:0] out_seq_reg     [0:FLOWS-1];

  // Flows that have seen traffic, and flows whose start was moved
  reg     [    FLOWS-1:0] touched_reg;
  reg     [    FLOWS-1:0] moved_reg;

  // ----------------------------------------------------------------------------
  // Data cells offered by the links
  // ----------------------------------------------------------------------------
  // A cell takes a free slot of the shadow pool. Its sequence is placed
  // relative to the oldest sequence of its flow not yet out of the window:
  // granted cells within 64 (the span rule), stale cells far behind and
  // beyond-window cells between 512 and 1,023 ahead.
  reg     [    LINKS-1:0] offer_valid;
  reg     [LINKS*EDW-1:0] offer_desc;
  reg     [  SLOTS_W-1:0] offer_slot      [0:LINKS-1];
  reg     [   FLOW_W-1:0] offer_flow      [0:LINKS-1];
  reg     [    SEQ_W-1:0] offer_seq       [0:LINKS-1];
  reg     [   INFO_W-1:0] offer_info      [0:LINKS-1];
  reg                     offer_foreign   [0:LINKS-1];
  reg     [          1:0] offer_kind      [0:LINKS-1];

  // In the narrow environment a waiting cell keeps its sequence however far
  // the window start has moved, so it may be offered at any distance
  reg     [    LINKS-1:0] hold_data_reg = {LINKS{1'b0}};

  integer                 link;
  always @(*) begin
    offer_valid = {LINKS{1'b0}};
    offer_desc  = {(LINKS * EDW) {1'b0}};
    for (link = 0; link < LINKS; link = link + 1) begin : offer_loop
      reg [`GSF_NODE_W-1:0] src;
      reg [`GSF_CLASS_W-1:0] class_id;
      reg [SEQ_W-1:0] raw;
      reg [SEQ_W-1:0] distance;
      src = drive_src[link*`GSF_NODE_W+:`GSF_NODE_W];
      class_id = drive_class[link*`GSF_CLASS_W+:`GSF_CLASS_W];
      raw = drive_offset[link*SEQ_W+:SEQ_W];
      offer_slot[link] = drive_slot[link*SLOTS_W+:SLOTS_W];
      offer_flow[link] = {src[NODE_IW-1:0], class_id[CLASS_IW-1:0]};
      offer_kind[link] = NEAR ? KIND_GRANTED : drive_kind[link*2+:2];
      if (offer_kind[link] == KIND_STALE) begin
        distance = {2'b11, raw[SEQ_W-3:0]};
      end else if (offer_kind[link] == KIND_BEYOND) begin
        distance = {2'b01, raw[SEQ_W-3:0]};
      end else begin
        offer_kind[link] = KIND_GRANTED;
        distance = (NEAR && hold_data_reg[link]) ? raw :
                   NEAR ? {{(SEQ_W - 2) {1'b0}}, raw[1:0]} : {{(SEQ_W - 6) {1'b0}}, raw[5:0]};
      end
      offer_seq[link] = left_seq_reg[offer_flow[link]] + distance;
      offer_info[link] = {
        drive_bcnt[link*`GSF_BCNT_W+:`GSF_BCNT_W], drive_pos[link*`GSF_POS_W+:`GSF_POS_W]
      };
      offer_foreign[link] = ({1'b0, src} >= NODES) || ({1'b0, class_id} >= CLASSES);
      offer_valid[link] = drive_valid[link] && (slot_state_reg[offer_slot[link]] == SLOT_FREE) &&
                          ((offer_foreign[link] && !NEAR) || (!offer_foreign[link] && TRAFFIC[offer_flow[link]]));
      offer_desc[link*EDW+:EDW] = {
        offer_info[link], offer_seq[link], class_id, src, {(SW - SLOTS_W) {1'b0}}, offer_slot[link]
      };
    end
  end

  assign s_data_valid = offer_valid;
  assign s_data_desc  = offer_desc;

  // Loss timer arming: a source's next sequence is at most 64 ahead
  wire [SEQ_W-1:0] arm_distance = drive_arm_stale ? {2'b11, drive_arm_offset[SEQ_W-3:0]} :
                                  (drive_arm_offset[6] ? WINDOW : {{(SEQ_W - 6) {1'b0}}, drive_arm_offset[5:0]});
  assign arm_valid = drive_arm_valid && TRAFFIC[drive_arm_flow] && !NEAR;
  assign arm_seq   = left_seq_reg[drive_arm_flow] + arm_distance;

  // Start sequence of a flow: any value, set before the flow's first cell
  // or timer, so that flows can start just below the wrap point
  assign seta_valid = drive_seta_valid && !touched_reg[drive_seta_flow] && TRAFFIC[drive_seta_flow];
  wire seta_taken = seta_valid && seta_ready;
  wire arm_taken = arm_valid && arm_ready;

  // ----------------------------------------------------------------------------
  // Taken cell, followed to the write-back stage four cycles later
  // ----------------------------------------------------------------------------
  localparam STAGES = 4;

  reg               take_valid;
  reg [SLOTS_W-1:0] take_slot;
  reg [ FLOW_W-1:0] take_flow;
  reg [  SEQ_W-1:0] take_seq;
  reg [ INFO_W-1:0] take_info;
  reg               take_foreign;
  reg [        1:0] take_kind;

  always @(*) begin
    take_valid   = 1'b0;
    take_slot    = {SLOTS_W{1'b0}};
    take_flow    = {FLOW_W{1'b0}};
    take_seq     = {SEQ_W{1'b0}};
    take_info    = {INFO_W{1'b0}};
    take_foreign = 1'b0;
    take_kind    = KIND_GRANTED;
    for (link = 0; link < LINKS; link = link + 1) begin
      if (s_data_valid[link] && s_data_ready[link]) begin
        take_valid   = 1'b1;
        take_slot    = offer_slot[link];
        take_flow    = offer_flow[link];
        take_seq     = offer_seq[link];
        take_info    = offer_info[link];
        take_foreign = offer_foreign[link];
        take_kind    = offer_kind[link];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      prelude_count_reg <= 8'd0;
      prelude_reg       <= PRE_SETA;
    end else begin
      if (scripted) begin
        prelude_count_reg <= prelude_count_reg + 1'b1;
      end
      if (scripted &&
          (((prelude_reg == PRE_SETA) && seta_taken) || (script_cell && take_valid))) begin
        prelude_reg <= prelude_reg + 1'b1;
      end
    end
  end

  reg [        STAGES-1:0] stage_valid_reg;
  reg [STAGES*SLOTS_W-1:0] stage_slot_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_reg <= {STAGES{1'b0}};
      stage_slot_reg  <= {(STAGES * SLOTS_W) {1'b0}};
    end else begin
      stage_valid_reg <= {stage_valid_reg[STAGES-2:0], take_valid};
      stage_slot_reg  <= {stage_slot_reg[(STAGES-1)*SLOTS_W-1:0], take_slot};
    end
  end

  wire               landed_valid = stage_valid_reg[STAGES-1];
  wire [SLOTS_W-1:0] landed_slot = stage_slot_reg[(STAGES-1)*SLOTS_W+:SLOTS_W];

  // ----------------------------------------------------------------------------
  // Outcomes seen at the ports
  // ----------------------------------------------------------------------------
  wire                       accepted = acct_valid && !acct_lost;
  wire                       dropped = ev_duplicate || ev_stale || ev_beyond;
  wire                       released = m_rel_valid && drive_rel_ready;
  wire                       freed = free_valid && drive_free_ready;

  wire    [ `GSF_NODE_W-1:0] rel_src = m_rel_desc[`GSF_RD_SRC];
  wire    [`GSF_CLASS_W-1:0] rel_class = m_rel_desc[`GSF_RD_CLASS];
  wire    [          SW-1:0] rel_slot_field = m_rel_desc[`GSF_RD_SLOT];
  wire    [     SLOTS_W-1:0] rel_slot = rel_slot_field[SLOTS_W-1:0];
  wire    [      FLOW_W-1:0] rel_flow = {rel_src[NODE_IW-1:0], rel_class[CLASS_IW-1:0]};
  wire                       rel_lost = m_rel_desc[`GSF_RD_LOST];
  wire    [     SLOTS_W-1:0] free_index = free_slot[SLOTS_W-1:0];
  wire    [       SEQ_W-1:0] rel_expected = out_seq_reg[rel_flow];

  // ----------------------------------------------------------------------------
  // Shadow update
  // ----------------------------------------------------------------------------
  integer                    index;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (index = 0; index < SLOTS; index = index + 1) begin
        slot_state_reg[index] <= SLOT_FREE;
      end
      for (index = 0; index < FLOWS; index = index + 1) begin
        left_seq_reg[index] <= {SEQ_W{1'b0}};
        out_seq_reg[index]  <= {SEQ_W{1'b0}};
      end
      touched_reg <= {FLOWS{1'b0}};
      moved_reg   <= {FLOWS{1'b0}};
    end else begin
      if (take_valid && !take_foreign) begin
        touched_reg[take_flow] <= 1'b1;
      end
      if (arm_taken) begin
        touched_reg[drive_arm_flow] <= 1'b1;
      end
      if (seta_taken) begin
        touched_reg[drive_seta_flow]  <= 1'b1;
        moved_reg[drive_seta_flow]    <= (drive_seta_seq != {SEQ_W{1'b0}});
        left_seq_reg[drive_seta_flow] <= drive_seta_seq;
        out_seq_reg[drive_seta_flow]  <= drive_seta_seq;
      end
      if (take_valid) begin
        slot_state_reg[take_slot]   <= SLOT_SENT;
        slot_flow_reg[take_slot]    <= take_flow;
        slot_seq_reg[take_slot]     <= take_seq;
        slot_info_reg[take_slot]    <= take_info;
        slot_foreign_reg[take_slot] <= take_foreign;
        slot_kind_reg[take_slot]    <= take_kind;
      end
      if (landed_valid && accepted) begin
        slot_state_reg[landed_slot] <= SLOT_HELD;
      end
      if (landed_valid && dropped) begin
        slot_state_reg[landed_slot] <= SLOT_DROPPED;
      end
      if (released && !rel_lost) begin
        slot_state_reg[rel_slot] <= SLOT_FREE;
      end
      if (freed) begin
        slot_state_reg[free_index] <= SLOT_FREE;
      end
      if (leave_valid) begin
        left_seq_reg[leave_flow] <= left_seq_reg[leave_flow] + 1'b1;
      end
      if (released) begin
        out_seq_reg[rel_flow] <= out_seq_reg[rel_flow] + 1'b1;
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Properties
  // ----------------------------------------------------------------------------
  wire [1:0] landed_state = slot_state_reg[landed_slot];
  wire landed_foreign = slot_foreign_reg[landed_slot];
  wire [1:0] landed_kind = slot_kind_reg[landed_slot];

  // Every taken cell is accepted or dropped exactly once, two cycles later
  wire prop_classified = (landed_valid == (accepted || dropped)) &&
                         !(accepted && dropped) &&
                         (!landed_valid || (landed_state == SLOT_SENT));

  // An accepted cell belongs to its own flow, and foreign, stale and
  // beyond-window cells are dropped with their own event
  wire prop_accept_flow = !(landed_valid && accepted) ||
                          (!landed_foreign && (acct_flow == slot_flow_reg[landed_slot]));
  wire prop_drop_cause = !landed_valid ||
                         (landed_foreign ? ev_beyond :
                          (landed_kind == KIND_STALE) ? ev_stale :
                          (landed_kind == KIND_BEYOND) ? ev_beyond : 1'b1);

  // A released cell is held, of the released flow, next in sequence, and
  // carries its own position and byte count
  wire prop_release_held = !(released && !rel_lost) ||
                           ((rel_slot_field >> SLOTS_W) == 0 &&
                            slot_state_reg[rel_slot] == SLOT_HELD);
  wire prop_release_order = !(released && !rel_lost) ||
                            ((slot_flow_reg[rel_slot] == rel_flow) &&
                             (slot_seq_reg[rel_slot] == rel_expected) &&
                             (slot_info_reg[rel_slot] == {m_rel_desc[`GSF_RD_BCNT], m_rel_desc[`GSF_RD_POS]}));
  wire prop_release_flow = !released ||
                           (({1'b0, rel_src} < NODES) && ({1'b0, rel_class} < CLASSES));

  // The prelude has run its whole script when the free inputs take over
  wire prop_prelude = (PRELUDE == 0) || scripted || (prelude_reg == PRE_WAIT);

  // A dropped slot is freed once
  wire prop_free_dropped = !freed ||
                           (((free_slot >> SLOTS_W) == 0) &&
                            slot_state_reg[free_index] == SLOT_DROPPED);

  // Lost markers, held cells and the window
  reg prop_lost_absent;
  reg prop_held_ahead;
  reg prop_window;

  always @(*) begin
    prop_lost_absent = 1'b1;
    prop_held_ahead  = 1'b1;
    prop_window      = 1'b1;
    for (index = 0; index < SLOTS; index = index + 1) begin : held_loop
      reg [FLOW_W-1:0] flow;
      reg [ SEQ_W-1:0] ahead_out;
      reg [ SEQ_W-1:0] ahead_left;
      reg [ SEQ_W-1:0] pending;
      flow = slot_flow_reg[index];
      ahead_out = slot_seq_reg[index] - out_seq_reg[flow];
      ahead_left = slot_seq_reg[index] - left_seq_reg[flow];
      pending = left_seq_reg[flow] - out_seq_reg[flow];
      if (slot_state_reg[index] == SLOT_HELD) begin
        if (released && rel_lost && (flow == rel_flow) && (slot_seq_reg[index] == rel_expected)) begin
          prop_lost_absent = 1'b0;
        end
        if (ahead_out >= SEQ_HALF) begin
          prop_held_ahead = 1'b0;
        end
        if (!(ahead_left < WINDOW) && !(ahead_out < pending)) begin
          prop_window = 1'b0;
        end
      end
    end
  end

  // Requests held until taken
  reg [LINKS*EDW-1:0] hold_desc_reg;
  reg                 hold_seta_reg = 1'b0;
  reg                 hold_arm_reg = 1'b0;
  reg                 hold_nxt_reg = 1'b0;
  reg [ FLOW_W+SEQ_W-1:0] hold_seta_word_reg;
  reg [ FLOW_W+SEQ_W-1:0] hold_arm_word_reg;
  reg [       FLOW_W-1:0] hold_nxt_flow_reg;

  always @(posedge clk) begin
    hold_data_reg      <= rst_n ? (s_data_valid & ~s_data_ready) : {LINKS{1'b0}};
    hold_desc_reg      <= s_data_desc;
    hold_seta_reg      <= rst_n && seta_valid && !seta_ready;
    hold_arm_reg       <= rst_n && arm_valid && !arm_ready;
    hold_nxt_reg       <= rst_n && drive_nxt_valid && !nxt_req_ready;
    hold_seta_word_reg <= {drive_seta_flow, drive_seta_seq};
    hold_arm_word_reg  <= {drive_arm_flow, arm_seq};
    hold_nxt_flow_reg  <= drive_nxt_flow;
  end

  // The random testbench drives its inputs after the clock edge, so its
  // check of the rule waits for the falling edge
  integer hold_link;
`ifdef FORMAL
  always @(*) begin
`else
  always @(negedge clk) begin
`endif
    for (hold_link = 0; hold_link < LINKS; hold_link = hold_link + 1) begin
      if (hold_data_reg[hold_link]) begin
        assume (s_data_valid[hold_link] &&
                (s_data_desc[hold_link*EDW+:EDW] == hold_desc_reg[hold_link*EDW+:EDW]));
      end
    end
    if (hold_seta_reg)
      assume (seta_valid && ({drive_seta_flow, drive_seta_seq} == hold_seta_word_reg));
    if (hold_arm_reg) assume (arm_valid && ({drive_arm_flow, arm_seq} == hold_arm_word_reg));
    if (hold_nxt_reg) assume (drive_nxt_valid && (drive_nxt_flow == hold_nxt_flow_reg));
  end

  // ----------------------------------------------------------------------------
  // Window clear
  // ----------------------------------------------------------------------------
  localparam BANKS = 4;
  localparam BANK_DEPTH = FLOWS * `GSF_WINDOW / BANKS;
  localparam BANK_AW = $clog2(BANK_DEPTH);

  reg  [   BANK_DEPTH-1:0] cleared_reg    [0:BANKS-1];
  reg                      init_seen_reg;
  wire [        BANKS-1:0] bank_zero_write;
  wire [        BANKS-1:0] bank_read;
  wire [        BANKS-1:0] bank_full;
  wire [        BANKS-1:0] bank_walked;
  wire [BANKS*BANK_AW-1:0] bank_addr;

  // Words below the walk position, which the unbounded proof needs as an
  // invariant
  wire [      BANK_AW-1:0] walk_index = u_dut.u_rel.init_index_reg;
  wire [   BANK_DEPTH-1:0] walk_mask = ~({BANK_DEPTH{1'b1}} << walk_index);

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_clear
      assign bank_zero_write[bank] = u_dut.u_rel.g_bank[bank].u_window_ram.req &&
                                     u_dut.u_rel.g_bank[bank].u_window_ram.we &&
                                     (u_dut.u_rel.g_bank[bank].u_window_ram.wdata == 0);
      assign bank_read[bank] = u_dut.u_rel.g_bank[bank].u_window_ram.req &&
                               !u_dut.u_rel.g_bank[bank].u_window_ram.we;
      assign bank_addr[bank*BANK_AW+:BANK_AW] = u_dut.u_rel.g_bank[bank].u_window_ram.addr;
      assign bank_full[bank] = &cleared_reg[bank];
      assign bank_walked[bank] = (cleared_reg[bank] == walk_mask);

      always @(posedge clk) begin
        if (!rst_n) begin
          cleared_reg[bank] <= {BANK_DEPTH{1'b0}};
        end else if (!init_done && bank_zero_write[bank]) begin
          cleared_reg[bank][bank_addr[bank*BANK_AW+:BANK_AW]] <= 1'b1;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      init_seen_reg <= 1'b0;
    end else begin
      init_seen_reg <= init_done;
    end
  end

  wire prop_clear_quiet = init_done || (bank_read == {BANKS{1'b0}});
  wire prop_clear_whole = (CLEAR == 0) || !init_done || init_seen_reg ||
                          (bank_full == {BANKS{1'b1}});
  wire prop_clear_walk = (CLEAR == 0) || init_done || (bank_walked == {BANKS{1'b1}});
  wire prop_clear_kept = (CLEAR == 0) || !init_done || (bank_full == {BANKS{1'b1}});

  // The release stage's own initialization flag is the inverse of init_done
  wire prop_init_copy = (u_dut.u_rel.init_busy_reg != u_dut.u_rel.init_done_reg);

`ifdef FORMAL

  // ----------------------------------------------------------------------------
  // Formal environment and assertions
  // ----------------------------------------------------------------------------
  reg started_reg = 1'b0;

  always @(posedge clk) begin
    started_reg <= 1'b1;
  end

  always @(*) begin
    assume (rst_n == started_reg);
  end

  // Short loss timeout, so that an expiry and the release behind it fall
  // within the proof depth
  always @(*) begin
    assume (drive_loss_timeout == LOSS_TIMEOUT);
  end

  // Reach goals, each run as its own task that must fail
  reg [FLOWS-1:0] lost_seen_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      lost_seen_reg <= {FLOWS{1'b0}};
    end else if (released && rel_lost) begin
      lost_seen_reg[rel_flow] <= 1'b1;
    end
  end

  wire [4:0] goal = {
    released && !rel_lost && moved_reg[rel_flow] && (rel_expected == {SEQ_W{1'b0}}) &&
        lost_seen_reg[rel_flow],
    freed,
    released && !rel_lost && moved_reg[rel_flow] && (rel_expected == {SEQ_W{1'b0}}),
    released && !rel_lost && lost_seen_reg[rel_flow],
    released && rel_lost
  };

`ifdef FV_CLEAR

  // Every window bank word is written with zero before init_done rises,
  // and no bank is read before it. The walk and kept properties make the
  // set inductive.
  always @(*) begin
    if (rst_n) begin
      assert (prop_clear_quiet);
      assert (prop_clear_whole);
      assert (prop_clear_walk);
      assert (prop_clear_kept);
      assert (prop_init_copy);
    end
  end

`elsif FV_REACH

  always @(*) begin
    if (rst_n) begin
      assert (!goal[`FV_REACH]);
    end
  end

`else

  // A bounded run stops at the first failing step, so the properties may be
  // taken as given in every step before it. This keeps the deeper steps
  // tractable for the solver.
  wire props_ok = prop_classified && prop_accept_flow && prop_drop_cause && prop_free_dropped &&
                  prop_window && prop_release_held && prop_release_order && prop_release_flow &&
                  prop_lost_absent && prop_held_ahead && prop_prelude;
  reg  held_reg = 1'b1;

  always @(posedge clk) begin
    held_reg <= held_reg && (!rst_n || props_ok);
  end

  always @(*) begin
    assume (held_reg);
  end

  // The assertions are not clocked. A clocked assertion is checked one step
  // late, where the assumption above already covers its step and hides
  // every failure. Property groups run as separate tasks, so each
  // reaches its own depth.
  always @(*) begin
    if (rst_n) begin
`ifndef FV_GROUP_ORDER
      assert (prop_classified);
      assert (prop_accept_flow);
      assert (prop_drop_cause);
      assert (prop_free_dropped);
      assert (prop_window);
      assert (prop_prelude);
`endif
`ifndef FV_GROUP_ARRIVAL
      assert (prop_release_held);
      assert (prop_release_order);
      assert (prop_release_flow);
      assert (prop_lost_absent);
      assert (prop_held_ahead);
`endif
    end
  end

`endif

`else

  // ----------------------------------------------------------------------------
  // Concurrent assertions for simulation
  // ----------------------------------------------------------------------------
  classified :
  assert property (@(posedge clk) disable iff (!rst_n) prop_classified)
  else $error("gsf_reseq_fv: taken cell not accepted or dropped exactly once");

  accept_flow :
  assert property (@(posedge clk) disable iff (!rst_n) prop_accept_flow)
  else $error("gsf_reseq_fv: cell accepted into the wrong flow");

  drop_cause :
  assert property (@(posedge clk) disable iff (!rst_n) prop_drop_cause)
  else $error("gsf_reseq_fv: stale or beyond cell not dropped as such");

  release_held :
  assert property (@(posedge clk) disable iff (!rst_n) prop_release_held)
  else $error("gsf_reseq_fv: released slot not held");

  release_order :
  assert property (@(posedge clk) disable iff (!rst_n) prop_release_order)
  else $error("gsf_reseq_fv: release out of sequence");

  release_flow :
  assert property (@(posedge clk) disable iff (!rst_n) prop_release_flow)
  else $error("gsf_reseq_fv: release of a flow outside the build");

  free_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) prop_free_dropped)
  else $error("gsf_reseq_fv: freed slot not dropped");

  lost_absent :
  assert property (@(posedge clk) disable iff (!rst_n) prop_lost_absent)
  else $error("gsf_reseq_fv: held cell declared lost");

  held_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) prop_held_ahead)
  else $error("gsf_reseq_fv: held cell passed by the release point");

  window :
  assert property (@(posedge clk) disable iff (!rst_n) prop_window)
  else $error("gsf_reseq_fv: held cell outside the 64-entry window");

  prelude :
  assert property (@(posedge clk) disable iff (!rst_n) prop_prelude)
  else $error("gsf_reseq_fv: prelude script not finished");

  clear_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) prop_clear_quiet)
  else $error("gsf_reseq_fv: window bank read before init_done");

  clear_whole :
  assert property (@(posedge clk) disable iff (!rst_n) prop_clear_whole)
  else $error("gsf_reseq_fv: window bank word not cleared at init_done");

  clear_walk :
  assert property (@(posedge clk) disable iff (!rst_n) prop_clear_walk)
  else $error("gsf_reseq_fv: cleared window words differ from the walk position");

  clear_kept :
  assert property (@(posedge clk) disable iff (!rst_n) prop_clear_kept)
  else $error("gsf_reseq_fv: window bank not wholly cleared after init_done");

  init_copy :
  assert property (@(posedge clk) disable iff (!rst_n) prop_init_copy)
  else $error("gsf_reseq_fv: release initialization flags disagree");

`endif

endmodule
