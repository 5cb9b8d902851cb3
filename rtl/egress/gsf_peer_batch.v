// ============================================================================
// gsf_peer_batch.v
// Entry batches, cell opcodes and plane masks
// ============================================================================
`include "gsf_defs.vh"

module gsf_peer_batch #(
    parameter NODES   = 16,
    parameter CLASSES = 4,
    parameter LINKS   = 4,
    parameter PEER_W  = 4
) (
    input wire clk,
    input wire rst_n,

    input wire                   cfg_enable,
    input wire [      NODES-1:0] cfg_peer_present,
    input wire [            7:0] cfg_ctrl_gap,
    input wire [`GSF_MASK_W-1:0] local_mask,
    input wire                   tick,

    // Credit entries to send
    input  wire                   s_ice_valid,
    output wire                   s_ice_ready,
    input  wire [`GSF_CENT_W-1:0] s_ice,
    input  wire                   s_ece_valid,
    output wire                   s_ece_ready,
    input  wire [`GSF_CENT_W-1:0] s_ece,

    // Done entries of the DONE sequence
    input  wire              done_entry_due,
    input  wire              done_busy,
    input  wire [PEER_W-1:0] done_peer,
    input  wire [      31:0] done_word,
    output wire              done_entry_take,

    // Resync state per peer
    input  wire [ NODES-1:0] frozen,
    input  wire [ NODES-1:0] owner_busy,
    input  wire [ NODES-1:0] done_cell_due,
    input  wire [ NODES-1:0] freeze_cell_due,
    input  wire [ NODES-1:0] ask_due,
    input  wire [          NODES-1:0] state_due,
    output wire                       state_last,
    output wire [         PEER_W-1:0] state_peer,
    input  wire                       state_frozen,
    input  wire [`GSF_CE_STAMP_W-1:0] state_stamp,
    input  wire                       set_drop,

    // Received headers and mask acknowledgements
    input wire                   header_take,
    input wire [     PEER_W-1:0] src,
    input wire [            2:0] item_opcode,
    input wire [`GSF_MASK_W-1:0] item_mask,
    input wire                   ack_take,
    input wire [`GSF_MASK_W-1:0] ack_mask,

    // Cell start and its word 0 fields
    output wire                    tx_start,
    output wire [      PEER_W-1:0] tx_peer,
    output reg  [             2:0] tx_opcode,
    input  wire [`GSF_EPOCH_W-1:0] tx_own_epoch,
    input  wire [`GSF_EPOCH_W-1:0] tx_fwd_epoch,
    input  wire [`GSF_EPOCH_W-1:0] tx_held_epoch,
    input  wire                    tx_held,

    // Control pool, ingress buffer and spray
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

    output wire [NODES*`GSF_MASK_W-1:0] peer_mask,
    output wire                         mask_acked,
    output wire                         ev_ctrl_tx,
    output wire                         ev_request,
    output wire                         ev_return,
    output wire                         ev_grant,
    output wire                         ecc_corr,
    output wire                         ecc_uncorr
);

  localparam integer NODE_COUNT = NODES;
  localparam [`GSF_NODE_W:0] NODE_LIMIT = NODE_COUNT[`GSF_NODE_W:0];
  localparam EW = `GSF_EPOCH_W;
  localparam MW = `GSF_MASK_W;
  localparam CENT_W = `GSF_CENT_W;
  localparam [MW-1:0] ALL_PLANES = (1 << LINKS) - 1;
  localparam integer LAST_CLASS = CLASSES - 1;

  // Opcode turns in serving order
  localparam integer TURN_COUNT = 5;
  localparam [2:0] TURNS = TURN_COUNT[2:0];
  localparam [2:0] TURN_DONE = 3'd0;
  localparam [2:0] TURN_STATE = 3'd1;
  localparam [2:0] TURN_FREEZE = 3'd2;
  localparam [2:0] TURN_ASK = 3'd3;
  localparam [2:0] TURN_MASK = 3'd4;

  // ----------------------------------------------------------------------------
  // Entry formats
  // ----------------------------------------------------------------------------
  // The peer field is dropped, as the batch address carries it, and so is
  // the stamp of a state entry
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [31:0] entry_word;
    input [CENT_W-1:0] ce;
    reg [2:0] kind;
    begin
      kind = ce[`GSF_CE_TYPE];
      entry_word = {kind, ce[`GSF_CE_CLASS], ce[`GSF_CE_COUNT], ce[`GSF_CE_SEQ]};
      if (kind == `GSF_ET_STATE) begin
        entry_word = {
          kind, ce[`GSF_CE_CLASS], ce[`GSF_CE_INSIDE_BIT], ce[`GSF_CE_UNUSED], 5'd0, ce[`GSF_CE_SEQ]
        };
      end
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // First turn after last, cyclically, whose bit is set in due. Returns
  // last when due is empty.
  function automatic [2:0] turn_after;
    input [2:0] last;
    input [TURNS-1:0] due;
    integer k;
    reg [3:0] sum;
    reg [2:0] index;
    begin
      turn_after = last;
      for (k = TURN_COUNT; k >= 1; k = k - 1) begin
        sum   = {1'b0, last} + k[3:0];
        index = (sum >= {1'b0, TURNS}) ? sum[2:0] - TURNS : sum[2:0];
        if (due[index]) begin
          turn_after = index;
        end
      end
    end
  endfunction

  // ----------------------------------------------------------------------------
  // Opcode turns per peer
  // ----------------------------------------------------------------------------
  // Each peer serves its waiting opcodes round-robin, starting after the
  // opcode of its previous cell, so a FREEZE repeated every timer period
  // can't starve the other messages. State and done entries enter the
  // batch only on their opcode's turn, because the cell they ride in must
  // carry that opcode.
  reg  [      2:0] last_turn_reg  [0:NODES-1];
  reg  [NODES-1:0] advert_due_reg;
  wire [NODES-1:0] state_turn;
  wire [NODES-1:0] done_turn;

  genvar t;

  generate
    for (t = 0; t < NODES; t = t + 1) begin : gen_turn
      wire [TURNS-1:0] bare = {advert_due_reg[t], ask_due[t], freeze_cell_due[t], 2'b00};

      assign state_turn[t] = (turn_after(last_turn_reg[t], bare | 5'b00010) == TURN_STATE);
      assign done_turn[t]  = (turn_after(last_turn_reg[t], bare | 5'b00001) == TURN_DONE);
    end
  endgenerate

  // ----------------------------------------------------------------------------
  // Entries into the batches
  // ----------------------------------------------------------------------------
  reg     [    MW-1:0] peer_mask_reg [0:NODES-1];
  reg     [    MW-1:0] acked_mask_reg[0:NODES-1];
  reg     [ NODES-1:0] ack_due_reg;
  reg     [    MW-1:0] last_mask_reg;
  reg     [PEER_W-1:0] ack_peer;
  reg                  ack_any;
  integer              p_ack;
  integer              p_seq;
  integer              p_acked;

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

  // Input skid registers. Each ready comes from its skid register, which
  // takes an entry that arrives while the batches can't take it, and the
  // entry in the skid register goes first.
  reg ice_skid_valid_reg;
  reg [CENT_W-1:0] ice_skid_reg;
  reg ece_skid_valid_reg;
  reg [CENT_W-1:0] ece_skid_reg;

  wire ice_valid = ice_skid_valid_reg || s_ice_valid;
  wire [CENT_W-1:0] ice_entry = ice_skid_valid_reg ? ice_skid_reg : s_ice;
  wire ece_valid = ece_skid_valid_reg || s_ece_valid;
  wire [CENT_W-1:0] ece_entry = ece_skid_valid_reg ? ece_skid_reg : s_ece;

  // Entries for one peer are batched in the order they were taken at the
  // ports, ingress first when both came in one cycle. An entry in a skid
  // register is older than one at the other port, and order_reg tells which
  // skid entry is older when both are held.
  reg order_reg;

  wire ice_older = ice_skid_valid_reg ? (!ece_skid_valid_reg || order_reg) : !ece_skid_valid_reg;

  wire [`GSF_NODE_W-1:0] ice_peer = ice_entry[`GSF_CE_PEER];
  wire [`GSF_NODE_W-1:0] ece_peer = ece_entry[`GSF_CE_PEER];
  wire [PEER_W-1:0] ice_index = ice_peer[PEER_W-1:0];
  wire [PEER_W-1:0] ece_index = ece_peer[PEER_W-1:0];
  wire [2:0] ice_type = ice_entry[`GSF_CE_TYPE];
  wire [2:0] ece_type = ece_entry[`GSF_CE_TYPE];
  wire ice_state = (ice_type == `GSF_ET_STATE);
  wire ice_credit = (ice_type == `GSF_ET_REQUEST) || (ice_type == `GSF_ET_RETURN);

  // Requests and returns stop while frozen, and grants while the relation
  // is in resync. A state entry is kept only while its relation is frozen,
  // thawing classes included, and stamped with the freeze epoch in force.
  wire ice_fresh = state_frozen && (ice_entry[`GSF_CE_STAMP] == state_stamp);
  wire ice_keep = ({1'b0, ice_peer} < NODE_LIMIT) && cfg_peer_present[ice_index]
                && (ice_credit ? !frozen[ice_index] : (ice_state && ice_fresh));
  wire ece_keep = ({1'b0, ece_peer} < NODE_LIMIT) && cfg_peer_present[ece_index]
                && (ece_type == `GSF_ET_GRANT) && !owner_busy[ece_index];

  // A state entry does not wait behind an older grant for its peer, and a
  // dropped entry waits behind nothing. The grant can be waiting for room
  // that the rest of the state set needs, and the two belong to different
  // relations.
  wire same_peer = ice_valid && ece_valid && (ice_peer == ece_peer);
  wire ice_behind = same_peer && !ice_older && !ice_state && ice_keep;
  wire ece_behind = same_peer && ice_older && ece_keep;

  // ----------------------------------------------------------------------------
  // State and done sets
  // ----------------------------------------------------------------------------
  // A batch holds at most one state or done set, and the set enters whole
  // before its cell starts. A set starts only on its opcode's turn and in a
  // batch with room for all of it and no other set.
  //
  // State entries share the ingress port with requests and returns that can
  // stand ahead of the rest of the set, so a state set never holds its
  // peer. It is kept in the top words of the batch, apart from the count,
  // and cells without it can leave meanwhile. Other entries for the peer
  // fill only the room beside the set, and one that finds none sends the
  // batch without the set.
  //
  // Done entries come from the DONE sequence alone and enter in order. While
  // a done set is partly in, the peer is held and other entries for the
  // peer take only room the set does not need. The DONE sequence serves one
  // peer at a time, so one flag marks its set as partly in.
  reg [NODES-1:0] state_open_reg;
  reg [NODES-1:0] done_open_reg;
  reg done_partial_reg;
  wire [NODES-1:0] peer_room;
  wire [NODES-1:0] set_room;
  wire [NODES-1:0] side_room;

  wire [NODES-1:0] done_onehot = {{(NODES - 1) {1'b0}}, 1'b1} << done_peer;
  wire [NODES-1:0] done_here = done_busy ? done_onehot : {NODES{1'b0}};
  wire [NODES-1:0] state_partial = state_open_reg & ~state_due;
  wire [NODES-1:0] done_partial = done_partial_reg ? done_here : {NODES{1'b0}};
  wire [NODES-1:0] set_held = state_open_reg | state_due | done_open_reg;
  wire [NODES-1:0] set_start = peer_room & set_room & ~set_held;

  // Room for other entries, and admission of state entries per peer
  wire [NODES-1:0] side_full = state_open_reg & ~side_room;
  wire [NODES-1:0] other_room = peer_room & (set_room | ~done_partial) & ~side_full;
  wire [NODES-1:0] state_wait = done_cell_due | done_here | ~state_turn;
  wire [NODES-1:0] state_admit = state_partial | (set_start & ~state_wait);

  wire ice_hold = ice_state && ice_keep && !state_admit[ice_index];
  wire done_room = done_partial_reg ? peer_room[done_peer]
                                    : (set_start[done_peer] && done_turn[done_peer]);

  // A set that finds no room for itself makes its peer's batch leave
  // first. The state entry waits in the ingress skid register. One that is
  // to be dropped can force a cell for a cycle before it is taken, which
  // only sends the batch early.
  wire [NODES-1:0] skid_onehot = {{(NODES - 1) {1'b0}}, 1'b1} << ice_skid_reg[`GSF_CE_PEER];
  wire skid_state = ice_skid_valid_reg && (ice_skid_reg[`GSF_CE_TYPE] == `GSF_ET_STATE);
  wire [NODES-1:0] state_waiting = skid_state ? (skid_onehot & ~state_partial) : {NODES{1'b0}};
  wire [NODES-1:0] done_waiting = (done_entry_due && !done_partial_reg) ? done_here : {NODES{1'b0}};
  wire [NODES-1:0] set_blocked = (state_waiting | done_waiting) & ~set_room;

  // An entry held in a skid register for want of room beside a state set
  // makes its peer's batch leave without the set. The cell start and the
  // pool pop follow from this, so it is decoded from the skid registers
  // alone. A request or return to be dropped can force a cell for a cycle
  // before it is taken, which only sends the batch early.
  wire [2:0] ice_skid_type = ice_skid_reg[`GSF_CE_TYPE];
  wire ice_skid_credit = (ice_skid_type == `GSF_ET_REQUEST) || (ice_skid_type == `GSF_ET_RETURN);
  wire [NODES-1:0] ece_skid_onehot = {{(NODES - 1) {1'b0}}, 1'b1} << ece_skid_reg[`GSF_CE_PEER];
  wire ece_skid_grant = ece_skid_valid_reg && (ece_skid_reg[`GSF_CE_TYPE] == `GSF_ET_GRANT);
  wire [NODES-1:0] ice_side_wait = (ice_skid_valid_reg && ice_skid_credit) ? skid_onehot
                                                                         : {NODES{1'b0}};
  wire [NODES-1:0] ece_side_wait = ece_skid_grant ? (ece_skid_onehot & ~owner_busy) : {NODES{1'b0}};
  wire [NODES-1:0] side_blocked = (ice_side_wait | ece_side_wait) & side_full;

  // A peer's cell waits while its done set is only partly in
  wire [NODES-1:0] hold_peer = done_partial;

  reg turn_reg;
  reg ent_valid;
  reg [`GSF_NODE_W-1:0] ent_peer;
  reg [31:0] ent_word;
  reg sel_done;
  reg sel_ack;
  reg sel_ice;
  reg sel_ece;

  // Room for each candidate is looked up from its own peer, beside the
  // choice, so the take does not wait for the chosen peer. A done entry or
  // a mask acknowledgement without room does not block the other ports.
  wire ack_room = other_room[ack_peer];
  wire ice_room = ice_state ? peer_room[ice_index] : other_room[ice_index];
  wire ece_room = other_room[ece_index];

  // The two credit ports take turns only while both can go, so a port that
  // waits for room never blocks the other
  wire ice_go = ice_valid && !ice_hold && !ice_behind && (!ice_keep || ice_room);
  wire ece_go = ece_valid && !ece_behind && (!ece_keep || ece_room);

  always @(*) begin
    sel_done = done_entry_due && done_room;
    sel_ack = !sel_done && ack_any && ack_room;
    sel_ice = !sel_done && !sel_ack && ice_go && (!ece_go || !turn_reg);
    sel_ece = !sel_done && !sel_ack && ece_go && !sel_ice;
    ent_valid = 1'b0;
    ent_peer = {`GSF_NODE_W{1'b0}};
    ent_word = 32'd0;
    if (sel_done) begin
      ent_valid = 1'b1;
      ent_peer  = {{(`GSF_NODE_W - PEER_W) {1'b0}}, done_peer};
      ent_word  = done_word;
    end else if (sel_ack) begin
      ent_valid = 1'b1;
      ent_peer = {{(`GSF_NODE_W - PEER_W) {1'b0}}, ack_peer};
      ent_word = {
        `GSF_ET_MASK_ACK, {`GSF_CLASS_W{1'b0}}, {(26 - MW) {1'b0}}, peer_mask_reg[ack_peer]
      };
    end else if (sel_ice) begin
      ent_valid = ice_keep;
      ent_peer  = ice_peer;
      ent_word  = entry_word(ice_entry);
    end else if (sel_ece) begin
      ent_valid = ece_keep;
      ent_peer  = ece_peer;
      ent_word  = entry_word(ece_entry);
    end
  end

  wire ent_take = ent_valid;
  wire ice_take = sel_ice;
  wire ece_take = sel_ece;

  assign done_entry_take = sel_done;
  assign s_ice_ready = !ice_skid_valid_reg;
  assign s_ece_ready = !ece_skid_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ice_skid_valid_reg <= 1'b0;
      ece_skid_valid_reg <= 1'b0;
      order_reg          <= 1'b0;
    end else begin
      ice_skid_valid_reg <= ice_valid && !ice_take;
      ece_skid_valid_reg <= ece_valid && !ece_take;
      order_reg          <= ice_older;
    end
  end

  always @(posedge clk) begin
    if (!ice_skid_valid_reg) begin
      ice_skid_reg <= s_ice;
    end
    if (!ece_skid_valid_reg) begin
      ece_skid_reg <= s_ece;
    end
  end

  // The STATE cell leaves once the answer for the last class is in
  wire last_class = (ice_entry[`GSF_CE_CLASS] == LAST_CLASS[`GSF_CLASS_W-1:0]);
  wire done_last = (done_word[`GSF_ENT_CLASS] == LAST_CLASS[`GSF_CLASS_W-1:0]);

  assign state_last = sel_ice && ent_take && ice_state && last_class;
  assign state_peer = ice_index;

  always @(posedge clk) begin
    if (!rst_n) begin
      turn_reg <= 1'b0;
    end else if (ice_take || ece_take) begin
      turn_reg <= ice_take;
    end
  end

  wire tx_state = (tx_opcode == `GSF_OP_STATE);

  // Sets in the batch of a peer, until the cell that carries them starts
  always @(posedge clk) begin
    if (!rst_n) begin
      state_open_reg   <= {NODES{1'b0}};
      done_open_reg    <= {NODES{1'b0}};
      done_partial_reg <= 1'b0;
    end else begin
      if (tx_start && tx_state) begin
        state_open_reg[tx_peer] <= 1'b0;
      end
      if (tx_start) begin
        done_open_reg[tx_peer] <= 1'b0;
      end
      if (sel_ice && ent_take && ice_state) begin
        state_open_reg[ice_index] <= 1'b1;
      end
      if (set_drop) begin
        state_open_reg[src] <= 1'b0;
      end
      if (sel_done) begin
        done_open_reg[done_peer] <= 1'b1;
        done_partial_reg         <= !done_last;
      end else if (!done_busy) begin
        done_partial_reg <= 1'b0;
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Cell composition
  // ----------------------------------------------------------------------------
  // A DONE cell due while its relation is in resync again belongs to the
  // earlier resync, so it neither forces a cell nor sets the opcode
  wire [NODES-1:0] done_due = (done_cell_due | done_open_reg) & ~owner_busy;
  wire [NODES-1:0] force_cell = advert_due_reg | freeze_cell_due | done_due | ask_due | state_due
                              | set_blocked | side_blocked;

  // One opcode per cell. A done set or a whole state set in the batch fixes
  // the opcode, as it entered on its turn. Otherwise the next waiting
  // opcode after the peer's last one goes.
  wire [TURNS-1:0] tx_bare = {
    advert_due_reg[tx_peer], ask_due[tx_peer], freeze_cell_due[tx_peer], 2'b00
  };
  wire [2:0] tx_next = turn_after(last_turn_reg[tx_peer], tx_bare);
  reg [2:0] tx_turn;
  integer p_turn;

  always @(*) begin
    tx_turn = TURN_DONE;
    if (done_due[tx_peer]) begin
      tx_opcode = `GSF_OP_DONE;
    end else if (state_due[tx_peer]) begin
      tx_opcode = `GSF_OP_STATE;
      tx_turn   = TURN_STATE;
    end else if (tx_bare == {TURNS{1'b0}}) begin
      tx_opcode = `GSF_OP_NONE;
    end else begin
      tx_turn = tx_next;
      case (tx_next)
        TURN_FREEZE: tx_opcode = `GSF_OP_FREEZE;
        TURN_ASK:    tx_opcode = `GSF_OP_RESYNC_REQ;
        default:     tx_opcode = `GSF_OP_MASK;
      endcase
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (p_turn = 0; p_turn < NODES; p_turn = p_turn + 1) begin
        last_turn_reg[p_turn] <= TURN_MASK;
      end
    end else if (tx_start && (tx_opcode != `GSF_OP_NONE)) begin
      last_turn_reg[tx_peer] <= tx_turn;
    end
  end

  wire [31:0] tx_word0 = {
    7'd0, tx_state && tx_held, tx_state ? tx_held_epoch : {EW{1'b0}}, tx_own_epoch, tx_fwd_epoch
  };

  gsf_peer_tx #(
      .NODES  (NODES),
      .CLASSES(CLASSES)
  ) u_tx (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_enable       (cfg_enable),
      .cfg_ctrl_gap     (cfg_ctrl_gap),
      .ent_write        (ent_take),
      .ent_set          (sel_ice && ice_state),
      .ent_peer         (ent_peer),
      .ent_word         (ent_word),
      .peer_room        (peer_room),
      .set_room         (set_room),
      .side_room        (side_room),
      .force_cell       (force_cell),
      .hold_peer        (hold_peer),
      .peer_present     (cfg_peer_present),
      .start            (tx_start),
      .start_peer       (tx_peer),
      .start_opcode     (tx_opcode),
      .start_word0      (tx_word0),
      .start_mask       (local_mask),
      .start_grant_stale(owner_busy[tx_peer]),
      .cpool_valid      (cpool_valid),
      .cpool_slot       (cpool_slot),
      .cpool_pop        (cpool_pop),
      .buf_wr_valid     (buf_wr_valid),
      .buf_wr_ready     (buf_wr_ready),
      .buf_wr_slot      (buf_wr_slot),
      .buf_wr_half      (buf_wr_half),
      .buf_wr_data      (buf_wr_data),
      .m_cell_valid     (m_cell_valid),
      .m_cell_ready     (m_cell_ready),
      .m_cell_desc      (m_cell_desc),
      .spray_held       (spray_held),
      .spray_discard    (spray_discard),
      .ev_ctrl_tx       (ev_ctrl_tx),
      .ev_request       (ev_request),
      .ev_return        (ev_return),
      .ev_grant         (ev_grant),
      .ecc_corr         (ecc_corr),
      .ecc_uncorr       (ecc_uncorr)
  );


  // ----------------------------------------------------------------------------
  // Plane masks and their acknowledgement
  // ----------------------------------------------------------------------------
  wire mask_changed = (local_mask != last_mask_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      for (p_seq = 0; p_seq < NODES; p_seq = p_seq + 1) begin
        peer_mask_reg[p_seq]  <= ALL_PLANES;
        acked_mask_reg[p_seq] <= {MW{1'b0}};
      end
      ack_due_reg    <= {NODES{1'b0}};
      advert_due_reg <= {NODES{1'b0}};
      last_mask_reg  <= {MW{1'b0}};
    end else begin
      last_mask_reg <= local_mask;
      if (mask_changed) begin
        advert_due_reg <= cfg_peer_present;
      end
      for (p_seq = 0; p_seq < NODES; p_seq = p_seq + 1) begin
        if (tick && cfg_peer_present[p_seq] && (acked_mask_reg[p_seq] != local_mask)) begin
          advert_due_reg[p_seq] <= 1'b1;
        end
      end
      if (tx_start && (tx_opcode == `GSF_OP_MASK)) begin
        advert_due_reg[tx_peer] <= 1'b0;
      end
      if (sel_ack && ack_room) begin
        ack_due_reg[ack_peer] <= 1'b0;
      end
      if (header_take) begin
        peer_mask_reg[src] <= item_mask;
        if (item_opcode == `GSF_OP_MASK) begin
          ack_due_reg[src] <= 1'b1;
        end
      end
      if (ack_take) begin
        acked_mask_reg[src] <= ack_mask;
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Status
  // ----------------------------------------------------------------------------
  reg all_acked;

  always @(*) begin
    all_acked = 1'b1;
    for (p_acked = 0; p_acked < NODES; p_acked = p_acked + 1) begin
      if (cfg_peer_present[p_acked] && (acked_mask_reg[p_acked] != local_mask)) begin
        all_acked = 1'b0;
      end
    end
  end

  genvar g;

  generate
    for (g = 0; g < NODES; g = g + 1) begin : gen_status
      assign peer_mask[g*MW+:MW] = peer_mask_reg[g];
    end
  endgenerate

  // The acknowledgement leaves from a flop and so follows local_mask one
  // cycle late. The register file holds it low in the cycle after a mask
  // change.
  reg mask_acked_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      mask_acked_reg <= 1'b0;
    end else begin
      mask_acked_reg <= all_acked && !mask_changed;
    end
  end

  assign mask_acked = mask_acked_reg;

endmodule
