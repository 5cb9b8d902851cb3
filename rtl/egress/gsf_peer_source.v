// ============================================================================
// gsf_peer_source.v
// Source side of resync: freeze, state, done
// ============================================================================
`include "gsf_defs.vh"

module gsf_peer_source #(
    parameter NODES    = 16,
    parameter CLASSES  = 4,
    parameter PEER_W   = 4,
    parameter CLASS_IW = 2
) (
    input wire clk,
    input wire rst_n,

    input wire [NODES-1:0] cfg_peer_present,
    input wire             tick,
    input wire [NODES-1:0] ask_start,

    // Header of the received cell being handled
    input  wire                    header_take,
    input  wire [             2:0] item_opcode,
    input  wire [      PEER_W-1:0] src,
    input  wire [`GSF_EPOCH_W-1:0] item_rev,
    output wire                    freeze_new,
    output wire                    done_accept,
    output wire                    rev_ok,
    output wire                    src_frozen,
    output wire                    src_thawing,

    // Done entries of an accepted DONE cell
    input wire                thaw_take,
    input wire [CLASS_IW-1:0] thaw_class,
    input wire [ CLASSES-1:0] class_seen,

    // A grant with a wrong epoch while not frozen
    input wire wrong_reverse,

    // FREEZE repeats toward the credit table
    output wire                    refreeze_any,
    output reg  [      PEER_W-1:0] refreeze_peer,
    output wire [`GSF_EPOCH_W-1:0] refreeze_epoch,
    input  wire                    refreeze_sent,

    // Cell composition toward one peer
    input  wire                       state_last,
    input  wire [         PEER_W-1:0] state_peer,
    output wire                       state_frozen,
    output wire [`GSF_CE_STAMP_W-1:0] state_stamp,
    output wire                       set_drop,
    input  wire                    tx_start,
    input  wire [      PEER_W-1:0] tx_peer,
    input  wire [             2:0] tx_opcode,
    output wire [`GSF_EPOCH_W-1:0] tx_fwd_epoch,
    output wire [`GSF_EPOCH_W-1:0] tx_held_epoch,
    output wire                    tx_held,

    output wire [NODES-1:0] ask_due,
    output wire [NODES-1:0] state_due,
    output wire [NODES-1:0] frozen,
    output wire [NODES-1:0] thawing
);

  localparam EW = `GSF_EPOCH_W;
  localparam [CLASSES-1:0] ALL_CLASSES = {CLASSES{1'b1}};

  // 255 wraps to 1, and none (0) is followed by 1
  function automatic [EW-1:0] next_epoch;
    input [EW-1:0] epoch;
    begin
      next_epoch = (epoch == {EW{1'b1}}) ? {{(EW - 1) {1'b0}}, 1'b1} : epoch + 1'b1;
    end
  endfunction

  // ----------------------------------------------------------------------------
  // Per-peer state
  // ----------------------------------------------------------------------------
  reg [EW-1:0] held_epoch_reg[0:NODES-1];
  reg [EW-1:0] freeze_epoch_reg[0:NODES-1];
  reg [NODES-1:0] frozen_reg;
  reg [NODES-1:0] asking_reg;
  reg [NODES-1:0] ask_due_reg;
  reg [NODES-1:0] state_due_reg;
  reg [NODES-1:0] refreeze_due_reg;
  reg [NODES-1:0] thawing_vec;
  integer p_pick;
  integer p_seq;

  // ----------------------------------------------------------------------------
  // Classes still frozen after a DONE cell
  // ----------------------------------------------------------------------------
  // An accepted DONE cell moves both epochs of the relation to the new one
  // at once, which no FREEZE can do, so equal non-zero epochs mark a
  // relation whose DONE has been taken. It stays frozen until one DONE cell
  // has carried the entry of every class. The credit table keeps which
  // classes are still frozen.
  always @(*) begin
    for (p_pick = 0; p_pick < NODES; p_pick = p_pick + 1) begin
      thawing_vec[p_pick] = frozen_reg[p_pick] && (held_epoch_reg[p_pick] != {EW{1'b0}})
          && (held_epoch_reg[p_pick] == freeze_epoch_reg[p_pick]);
    end
  end

  wire [CLASSES-1:0] class_bit = {{(CLASSES - 1) {1'b0}}, 1'b1} << thaw_class;
  wire               done_whole = thaw_take && ((class_seen | class_bit) == ALL_CLASSES);

  // ----------------------------------------------------------------------------
  // Header checks
  // ----------------------------------------------------------------------------
  // held_epoch_reg is the epoch in which the relation runs, or ran before the
  // freeze. A FREEZE with that epoch is a late copy, but epoch 0 never names
  // a running relation, so a reset owner's FREEZE is always answered.
  wire [     EW-1:0] src_held = held_epoch_reg[src];
  wire [     EW-1:0] src_freeze = freeze_epoch_reg[src];
  wire [     EW-1:0] src_end = (src_freeze != {EW{1'b0}}) ? src_freeze : next_epoch(src_held);

  assign freeze_new  = (item_rev == {EW{1'b0}}) || (item_rev != src_held);
  assign done_accept = frozen_reg[src] && (item_opcode == `GSF_OP_DONE) && (item_rev == src_end);
  assign rev_ok      = (item_rev == src_held) && (src_held != {EW{1'b0}});
  assign src_frozen  = frozen_reg[src];
  assign src_thawing = thawing_vec[src];

  wire freeze_take = header_take && (item_opcode == `GSF_OP_FREEZE) && freeze_new;
  wire done_take = header_take && done_accept;

  // ----------------------------------------------------------------------------
  // State sets that no longer answer the freeze
  // ----------------------------------------------------------------------------
  // A state set answers the freeze epoch it was read for. When the frozen
  // flag or the freeze epoch of its relation moves, the set in the batch is
  // dropped, whole or in part, and state entries still on their way are
  // dropped at the batch port by their stamp. Reads are answered in order,
  // so an entry read before the move reaches the port before the relation
  // can move again, and the stamp need only tell the epoch apart from the
  // next one and from 0.
  wire epoch_moves = (freeze_take || done_take)
                   && (!frozen_reg[src] || (item_rev != src_freeze));

  assign set_drop    = epoch_moves || done_whole;
  wire [EW-1:0] state_epoch = freeze_epoch_reg[state_peer];

  assign state_frozen = frozen_reg[state_peer];
  assign state_stamp  = `GSF_EPOCH_STAMP(state_epoch);

  // ----------------------------------------------------------------------------
  // Repeated FREEZE toward the credit table, lowest peer first
  // ----------------------------------------------------------------------------
  always @(*) begin
    refreeze_peer = {PEER_W{1'b0}};
    for (p_pick = NODES - 1; p_pick >= 0; p_pick = p_pick - 1) begin
      if (refreeze_due_reg[p_pick]) begin
        refreeze_peer = p_pick[PEER_W-1:0];
      end
    end
  end

  assign refreeze_any   = (refreeze_due_reg != {NODES{1'b0}});
  assign refreeze_epoch = freeze_epoch_reg[refreeze_peer];

  // ----------------------------------------------------------------------------
  // State update
  // ----------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      for (p_seq = 0; p_seq < NODES; p_seq = p_seq + 1) begin
        held_epoch_reg[p_seq]   <= {EW{1'b0}};
        freeze_epoch_reg[p_seq] <= {EW{1'b0}};
      end
      frozen_reg       <= {NODES{1'b0}};
      asking_reg       <= {NODES{1'b0}};
      ask_due_reg      <= {NODES{1'b0}};
      state_due_reg    <= {NODES{1'b0}};
      refreeze_due_reg <= {NODES{1'b0}};
    end else begin
      // Resync requests, repeated until a FREEZE arrives
      ask_due_reg <= ask_due_reg | (ask_start & cfg_peer_present);
      asking_reg  <= asking_reg | (ask_start & cfg_peer_present);
      for (p_seq = 0; p_seq < NODES; p_seq = p_seq + 1) begin
        if (tick && asking_reg[p_seq] && !frozen_reg[p_seq] && cfg_peer_present[p_seq]) begin
          ask_due_reg[p_seq] <= 1'b1;
        end
        if (tick && frozen_reg[p_seq]) begin
          refreeze_due_reg[p_seq] <= 1'b1;
        end
      end
      if (wrong_reverse) begin
        ask_due_reg[src] <= 1'b1;
        asking_reg[src]  <= 1'b1;
      end
      if (refreeze_sent) begin
        refreeze_due_reg[refreeze_peer] <= 1'b0;
      end

      // Cells toward a peer
      if (state_last) begin
        state_due_reg[state_peer] <= 1'b1;
      end
      if (tx_start && (tx_opcode == `GSF_OP_STATE)) begin
        state_due_reg[tx_peer] <= 1'b0;
      end
      if (set_drop) begin
        state_due_reg[src] <= 1'b0;
      end
      if (tx_start && (tx_opcode == `GSF_OP_RESYNC_REQ)) begin
        ask_due_reg[tx_peer] <= 1'b0;
      end

      // FREEZE and DONE
      if (freeze_take) begin
        frozen_reg[src]       <= 1'b1;
        freeze_epoch_reg[src] <= item_rev;
        asking_reg[src]       <= 1'b0;
        ask_due_reg[src]      <= 1'b0;
      end
      if (done_take) begin
        held_epoch_reg[src]   <= item_rev;
        freeze_epoch_reg[src] <= item_rev;
      end
      if (done_whole) begin
        frozen_reg[src]       <= 1'b0;
        refreeze_due_reg[src] <= 1'b0;
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Word 0 of a cell toward tx_peer
  // ----------------------------------------------------------------------------
  wire [EW-1:0] tx_held_value = held_epoch_reg[tx_peer];

  assign tx_fwd_epoch  = frozen_reg[tx_peer] ? freeze_epoch_reg[tx_peer] : tx_held_value;
  assign tx_held_epoch = tx_held_value;
  assign tx_held       = (tx_held_value != {EW{1'b0}});

  assign ask_due       = ask_due_reg;
  assign state_due     = state_due_reg;
  assign frozen        = frozen_reg;
  assign thawing       = thawing_vec;

endmodule
