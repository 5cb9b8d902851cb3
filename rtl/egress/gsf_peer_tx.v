// ============================================================================
// gsf_peer_tx.v
// Per-peer entry batching and control cell composition
// ============================================================================
`include "gsf_defs.vh"

module gsf_peer_tx #(
    parameter NODES   = 16,
    parameter CLASSES = 4
) (
    input wire       clk,
    input wire       rst_n,
    input wire       cfg_enable,
    input wire [7:0] cfg_ctrl_gap,

    // Entry words into the batches
    input  wire                   ent_write,
    input  wire                   ent_set,
    input  wire [`GSF_NODE_W-1:0] ent_peer,
    input  wire [           31:0] ent_word,
    output wire [      NODES-1:0] peer_room,
    output wire [      NODES-1:0] set_room,
    output wire [      NODES-1:0] side_room,

    // Cell contents supplied by the controller for the peer being started
    input  wire [                          NODES-1:0] force_cell,
    input  wire [                          NODES-1:0] hold_peer,
    input  wire [                          NODES-1:0] peer_present,
    output wire                                       start,
    output wire [(NODES > 1 ? $clog2(NODES) : 1)-1:0] start_peer,
    input  wire [                                2:0] start_opcode,
    input  wire [                               31:0] start_word0,
    input  wire [                    `GSF_MASK_W-1:0] start_mask,
    input  wire                                       start_grant_stale,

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

    // Cells and credit entries handed to a link
    output wire ev_ctrl_tx,
    output wire ev_request,
    output wire ev_return,
    output wire ev_grant,

    output wire ecc_corr,
    output wire ecc_uncorr
);

  localparam PEER_W = (NODES > 1) ? $clog2(NODES) : 1;
  localparam integer NODE_COUNT = NODES;
  localparam [`GSF_NODE_W:0] NODE_LIMIT = NODE_COUNT[`GSF_NODE_W:0];
  localparam [3:0] MAX_ENTRIES = `GSF_CTRL_ENTRIES;
  localparam integer SET_LIMIT = `GSF_CTRL_ENTRIES - CLASSES;
  localparam [3:0] SET_ROOM_MAX = SET_LIMIT[3:0];
  localparam integer SET_BASE = 16 - CLASSES;
  localparam [3:0] SET_FIRST = SET_BASE[3:0];
  localparam [3:0] SET_WORDS = CLASSES[3:0];
  localparam HALF_WORDS = 7;
  localparam integer LAST_CLASS = CLASSES - 1;
  localparam RAM_DEPTH = NODES * 16;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_FILL = 3'd1;
  localparam [2:0] ST_WRITE = 3'd2;
  localparam [2:0] ST_DESC = 3'd3;
  localparam [2:0] ST_PICK = 3'd4;

  // ----------------------------------------------------------------------------
  // Batch counts and ages
  // ----------------------------------------------------------------------------
  reg     [       3:0] count_reg                             [0:NODES-1];
  reg     [       7:0] age_reg                               [0:NODES-1];
  reg     [ NODES-1:0] ready_vec;
  reg     [       2:0] state_reg;
  reg     [PEER_W-1:0] peer_reg;
  integer              p_ready;
  integer              p_seq;

  wire    [PEER_W-1:0] ent_index = ent_peer[PEER_W-1:0];
  wire                 ent_take;
  wire    [ NODES-1:0] pick_grant;
  wire    [PEER_W-1:0] pick_index;
  wire                 pick_go;
  wire                 build_active = (state_reg != ST_IDLE);
  wire                 finish;

  assign ent_take = ent_write && ({1'b0, ent_peer} < NODE_LIMIT);

  // Presence and the batch gap are taken from registered copies, so a cell
  // start and the control pool pop depend on no input of the block in the
  // same cycle
  reg [NODES-1:0] present_reg;
  reg [      7:0] gap_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      present_reg <= {NODES{1'b0}};
      gap_reg     <= 8'd0;
    end else begin
      present_reg <= peer_present;
      gap_reg     <= cfg_ctrl_gap;
    end
  end

  // A peer is held while a done set is only partly in its batch. The
  // batcher keeps room for the rest of the set, so a held batch never holds
  // 13 entries.
  always @(*) begin
    for (p_ready = 0; p_ready < NODES; p_ready = p_ready + 1) begin
      ready_vec[p_ready] = present_reg[p_ready] && !hold_peer[p_ready]
          && ((count_reg[p_ready] == MAX_ENTRIES) || force_cell[p_ready]
              || ((count_reg[p_ready] != 4'd0) && (age_reg[p_ready] >= gap_reg)));
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (p_seq = 0; p_seq < NODES; p_seq = p_seq + 1) begin
        count_reg[p_seq] <= 4'd0;
        age_reg[p_seq]   <= 8'd0;
      end
    end else begin
      for (p_seq = 0; p_seq < NODES; p_seq = p_seq + 1) begin
        if (finish && (peer_reg == p_seq[PEER_W-1:0])) begin
          count_reg[p_seq] <= 4'd0;
          age_reg[p_seq]   <= 8'd0;
        end else if (ent_take && !ent_set && (ent_index == p_seq[PEER_W-1:0])) begin
          count_reg[p_seq] <= count_reg[p_seq] + 4'd1;
        end else if ((count_reg[p_seq] != 4'd0) && (age_reg[p_seq] != 8'hFF)) begin
          age_reg[p_seq] <= age_reg[p_seq] + 8'd1;
        end
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Peer choice
  // ----------------------------------------------------------------------------
  // Ready peers are registered and the arbiter picks one of them. The picked
  // peer starts in the next cycle only if it is still ready then. Its entries
  // are refused from that cycle on, so its batch and its holds are final when
  // the start is decided. A pick that went stale is dropped and the arbiter
  // runs again.
  reg [NODES-1:0] ready_reg;
  reg opened_reg;
  reg pool_valid_reg;
  wire start_go;

  wire [NODES-1:0] building = build_active ? ({{(NODES - 1) {1'b0}}, 1'b1} << peer_reg)
                                           : {NODES{1'b0}};

  // Room per peer, from flops alone, so that the batcher can check each
  // candidate entry beside its choice
  reg [NODES-1:0] not_full;
  reg [NODES-1:0] whole_set_fits;
  reg [NODES-1:0] beside_set;
  integer p_room;

  always @(*) begin
    for (p_room = 0; p_room < NODES; p_room = p_room + 1) begin
      not_full[p_room]       = (count_reg[p_room] != MAX_ENTRIES);
      whole_set_fits[p_room] = (count_reg[p_room] <= SET_ROOM_MAX);
      beside_set[p_room]     = (count_reg[p_room] < SET_ROOM_MAX);
    end
  end

  assign peer_room = not_full & ~building;
  assign set_room  = whole_set_fits;
  assign side_room = beside_set;

  // Cells start after the first CTRL.ENABLE and carry on while it is low,
  // so a resync in progress when the enable is cleared still completes
  always @(posedge clk) begin
    if (!rst_n) begin
      ready_reg      <= {NODES{1'b0}};
      opened_reg     <= 1'b0;
      pool_valid_reg <= 1'b0;
    end else begin
      ready_reg      <= ready_vec & ~building;
      pool_valid_reg <= cpool_valid && !cpool_pop;
      if (cfg_enable) begin
        opened_reg <= 1'b1;
      end
    end
  end

  wire count_busy;

  assign pick_go = !build_active && opened_reg && cpool_valid && (ready_reg != {NODES{1'b0}})
      && !count_busy;

  gsf_rr_arb #(
      .N(NODES)
  ) u_pick (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (ready_reg),
      .grant    (pick_grant),
      .grant_idx(pick_index),
      .accept   (pick_go)
  );

  // Only this unit pops the control pool, so a slot seen in the cycle before
  // is still there. The pool picks among its free slots afresh when one is
  // returned, so the pop must fall in the cycle that takes the slot. The
  // readiness of the picked peer is taken as an AND-OR over the one-hot
  // building vector, from flops alone.
  wire picked_ready = |(ready_vec & building);

  assign start_go   = (state_reg == ST_PICK) && picked_ready && pool_valid_reg;
  assign start      = start_go;
  assign start_peer = peer_reg;
  assign cpool_pop  = start_go;

  // ----------------------------------------------------------------------------
  // Entry RAM
  // ----------------------------------------------------------------------------
  reg  [ 3:0] word_reg;
  reg  [ 3:0] entries_reg;
  reg  [ 2:0] opcode_reg;
  wire        ram_rd_req;
  wire        issue;
  wire        ram_rvalid;
  wire [31:0] ram_rdata;
  wire        ram_rd_corr;
  wire        ram_rd_uncorr;

  // Word w of the payload holds entry w - 1. A state cell reads its set
  // first, from the top words of the peer's batch, and then wraps to the
  // other entries at word 0.
  wire        set_cell = (opcode_reg == `GSF_OP_STATE);
  wire [ 3:0] entry_index = word_reg - 4'd1;
  wire [ 3:0] rd_offset = set_cell ? SET_FIRST - 4'd1 : 4'hF;
  wire [ 3:0] rd_word = word_reg + rd_offset;
  assign ram_rd_req = issue && (word_reg != 4'd0) && (entry_index < entries_reg);

  // The entry word is written a cycle after its batch count moves, from
  // registers, so the choice of entry and the SECDED encoder are not in one
  // cycle. The count then already includes the entry, so its word is the
  // one below the count. A state entry goes to the set word of its class
  // and leaves the count alone. No read can reach that word in the write's
  // cycle, because a peer's cell reads its first entry three cycles after
  // the pick, and entries for the picked peer are refused from the pick on.
  reg              wr_valid_reg;
  reg [PEER_W-1:0] wr_peer_reg;
  reg [      31:0] wr_word_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_valid_reg <= 1'b0;
    end else begin
      wr_valid_reg <= ent_take;
    end
  end

  always @(posedge clk) begin
    if (ent_take) begin
      wr_peer_reg <= ent_index;
      wr_word_reg <= ent_word;
    end
  end

  // The count is selected as an AND-OR over the peers, not by indexing,
  // because synthesis copies a register that indexes the count array
  reg     [3:0] wr_count;
  integer       p_write;

  always @(*) begin
    wr_count = 4'd0;
    for (p_write = 0; p_write < NODES; p_write = p_write + 1) begin
      wr_count = wr_count | ({4{wr_peer_reg == p_write[PEER_W-1:0]}} & count_reg[p_write]);
    end
  end

  wire [`GSF_CLASS_W-1:0] wr_class = wr_word_reg[`GSF_ENT_CLASS];
  wire wr_set = (wr_word_reg[`GSF_ENT_TYPE] == `GSF_ET_STATE);
  wire [3:0] wr_entry = wr_set ? SET_FIRST + {1'b0, wr_class} : wr_count - 4'd1;

  gsf_ram_2p #(
      .DEPTH (RAM_DEPTH),
      .DATA_W(32)
  ) u_entry_ram (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd_req       (ram_rd_req),
      .rd_addr      ({peer_reg, rd_word}),
      .rvalid       (ram_rvalid),
      .rdata        (ram_rdata),
      .rd_err_corr  (ram_rd_corr),
      .rd_err_uncorr(ram_rd_uncorr),
      .wr_req       (wr_valid_reg),
      .wr_addr      ({wr_peer_reg, wr_entry}),
      .wr_data      (wr_word_reg),
      .scrub_en     (1'b0),
      .err_corr     (ecc_corr),
      .err_uncorr   (ecc_uncorr)
  );

  // ----------------------------------------------------------------------------
  // Cell build
  // ----------------------------------------------------------------------------
  reg [PEER_W-1:0] dest_reg;
  reg [31:0] word0_reg;
  reg [`GSF_MASK_W-1:0] mask_reg;
  reg [`GSF_SLOT_W-1:0] slot_reg;
  reg [`GSF_HALF_W-1:0] half_reg;
  reg [15:0] crc_reg;
  reg half_sel_reg;
  reg capture_reg;
  reg capture_ram_reg;
  reg [2:0] filled_reg;
  reg grant_stale_reg;
  wire [15:0] crc_next;
  wire first_word = (filled_reg == 3'd0) && !half_sel_reg;

  // An entry word read with an uncorrectable error goes out empty, which the
  // receiver ignores. Refresh and resync retries repair the lost entry.
  // Grants are emptied in the same way when their relation was in resync as
  // the cell started, because they were made before the resync, and so are
  // done entries in a cell of another opcode, which belong to an earlier
  // resync. Grant and done are the two entry types that end in 2'b10.
  // A grant ahead of the last done entry of a DONE cell is emptied too.
  // It entered while the DONE sequence ran, which a repair resend does with
  // the relation idle, and the source zeroes its balance at the done entry.
  reg done_passed_reg;
  wire [2:0] ram_type = ram_rdata[`GSF_ENT_TYPE];
  wire done_cell = (opcode_reg == `GSF_OP_DONE);
  wire grant_stale = grant_stale_reg || (done_cell && !done_passed_reg);
  wire ram_stale = (ram_type[1:0] == 2'b10) && (ram_type[2] ? !done_cell : grant_stale);
  wire ram_done_last = capture_ram_reg && !ram_rd_uncorr && (ram_type == `GSF_ET_DONE)
                     && (ram_rdata[`GSF_ENT_CLASS] == LAST_CLASS[`GSF_CLASS_W-1:0]);
  wire [31:0] ram_word = (ram_rd_uncorr || ram_stale) ? 32'd0 : ram_rdata;
  wire [31:0] capture_word = capture_ram_reg ? ram_word : first_word ? word0_reg : 32'd0;
  assign issue = (state_reg == ST_FILL) && (word_reg != (half_sel_reg ? 4'd14 : 4'd7));

  // The CRC takes each word at the next capture, from the top of the half
  // register, and the last word as the second half is written, to keep the
  // SECDED decode and the CRC out of one cycle
  wire crc_step = (capture_reg && !first_word)
                || ((state_reg == ST_WRITE) && half_sel_reg && buf_wr_ready);

  gsf_crc16 #(
      .DATA_W(32)
  ) u_crc (
      .crc_in (crc_reg),
      .data   (half_reg[`GSF_HALF_W-1-:32]),
      .crc_out(crc_next)
  );

  assign finish = (state_reg == ST_DESC) && m_cell_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg       <= ST_IDLE;
      capture_reg     <= 1'b0;
      capture_ram_reg <= 1'b0;
      half_sel_reg    <= 1'b0;
      filled_reg      <= 3'd0;
      word_reg        <= 4'd0;
    end else begin
      capture_reg     <= issue;
      capture_ram_reg <= ram_rd_req;
      if (capture_reg) begin
        filled_reg <= filled_reg + 3'd1;
      end
      if (issue) begin
        word_reg <= word_reg + 4'd1;
      end
      case (state_reg)
        ST_IDLE: begin
          if (pick_go) begin
            state_reg <= ST_PICK;
          end
        end
        ST_PICK: begin
          if (!picked_ready) begin
            state_reg <= ST_IDLE;
          end else if (pool_valid_reg) begin
            state_reg    <= ST_FILL;
            half_sel_reg <= 1'b0;
            filled_reg   <= 3'd0;
            word_reg     <= 4'd0;
          end
        end
        ST_FILL: begin
          if (capture_reg && (filled_reg == HALF_WORDS - 1)) begin
            state_reg <= ST_WRITE;
          end
        end
        ST_WRITE: begin
          if (buf_wr_ready) begin
            filled_reg <= 3'd0;
            if (half_sel_reg) begin
              state_reg <= ST_DESC;
            end else begin
              state_reg    <= ST_FILL;
              half_sel_reg <= 1'b1;
            end
          end
        end
        ST_DESC: begin
          if (m_cell_ready) begin
            state_reg <= ST_IDLE;
          end
        end
        default: state_reg <= ST_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      done_passed_reg <= 1'b0;
    end else if (start_go) begin
      done_passed_reg <= 1'b0;
    end else if (ram_done_last) begin
      done_passed_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (pick_go) begin
      peer_reg <= pick_index;
    end
    if (start_go) begin
      entries_reg     <= count_reg[peer_reg] + ((start_opcode == `GSF_OP_STATE) ? SET_WORDS : 4'd0);
      opcode_reg      <= start_opcode;
      grant_stale_reg <= start_grant_stale;
      dest_reg        <= peer_reg;
      word0_reg       <= start_word0;
      mask_reg        <= start_mask;
      slot_reg        <= cpool_slot;
      crc_reg         <= `GSF_CRC16_INIT;
    end else if (crc_step) begin
      crc_reg <= crc_next;
    end
    if (capture_reg) begin
      half_reg <= {capture_word, half_reg[`GSF_HALF_W-1:32]};
    end
  end

  assign buf_wr_valid = (state_reg == ST_WRITE);
  assign buf_wr_slot  = slot_reg;
  assign buf_wr_half  = half_sel_reg;
  assign buf_wr_data  = half_reg;

  // ----------------------------------------------------------------------------
  // Descriptor
  // ----------------------------------------------------------------------------
  // The destination comes from its own copy of peer_reg, which drives every
  // per-peer select of the unit
  reg [`GSF_IDESC_W-1:0] desc;

  always @(*) begin
    desc                = {`GSF_IDESC_W{1'b0}};
    desc[`GSF_ID_SLOT]  = slot_reg;
    desc[`GSF_ID_DEST]  = {{(`GSF_NODE_W - PEER_W) {1'b0}}, dest_reg};
    desc[`GSF_ID_CLASS] = opcode_reg;
    desc[`GSF_ID_FSEQ]  = {{(`GSF_FSEQ_W - `GSF_MASK_W) {1'b0}}, mask_reg};
    desc[`GSF_ID_POS]   = 2'b11;
    desc[`GSF_ID_BCNT]  = {2'b00, entries_reg};
    desc[`GSF_ID_CRC]   = crc_reg;
    desc[`GSF_ID_CTRL]  = 1'b1;
  end

  assign m_cell_valid = (state_reg == ST_DESC);
  assign m_cell_desc  = desc;

  // ----------------------------------------------------------------------------
  // Cells and entries sent
  // ----------------------------------------------------------------------------
  // The counts of a cell are held while the spray unit holds the cell and
  // are then reported one a cycle, or dropped if the cell is discarded. No
  // cell is picked until they are gone, so only one cell is ever counted.
  wire       ram_sent = capture_ram_reg && !ram_rd_uncorr;
  reg        cell_left_reg;
  reg  [3:0] request_left_reg;
  reg  [3:0] return_left_reg;
  reg  [3:0] grant_left_reg;
  reg        report_reg;

  wire       report_cell = report_reg && cell_left_reg;
  wire       report_request = report_reg && (request_left_reg != 4'd0);
  wire       report_return = report_reg && (return_left_reg != 4'd0);
  wire       report_grant = report_reg && (grant_left_reg != 4'd0);

  assign count_busy = spray_held || cell_left_reg || (request_left_reg != 4'd0)
      || (return_left_reg != 4'd0) || (grant_left_reg != 4'd0);

  always @(posedge clk) begin
    if (!rst_n) begin
      report_reg <= 1'b0;
    end else begin
      report_reg <= (state_reg == ST_IDLE) && !spray_held;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      cell_left_reg    <= 1'b0;
      request_left_reg <= 4'd0;
      return_left_reg  <= 4'd0;
      grant_left_reg   <= 4'd0;
    end else if (spray_discard) begin
      cell_left_reg    <= 1'b0;
      request_left_reg <= 4'd0;
      return_left_reg  <= 4'd0;
      grant_left_reg   <= 4'd0;
    end else begin
      if (finish) begin
        cell_left_reg <= 1'b1;
      end else if (report_cell) begin
        cell_left_reg <= 1'b0;
      end
      if (ram_sent && (ram_type == `GSF_ET_REQUEST)) begin
        request_left_reg <= request_left_reg + 4'd1;
      end else if (report_request) begin
        request_left_reg <= request_left_reg - 4'd1;
      end
      if (ram_sent && (ram_type == `GSF_ET_RETURN)) begin
        return_left_reg <= return_left_reg + 4'd1;
      end else if (report_return) begin
        return_left_reg <= return_left_reg - 4'd1;
      end
      if (ram_sent && (ram_type == `GSF_ET_GRANT) && !grant_stale) begin
        grant_left_reg <= grant_left_reg + 4'd1;
      end else if (report_grant) begin
        grant_left_reg <= grant_left_reg - 4'd1;
      end
    end
  end

  assign ev_ctrl_tx = report_cell;
  assign ev_request = report_request;
  assign ev_return  = report_return;
  assign ev_grant   = report_grant;

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, pick_grant, ram_rvalid, ram_rd_corr};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
