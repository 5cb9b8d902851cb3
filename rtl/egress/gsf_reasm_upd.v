// ============================================================================
// gsf_reasm_upd.v
// Reassembly state pipeline and packet decisions
// ============================================================================
`include "gsf_defs.vh"

module gsf_reasm_upd #(
    parameter FLOWS    = 64,
    parameter FLOW_W   = 6,
    parameter CLASS_IW = 2
) (
    input wire clk,
    input wire rst_n,
    input wire scrub_en,

    // State RAM clear after reset
    input wire              init_valid,
    input wire [FLOW_W-1:0] init_flow,

    // Operations {bad, cell CRC, drop, release descriptor}
    input  wire                                 s_op_valid,
    input  wire [`GSF_RDESC_W+`GSF_CRC32_W+1:0] s_op_data,
    output wire                                 s_op_pop,

    // Chain write into the egress link RAM, always taken
    output wire                   chain_valid,
    output wire [`GSF_SLOT_W-1:0] chain_slot,
    output wire [`GSF_SLOT_W-1:0] chain_next,
    output wire [`GSF_BCNT_W-1:0] chain_obytes,
    output wire                   chain_eop,
    output wire [     FLOW_W-1:0] chain_flow,

    // Completed packets
    output wire                   m_splice_valid,
    input  wire                   m_splice_ready,
    output wire [`GSF_SLOT_W-1:0] m_splice_head,
    output wire [`GSF_SLOT_W-1:0] m_splice_tail,
    output wire [            7:0] m_splice_cells,
    output wire [`GSF_BCNT_W-1:0] m_splice_obytes,
    output wire                   m_splice_eop,
    output wire [     FLOW_W-1:0] m_splice_flow,

    // Chains to discard
    output wire                   m_disc_valid,
    input  wire                   m_disc_ready,
    output wire [`GSF_SLOT_W-1:0] m_disc_head,
    output wire [            7:0] m_disc_cells,

    // Events and errors
    output wire ev_crc_bad,
    output wire ev_incomplete,
    output wire ev_headless,
    output wire ecc_corr,
    output wire ecc_uncorr,
    output wire ecc_repair
);

  // ----------------------------------------------------------------------------
  // Sizes and fields
  // ----------------------------------------------------------------------------
  localparam NODE_IW = FLOW_W - CLASS_IW;
  localparam SW = `GSF_SLOT_W;
  localparam BW = `GSF_BCNT_W;
  localparam RDW = `GSF_RDESC_W;
  localparam CRC_W = `GSF_CRC32_W;
  localparam OP_W = RDW + CRC_W + 2;
  localparam CELL_BITS = `GSF_PAYLOAD_W;

  // Reassembly word {state, cells, advanced CRC, tail, head}
  localparam CNT_W = 8;
  localparam RS_HEAD_LSB = 0;
  localparam RS_TAIL_LSB = SW;
  localparam RS_CRC_LSB = 2 * SW;
  localparam RS_CNT_LSB = RS_CRC_LSB + CRC_W;
  localparam RS_STATE_LSB = RS_CNT_LSB + CNT_W;
  localparam RS_W = RS_STATE_LSB + 2;

  // A tainted packet is open but had an uncorrectable read
  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_OPEN = 2'd1;
  localparam [1:0] ST_DROP = 2'd2;
  localparam [1:0] ST_TAINT = 2'd3;

  localparam SPLICE_W = 2 * SW + CNT_W + BW + 1 + FLOW_W;
  localparam DISC_W = SW + CNT_W;
  localparam JOB_DEPTH = 8;
  localparam JOB_CW = $clog2(JOB_DEPTH + 1);

  localparam [BW-1:0] CELL_BYTES = `GSF_PAYLOAD_BYTES;
  localparam [BW-1:0] CRC_BYTES = 4;
  localparam [CNT_W-1:0] CNT_ONE = 1;
  localparam [CNT_W-1:0] MAX_CELLS = `GSF_PKT_MAX_CELLS;
  localparam [CRC_W-1:0] POLY = 32'hEDB8_8320;
  localparam [JOB_CW:0] JOB_LIMIT = JOB_DEPTH;

  // ----------------------------------------------------------------------------
  // CRC constants
  // ----------------------------------------------------------------------------
  function [CRC_W-1:0] crc_step;
    input [CRC_W-1:0] value;
    begin
      crc_step = value[0] ? ((value >> 1) ^ POLY) : (value >> 1);
    end
  endfunction

  // Row j holds the register bits that feed bit j after one cell of zeros
  function [CRC_W*CRC_W-1:0] advance_rows;
    input integer unused;
    integer column;
    integer step;
    integer row;
    reg [CRC_W-1:0] value;
    begin
      advance_rows = {CRC_W * CRC_W{1'b0}};
      for (column = 0; column < CRC_W; column = column + 1) begin
        value = {CRC_W{1'b0}};
        value[column] = 1'b1;
        for (step = 0; step < CELL_BITS; step = step + 1) begin
          value = crc_step(value);
        end
        for (row = 0; row < CRC_W; row = row + 1) begin
          advance_rows[row*CRC_W+column] = value[row];
        end
      end
    end
  endfunction

  function [CRC_W-1:0] init_advanced;
    input integer unused;
    integer step;
    begin
      init_advanced = `GSF_CRC32_INIT;
      for (step = 0; step < CELL_BITS; step = step + 1) begin
        init_advanced = crc_step(init_advanced);
      end
    end
  endfunction

  // Register value expected after a last cell of each byte count: the
  // residue carried through the zero bytes that pad the cell
  function [64*CRC_W-1:0] residue_table;
    input integer unused;
    integer count;
    integer step;
    reg [CRC_W-1:0] value;
    begin
      residue_table = {64 * CRC_W{1'b0}};
      value = `GSF_CRC32_RESIDUE;
      for (count = `GSF_PAYLOAD_BYTES; count >= 0; count = count - 1) begin
        residue_table[count*CRC_W+:CRC_W] = value;
        for (step = 0; step < 8; step = step + 1) begin
          value = crc_step(value);
        end
      end
    end
  endfunction

  localparam [CRC_W*CRC_W-1:0] ADVANCE_ROWS = advance_rows(0);
  localparam [CRC_W-1:0] FIRST_BASE = init_advanced(0);
  localparam [64*CRC_W-1:0] RESIDUES = residue_table(0);

  // Counts one and two cells short of MAX_CELLS
  localparam [CNT_W-1:0] FULL_CELLS = MAX_CELLS - 8'd1;
  localparam [CNT_W-1:0] NEAR_CELLS = MAX_CELLS - 8'd2;

  // ----------------------------------------------------------------------------
  // Issue
  // ----------------------------------------------------------------------------
  reg               p1_valid_reg;
  reg  [  OP_W-1:0] p1_op_reg;
  reg               p2_valid_reg;
  reg  [  OP_W-1:0] p2_op_reg;
  reg  [  RS_W-1:0] p2_word_reg;
  reg               p2_bcnt_ok_reg;
  reg               p2_crc_hit_reg;
  reg               p2_full_reg;
  reg               p3_valid_reg;
  reg  [FLOW_W-1:0] p3_flow_reg;
  reg  [  RS_W-1:0] p3_word_reg;
  wire [  RS_W-1:0] new_word;

  reg               chain_valid_reg;
  reg  [    SW-1:0] chain_slot_reg;
  reg  [    SW-1:0] chain_next_reg;
  reg  [    BW-1:0] chain_obytes_reg;
  reg               chain_eop_reg;
  reg               splice_go_reg;
  reg  [    SW-1:0] splice_head_reg;
  reg  [ CNT_W-1:0] splice_cells_reg;
  reg  [    BW-1:0] splice_obytes_reg;
  reg               splice_eop_reg;
  reg               disc_go_reg;
  reg  [    SW-1:0] disc_head_reg;
  reg  [ CNT_W-1:0] disc_cells_reg;
  reg               ev_crc_bad_reg;
  reg               ev_incomplete_reg;
  reg               ev_headless_reg;

  wire [JOB_CW-1:0] splice_count;
  wire [JOB_CW-1:0] disc_count;
  wire              splice_pop = m_splice_valid && m_splice_ready;
  wire              disc_pop = m_disc_valid && m_disc_ready;

  // Wire fields are wider than the flow index in the small build
  /* verilator lint_off UNUSEDSIGNAL */
  function [FLOW_W-1:0] op_flow;
    input [OP_W-1:0] op;
    reg [ `GSF_NODE_W-1:0] src;
    reg [`GSF_CLASS_W-1:0] class_field;
    begin
      src         = op[`GSF_RD_SRC];
      class_field = op[`GSF_RD_CLASS];
      op_flow     = {src[NODE_IW-1:0], class_field[CLASS_IW-1:0]};
    end
  endfunction

  // Cells that may still splice: the last cells in flight
  function op_ends;
    input valid;
    input [OP_W-1:0] op;
    reg [1:0] pos;
    begin
      pos     = op[`GSF_RD_POS];
      op_ends = valid && !op[RDW] && !op[`GSF_RD_LOST] && pos[`GSF_POS_LAST];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Every operation in flight may push one job of each kind, so one issues
  // only while the job FIFOs hold room for all of them
  wire [JOB_CW:0] splice_claim = {1'b0, splice_count} + {{JOB_CW{1'b0}}, op_ends(
      p1_valid_reg, p1_op_reg
  )} + {{JOB_CW{1'b0}}, op_ends(
      p2_valid_reg, p2_op_reg
  )} + {{JOB_CW{1'b0}}, splice_go_reg};
  wire [JOB_CW:0] disc_claim = {1'b0, disc_count} + {{JOB_CW{1'b0}}, p1_valid_reg} +
                               {{JOB_CW{1'b0}}, p2_valid_reg} + {{JOB_CW{1'b0}}, disc_go_reg};
  wire splice_room = splice_claim < JOB_LIMIT + {{JOB_CW{1'b0}}, splice_pop};
  wire disc_room = disc_claim < JOB_LIMIT + {{JOB_CW{1'b0}}, disc_pop};

  assign s_op_pop = !init_valid && s_op_valid && splice_room && disc_room;

  // ----------------------------------------------------------------------------
  // State RAM, read at issue and written back two cycles later
  // ----------------------------------------------------------------------------
  wire [FLOW_W-1:0] issue_flow = op_flow(s_op_data);
  wire [FLOW_W-1:0] p1_flow = op_flow(p1_op_reg);
  wire [FLOW_W-1:0] p2_flow = op_flow(p2_op_reg);
  /* verilator lint_off UNUSEDSIGNAL */
  wire              rs_rvalid;
  wire              rs_rd_corr;
  wire              rs_rd_uncorr;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [  RS_W-1:0] rs_rdata;

  gsf_ram_mirror_2p #(
      .DEPTH (FLOWS),
      .DATA_W(RS_W)
  ) u_state_ram (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd_req       (s_op_pop),
      .rd_addr      (issue_flow),
      .rvalid       (rs_rvalid),
      .rdata        (rs_rdata),
      .rd_err_corr  (rs_rd_corr),
      .rd_err_uncorr(rs_rd_uncorr),
      .wr_req       (init_valid || p2_valid_reg),
      .wr_addr      (init_valid ? init_flow : p2_flow),
      .wr_data      (init_valid ? {RS_W{1'b0}} : new_word),
      .scrub_en     (scrub_en),
      .err_corr     (ecc_corr),
      .err_uncorr   (ecc_uncorr),
      .err_repair   (ecc_repair)
  );

  // The word read for P1 misses the write of P2 in this cycle and, as a
  // read beside a write of its address, the one P3 made in the last cycle
  wire forward_p2 = p2_valid_reg && (p2_flow == p1_flow);
  wire forward_p3 = p3_valid_reg && (p3_flow_reg == p1_flow);
  wire [RS_W-1:0] p1_word = forward_p2 ? new_word : forward_p3 ? p3_word_reg : rs_rdata;

  always @(posedge clk) begin
    if (!rst_n) begin
      p1_valid_reg <= 1'b0;
      p2_valid_reg <= 1'b0;
      p3_valid_reg <= 1'b0;
    end else begin
      p1_valid_reg <= s_op_pop;
      p2_valid_reg <= p1_valid_reg;
      p3_valid_reg <= p2_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (s_op_pop) begin
      p1_op_reg <= s_op_data;
    end
    if (p1_valid_reg) begin
      p2_op_reg   <= p1_op_reg;
      p2_word_reg <= p1_word;
    end
    if (p2_valid_reg) begin
      p3_flow_reg <= p2_flow;
      p3_word_reg <= new_word;
    end
  end

  // ----------------------------------------------------------------------------
  // Packet decisions
  // ----------------------------------------------------------------------------
  wire    [   SW-1:0] op_slot = p2_op_reg[`GSF_RD_SLOT];
  wire    [   BW-1:0] op_bcnt = p2_op_reg[`GSF_RD_BCNT];
  wire    [      1:0] op_pos = p2_op_reg[`GSF_RD_POS];
  wire                op_first = op_pos[`GSF_POS_FIRST];
  wire                op_last = op_pos[`GSF_POS_LAST];
  wire                op_lost = p2_op_reg[`GSF_RD_LOST];
  wire                op_drop = p2_op_reg[RDW];
  wire    [CRC_W-1:0] op_cell_crc = p2_op_reg[RDW+1+:CRC_W];
  wire                op_bad = p2_op_reg[OP_W-1];

  wire    [   SW-1:0] old_head = p2_word_reg[RS_HEAD_LSB+:SW];
  wire    [   SW-1:0] old_tail = p2_word_reg[RS_TAIL_LSB+:SW];
  wire    [CRC_W-1:0] old_crc = p2_word_reg[RS_CRC_LSB+:CRC_W];
  wire    [CNT_W-1:0] old_cells = p2_word_reg[RS_CNT_LSB+:CNT_W];
  wire    [      1:0] old_state = p2_word_reg[RS_STATE_LSB+:2];
  wire                is_open = old_state[0];
  wire                is_idle = (old_state == ST_IDLE);
  wire                is_drop = (old_state == ST_DROP);
  wire                tainted = op_bad || (!op_first && (old_state == ST_TAINT));
  wire    [CNT_W-1:0] cells_more = old_cells + CNT_ONE;

  // The word keeps its running CRC already carried over one cell of zeros.
  // The end check then needs no advance, and the advance for the next cell
  // runs beside the decisions instead of ahead of them.
  wire    [CRC_W-1:0] crc_next = (op_first ? FIRST_BASE : old_crc) ^ op_cell_crc;
  reg     [CRC_W-1:0] crc_advanced;
  integer             row;
  always @(*) begin
    for (row = 0; row < CRC_W; row = row + 1) begin
      crc_advanced[row] = ^(crc_next & ADVANCE_ROWS[row*CRC_W+:CRC_W]);
    end
  end

  wire bcnt_ok = p2_bcnt_ok_reg;
  wire good_end = op_last && bcnt_ok && !tainted && p2_crc_hit_reg;

  // Output bytes once the CRC is stripped, which can reach back one cell
  wire [BW-1:0] tail_obytes = (op_last && (op_bcnt < CRC_BYTES)) ?
                              CELL_BYTES - CRC_BYTES + op_bcnt : CELL_BYTES;
  wire tail_eop = op_last && (op_bcnt <= CRC_BYTES);
  wire [BW-1:0] last_obytes = (op_bcnt > CRC_BYTES) ? op_bcnt - CRC_BYTES : {BW{1'b0}};
  wire last_eop = (op_bcnt > CRC_BYTES);

  wire cell_has_slot = p2_valid_reg && !op_lost && !op_drop;
  wire [1:0] open_state = op_bad ? ST_TAINT : ST_OPEN;

  // A broken first cell after an open packet joins its chain, so one
  // discard job covers both
  wire merge = cell_has_slot && op_first && is_open &&
               ((op_last && !good_end) || (!op_last && !bcnt_ok));

  reg [1:0] new_state;
  reg word_load;
  reg chain_we;
  reg [BW-1:0] chain_obytes_next;
  reg chain_eop_next;
  reg splice_go;
  reg [SW-1:0] splice_head;
  reg [CNT_W-1:0] splice_cells;
  reg disc_go;
  reg [SW-1:0] disc_head;
  reg [CNT_W-1:0] disc_cells;
  reg crc_bad;
  reg incomplete;
  reg headless;

  always @(*) begin
    new_state         = old_state;
    word_load         = 1'b0;
    chain_we          = 1'b0;
    chain_obytes_next = CELL_BYTES;
    chain_eop_next    = 1'b0;
    splice_go         = 1'b0;
    splice_head       = old_head;
    splice_cells      = cells_more;
    disc_go           = 1'b0;
    disc_head         = old_head;
    disc_cells        = old_cells;
    crc_bad           = 1'b0;
    incomplete        = 1'b0;
    headless          = 1'b0;
    // A flow that is discarding stays so, as lost markers of its run can
    // still follow
    if (p2_valid_reg && op_drop) begin
      if (is_open) begin
        disc_go    = 1'b1;
        incomplete = 1'b1;
      end
      if (!is_drop) begin
        new_state = ST_IDLE;
      end
    end else if (p2_valid_reg && op_lost) begin
      if (is_open) begin
        disc_go = 1'b1;
      end
      incomplete = !is_drop;
      new_state  = ST_DROP;
    end else if (merge) begin
      chain_we   = 1'b1;
      disc_go    = 1'b1;
      disc_cells = cells_more;
      incomplete = 1'b1;
      crc_bad    = 1'b1;
      new_state  = op_last ? ST_IDLE : ST_DROP;
    end else if (cell_has_slot && op_first) begin
      if (is_open) begin
        disc_go    = 1'b1;
        incomplete = 1'b1;
      end
      if (op_last) begin
        new_state = ST_IDLE;
        if (good_end) begin
          splice_go    = 1'b1;
          splice_head  = op_slot;
          splice_cells = CNT_ONE;
        end else begin
          disc_go    = 1'b1;
          disc_head  = op_slot;
          disc_cells = CNT_ONE;
          crc_bad    = 1'b1;
        end
      end else if (!bcnt_ok) begin
        disc_go    = 1'b1;
        disc_head  = op_slot;
        disc_cells = CNT_ONE;
        crc_bad    = 1'b1;
        new_state  = ST_DROP;
      end else begin
        new_state = open_state;
        word_load = 1'b1;
      end
    end else if (cell_has_slot && is_open) begin
      chain_we          = 1'b1;
      chain_obytes_next = tail_obytes;
      chain_eop_next    = tail_eop;
      if (op_last) begin
        new_state = ST_IDLE;
        if (good_end) begin
          splice_go = 1'b1;
        end else begin
          disc_go    = 1'b1;
          disc_cells = cells_more;
          crc_bad    = 1'b1;
        end
      end else if (!bcnt_ok || p2_full_reg) begin
        disc_go    = 1'b1;
        disc_cells = cells_more;
        crc_bad    = 1'b1;
        new_state  = ST_DROP;
      end else begin
        new_state = tainted ? ST_TAINT : ST_OPEN;
        word_load = 1'b1;
      end
    end else if (cell_has_slot) begin
      disc_go    = 1'b1;
      disc_head  = op_slot;
      disc_cells = CNT_ONE;
      headless   = is_idle;
      new_state  = op_last ? ST_IDLE : ST_DROP;
    end
  end

  // Open packet fields
  wire [   SW-1:0] new_head = (word_load && op_first) ? op_slot : old_head;
  wire [   SW-1:0] new_tail = word_load ? op_slot : old_tail;
  wire [CNT_W-1:0] new_cells = !word_load ? old_cells : op_first ? CNT_ONE : cells_more;
  wire [CRC_W-1:0] new_crc = word_load ? crc_advanced : old_crc;

  assign new_word = {new_state, new_cells, new_crc, new_tail, new_head};

  // ----------------------------------------------------------------------------
  // Cell checks for P1
  // ----------------------------------------------------------------------------
  // The byte count, CRC and length checks are made in P1 and registered, so
  // the decisions start from flops. A word forwarded from P2 is checked on
  // both of its candidate values, and its decision only selects the answer.
  wire [BW-1:0] p1_bcnt = p1_op_reg[`GSF_RD_BCNT];
  wire [1:0] p1_pos = p1_op_reg[`GSF_RD_POS];
  wire p1_first = p1_pos[`GSF_POS_FIRST];
  wire p1_last = p1_pos[`GSF_POS_LAST];
  wire [CRC_W-1:0] p1_cell_crc = p1_op_reg[RDW+1+:CRC_W];

  // Middle cells are full, a last cell carries at least the CRC bytes and a
  // single cell also one byte of packet
  wire p1_bcnt_ok = (p1_bcnt != {BW{1'b0}}) && (p1_bcnt <= CELL_BYTES) &&
                    (p1_last ? (!p1_first || (p1_bcnt > CRC_BYTES)) : (p1_bcnt == CELL_BYTES));

  // CRC check as base == residue ^ cell term
  wire [CRC_W-1:0] p1_target = RESIDUES[p1_bcnt*CRC_W+:CRC_W] ^ p1_cell_crc;
  wire base_hit = (FIRST_BASE == p1_target);
  wire keep_hit = (old_crc == p1_target);
  wire load_hit = (crc_advanced == p1_target);
  wire p3_hit = (p3_word_reg[RS_CRC_LSB+:CRC_W] == p1_target);
  wire ram_hit = (rs_rdata[RS_CRC_LSB+:CRC_W] == p1_target);
  wire word_hit = forward_p2 ? (word_load ? load_hit : keep_hit) : forward_p3 ? p3_hit : ram_hit;
  wire p1_crc_hit = p1_first ? base_hit : word_hit;

  // Length limit, one more cell would reach MAX_CELLS
  wire load_full = !op_first && (old_cells >= NEAR_CELLS);
  wire p3_full = (p3_word_reg[RS_CNT_LSB+:CNT_W] >= FULL_CELLS);
  wire ram_full = (rs_rdata[RS_CNT_LSB+:CNT_W] >= FULL_CELLS);
  wire p1_full = forward_p2 ? (word_load ? load_full : p2_full_reg) :
                 forward_p3 ? p3_full : ram_full;

  always @(posedge clk) begin
    if (p1_valid_reg) begin
      p2_bcnt_ok_reg <= p1_bcnt_ok;
      p2_crc_hit_reg <= p1_crc_hit;
      p2_full_reg    <= p1_full;
    end
  end

  // ----------------------------------------------------------------------------
  // Registered decision
  // ----------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      chain_valid_reg   <= 1'b0;
      splice_go_reg     <= 1'b0;
      disc_go_reg       <= 1'b0;
      ev_crc_bad_reg    <= 1'b0;
      ev_incomplete_reg <= 1'b0;
      ev_headless_reg   <= 1'b0;
    end else begin
      chain_valid_reg   <= chain_we;
      splice_go_reg     <= splice_go;
      disc_go_reg       <= disc_go;
      ev_crc_bad_reg    <= crc_bad;
      ev_incomplete_reg <= incomplete;
      ev_headless_reg   <= headless;
    end
  end

  always @(posedge clk) begin
    if (p2_valid_reg) begin
      chain_slot_reg    <= old_tail;
      chain_next_reg    <= op_slot;
      chain_obytes_reg  <= chain_obytes_next;
      chain_eop_reg     <= chain_eop_next;
      splice_head_reg   <= splice_head;
      splice_cells_reg  <= splice_cells;
      splice_obytes_reg <= last_obytes;
      splice_eop_reg    <= last_eop;
      disc_head_reg     <= disc_head;
      disc_cells_reg    <= disc_cells;
    end
  end

  assign chain_valid   = chain_valid_reg;
  assign chain_slot    = chain_slot_reg;
  assign chain_next    = chain_next_reg;
  assign chain_obytes  = chain_obytes_reg;
  assign chain_eop     = chain_eop_reg;
  assign chain_flow    = p3_flow_reg;
  assign ev_crc_bad    = ev_crc_bad_reg;
  assign ev_incomplete = ev_incomplete_reg;
  assign ev_headless   = ev_headless_reg;

  // ----------------------------------------------------------------------------
  // Job FIFOs
  // ----------------------------------------------------------------------------
  wire [SPLICE_W-1:0] splice_job;
  wire [  DISC_W-1:0] disc_job;
  wire                splice_empty;
  wire                disc_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                splice_full;
  wire                disc_full;
  /* verilator lint_on UNUSEDSIGNAL */

  gsf_fifo #(
      .WIDTH(SPLICE_W),
      .DEPTH(JOB_DEPTH)
  ) u_splice_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(splice_go_reg),
      .push_data({
        p3_flow_reg,
        splice_eop_reg,
        splice_obytes_reg,
        splice_cells_reg,
        chain_next_reg,
        splice_head_reg
      }),
      .full(splice_full),
      .pop(splice_pop),
      .pop_data(splice_job),
      .empty(splice_empty),
      .count(splice_count)
  );

  gsf_fifo #(
      .WIDTH(DISC_W),
      .DEPTH(JOB_DEPTH)
  ) u_disc_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (disc_go_reg),
      .push_data({disc_cells_reg, disc_head_reg}),
      .full     (disc_full),
      .pop      (disc_pop),
      .pop_data (disc_job),
      .empty    (disc_empty),
      .count    (disc_count)
  );

  assign m_splice_valid  = !splice_empty;
  assign m_splice_head   = splice_job[SW-1:0];
  assign m_splice_tail   = splice_job[SW+:SW];
  assign m_splice_cells  = splice_job[2*SW+:CNT_W];
  assign m_splice_obytes = splice_job[2*SW+CNT_W+:BW];
  assign m_splice_eop    = splice_job[2*SW+CNT_W+BW];
  assign m_splice_flow   = splice_job[SPLICE_W-1-:FLOW_W];
  assign m_disc_valid    = !disc_empty;
  assign m_disc_head     = disc_job[SW-1:0];
  assign m_disc_cells    = disc_job[SW+:CNT_W];

endmodule
