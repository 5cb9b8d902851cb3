// ============================================================================
// gsf_peer_ctl_items.v
// Received item routing and credit entry outputs
// ============================================================================
`include "gsf_defs.vh"

module gsf_peer_ctl_items #(
    parameter CLASSES  = 4,
    parameter PEER_W   = 4,
    parameter CLASS_IW = 2
) (
    input wire clk,
    input wire rst_n,

    // Received items
    input  wire                   item_valid,
    output wire                   item_ready,
    input  wire                   item_header,
    input  wire                   item_last,
    input  wire [`GSF_NODE_W-1:0] item_src,
    input  wire [            2:0] item_opcode,
    input  wire [           31:0] item_word,
    input  wire                   item_class_ok,
    output wire                   item_take,
    output wire                   header_take,

    // Relation state of the item's source
    input wire fwd_ok,
    input wire rev_ok,
    input wire done_accept,
    input wire freeze_new,
    input wire src_frozen,
    input wire src_thawing,
    input wire src_idle,
    input wire src_freezing,
    input wire src_reset,

    // Routing results
    input  wire       arm_free,
    output wire       item_to_ece,
    output wire       item_arm,
    output wire [1:0] item_arm_kind,
    output wire       wrong_forward,
    output wire       wrong_reverse,

    // Header fields kept for the entries of the cell
    output wire [`GSF_EPOCH_W-1:0] fwd_epoch,
    output wire                    cell_reset,
    output wire                    cell_held,
    output wire                    cell_done,
    output wire [     CLASSES-1:0] class_seen,

    // Classes missing from a first state cell, carried as with no epoch
    output wire                    fill_go,
    output wire [    CLASS_IW-1:0] fill_class,
    output wire [`GSF_EPOCH_W-1:0] fill_epoch,

    // Repeated FREEZE of a frozen source
    input  wire                    refreeze_any,
    input  wire [      PEER_W-1:0] refreeze_peer,
    input  wire [`GSF_EPOCH_W-1:0] refreeze_epoch,
    output wire                    internal_ice,

    // Entries from the DONE sequence
    input  wire                   internal_ece,
    input  wire [`GSF_CENT_W-1:0] internal_ece_entry,
    output wire                   ece_free,

    // Ingress and egress credit entries
    output wire                   m_ice_valid,
    input  wire                   m_ice_ready,
    output wire [`GSF_CENT_W-1:0] m_ice,
    output wire                   m_ece_valid,
    input  wire                   m_ece_ready,
    output wire [`GSF_CENT_W-1:0] m_ece,

    output wire ev_stale_epoch
);

  localparam EW = `GSF_EPOCH_W;
  localparam CENT_W = `GSF_CENT_W;
  localparam [CENT_W-1:0] REPEAT_FLAG = {{(CENT_W - 1) {1'b0}}, 1'b1} << `GSF_CE_REPEAT_BIT;

  // ----------------------------------------------------------------------------
  // Entry formats
  // ----------------------------------------------------------------------------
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
  // Received items
  // ----------------------------------------------------------------------------
  wire [2:0] item_type = item_word[`GSF_ENT_TYPE];
  // Only the low class bits are used in the small build
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`GSF_CLASS_W-1:0] item_class = item_word[`GSF_ENT_CLASS];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [EW-1:0] item_fwd = item_word[`GSF_CC_EPOCH_FWD];
  wire [EW-1:0] item_rev = item_word[`GSF_CC_EPOCH_REV];
  wire item_held = item_word[`GSF_CC_HELD_BIT];

  // Epoch checks are taken at the header so that an epoch change made by
  // the header does not turn the entries of the same cell stale. Grants in
  // an accepted DONE cell belong to the epoch it starts.
  reg cell_fwd_ok_reg;
  reg cell_rev_ok_reg;
  reg cell_done_ok_reg;
  reg cell_state_ok_reg;
  reg cell_reset_reg;
  reg cell_held_reg;
  reg [EW-1:0] item_fwd_epoch_reg;
  reg [EW-1:0] item_rev_epoch_reg;

  // Output registers
  reg m_ice_valid_reg;
  reg [CENT_W-1:0] m_ice_reg;
  reg m_ece_valid_reg;
  reg [CENT_W-1:0] m_ece_reg;
  wire ice_free = !m_ice_valid_reg || m_ice_ready;
  assign ece_free = !m_ece_valid_reg || m_ece_ready;

  wire [CENT_W-1:0] internal_ice_entry;
  wire item_to_ice;
  wire item_stale;
  wire [CENT_W-1:0] item_entry;
  wire route_ready;
  wire fill_want;
  wire [CENT_W-1:0] fill_entry;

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
      .cell_state_ok(cell_state_ok_reg),
      .cell_held    (cell_held_reg),
      .freeze_new   (freeze_new),
      .class_ok     (item_class_ok),
      .frozen       (src_frozen && !src_thawing),
      .owner_idle   (src_idle),
      .ice_free     (ice_free && !internal_ice),
      .ece_free     (ece_free && !internal_ece),
      .arm_free     (arm_free),
      .ready        (route_ready),
      .to_ice       (item_to_ice),
      .to_ece       (item_to_ece),
      .stale        (item_stale),
      .arm          (item_arm),
      .arm_kind     (item_arm_kind),
      .entry        (item_entry)
  );

  assign item_ready  = route_ready && !fill_want;
  assign item_take   = item_valid && item_ready;
  assign header_take = item_take && item_header;

  always @(posedge clk) begin
    if (header_take) begin
      item_fwd_epoch_reg <= item_fwd;
      item_rev_epoch_reg <= item_rev;
      cell_fwd_ok_reg    <= fwd_ok;
      cell_rev_ok_reg    <= rev_ok || done_accept;
      cell_done_ok_reg   <= done_accept;
      cell_state_ok_reg  <= (item_opcode == `GSF_OP_STATE) && src_freezing && fwd_ok;
      cell_reset_reg     <= src_reset;
      cell_held_reg      <= item_held;
    end
  end

  assign fwd_epoch  = item_fwd_epoch_reg;
  assign cell_reset = cell_reset_reg;
  assign cell_held  = cell_held_reg;
  assign cell_done  = cell_done_ok_reg;

  // ----------------------------------------------------------------------------
  // Classes of the cell
  // ----------------------------------------------------------------------------
  // Done entries of an accepted DONE cell and state entries of a first STATE
  // cell, by class, cleared at the end of the cell. A class that the last
  // item of a first STATE cell leaves without an entry gets a STATE entry
  // with no epoch of its own, so it has a mark, before that item is taken.
  reg [CLASSES-1:0] class_seen_reg;
  reg [CLASS_IW-1:0] fill_pick;
  integer c_pick;

  wire [CLASSES-1:0] item_bit = {{(CLASSES - 1) {1'b0}}, 1'b1} << item_class[CLASS_IW-1:0];
  wire seen_done = cell_done_ok_reg && (item_type == `GSF_ET_DONE);
  wire seen_state = cell_state_ok_reg && (item_type == `GSF_ET_STATE);
  wire seen_here = !item_header && item_class_ok && (seen_done || seen_state);
  wire header_state = (item_opcode == `GSF_OP_STATE) && src_freezing && fwd_ok;
  wire fill_cell = item_header ? header_state : cell_state_ok_reg;
  wire [CLASSES-1:0] fill_seen = class_seen_reg | (item_bit & {CLASSES{seen_here}});
  wire [CLASSES-1:0] fill_missing = ~fill_seen;

  always @(*) begin
    fill_pick = {CLASS_IW{1'b0}};
    for (c_pick = CLASSES - 1; c_pick >= 0; c_pick = c_pick - 1) begin
      if (fill_missing[c_pick]) begin
        fill_pick = c_pick[CLASS_IW-1:0];
      end
    end
  end

  assign fill_want = item_valid && item_last && fill_cell && (fill_missing != {CLASSES{1'b0}});
  assign fill_go = fill_want && ece_free && !internal_ece && arm_free;
  assign fill_class = fill_pick;
  assign fill_epoch = item_header ? item_fwd : item_fwd_epoch_reg;
  assign fill_entry = make_ce(
      `GSF_ET_STATE,
      fill_epoch,
      {`GSF_FSEQ_W{1'b0}},
      {`GSF_COUNT_W{1'b0}},
      {
        {(`GSF_CLASS_W - CLASS_IW) {1'b0}}, fill_pick
      },
      item_src
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      class_seen_reg <= {CLASSES{1'b0}};
    end else if (item_take && (item_last || item_header)) begin
      class_seen_reg <= {CLASSES{1'b0}};
    end else if (fill_go) begin
      class_seen_reg <= fill_seen | ({{(CLASSES - 1) {1'b0}}, 1'b1} << fill_pick);
    end else if (item_take && seen_here) begin
      class_seen_reg <= class_seen_reg | item_bit;
    end
  end

  assign class_seen = class_seen_reg;

  // ----------------------------------------------------------------------------
  // Credit entry epochs
  // ----------------------------------------------------------------------------
  wire entry_take = item_take && !item_header;
  wire credit_entry = (item_type == `GSF_ET_REQUEST) || (item_type == `GSF_ET_RETURN);

  assign wrong_forward = entry_take && credit_entry && !cell_fwd_ok_reg;
  assign wrong_reverse = entry_take && (item_type == `GSF_ET_GRANT) && !cell_rev_ok_reg
                       && !src_frozen;

  // ----------------------------------------------------------------------------
  // Repeated FREEZE
  // ----------------------------------------------------------------------------
  // A frozen source repeats its STATE answer every timer period: the
  // FREEZE goes to the credit table again, which answers it again
  assign internal_ice = refreeze_any && ice_free && !(item_valid && item_to_ice);
  assign internal_ice_entry = REPEAT_FLAG | make_ce(
      `GSF_ET_FREEZE,
      refreeze_epoch,
      {{(`GSF_FSEQ_W - `GSF_CE_STAMP_W) {1'b0}}, `GSF_EPOCH_STAMP(refreeze_epoch)},
      {`GSF_COUNT_W{1'b0}},
      {`GSF_CLASS_W{1'b0}},
      {{(`GSF_NODE_W - PEER_W) {1'b0}}, refreeze_peer}
  );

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
      if (internal_ece || fill_go || (item_take && item_to_ece)) begin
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
    end else if (fill_go) begin
      m_ece_reg <= fill_entry;
    end else if (item_take && item_to_ece) begin
      m_ece_reg <= item_entry;
    end
  end

  assign m_ice_valid = m_ice_valid_reg;
  assign m_ice       = m_ice_reg;
  assign m_ece_valid = m_ece_valid_reg;
  assign m_ece       = m_ece_reg;

  reg ev_stale_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ev_stale_reg <= 1'b0;
    end else begin
      ev_stale_reg <= item_take && item_stale;
    end
  end

  assign ev_stale_epoch = ev_stale_reg;

endmodule
