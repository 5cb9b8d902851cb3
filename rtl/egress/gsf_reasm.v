// ============================================================================
// gsf_reasm.v
// Egress reassembly, CRC-32 check and packet output
// ============================================================================
`include "gsf_defs.vh"

module gsf_reasm #(
    parameter NODES      = 16,
    parameter CLASSES    = 4,
    parameter LINKS      = 4,
    parameter EBUF_CELLS = 1024,
    parameter FLOW_W     = $clog2(NODES * CLASSES)
) (
    input  wire clk,
    input  wire rst_n,
    output wire init_done,
    input  wire scrub_en,
    input  wire cfg_enable,

    // Released cells from the resequencer
    input  wire                    s_rel_valid,
    output wire                    s_rel_ready,
    input  wire [`GSF_RDESC_W-1:0] s_rel_desc,

    // Buffer reads, CRC pass and output
    output wire                   crc_rd_valid,
    input  wire                   crc_rd_ready,
    output wire [`GSF_SLOT_W-1:0] crc_rd_slot,
    output wire                   crc_rd_half,
    input  wire                   crc_rsp_valid,
    input  wire                   crc_rsp_uncorr,
    input  wire [`GSF_HALF_W-1:0] crc_rsp_data,
    output wire                   out_rd_valid,
    input  wire                   out_rd_ready,
    output wire [`GSF_SLOT_W-1:0] out_rd_slot,
    output wire                   out_rd_half,
    input  wire                   out_rsp_valid,
    input  wire                   out_rsp_uncorr,
    input  wire [`GSF_HALF_W-1:0] out_rsp_data,

    // Packet port
    output wire                    m_axis_tvalid,
    input  wire                    m_axis_tready,
    output wire [            63:0] m_axis_tdata,
    output wire [             7:0] m_axis_tkeep,
    output wire                    m_axis_tlast,
    output wire [ `GSF_NODE_W-1:0] m_axis_tid,
    output wire [`GSF_CLASS_W-1:0] m_axis_tuser,

    // Slots for the link receivers, data and control pools
    output wire [            LINKS-1:0] dslot_valid,
    output wire [LINKS*`GSF_SLOT_W-1:0] dslot,
    input  wire [            LINKS-1:0] dslot_pop,
    output wire [            LINKS-1:0] cslot_valid,
    output wire [LINKS*`GSF_SLOT_W-1:0] cslot,
    input  wire [            LINKS-1:0] cslot_pop,

    // Slot returns: bad cells, dropped cells, read control cells
    input  wire [            LINKS-1:0] ret_valid,
    output wire [            LINKS-1:0] ret_ready,
    input  wire [LINKS*`GSF_SLOT_W-1:0] ret_slot,
    input  wire [            LINKS-1:0] ret_ctrl,
    input  wire                         rsq_free_valid,
    output wire                         rsq_free_ready,
    input  wire [      `GSF_SLOT_W-1:0] rsq_free_slot,
    input  wire                         pc_free_valid,
    output wire                         pc_free_ready,
    input  wire [      `GSF_SLOT_W-1:0] pc_free_slot,

    // Free space accounting, to the egress scheduler
    output wire [          1:0] space_cells,
    output wire [`GSF_SLOT_W:0] free_count,

    // Status and events
    output wire ev_pkt_out,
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
  localparam FLOWS = NODES * CLASSES;
  localparam NODE_IW = $clog2(NODES);
  localparam CLASS_IW = $clog2(CLASSES);
  localparam SW = `GSF_SLOT_W;
  localparam HW = `GSF_HALF_W;
  localparam BW = `GSF_BCNT_W;
  localparam RDW = `GSF_RDESC_W;
  localparam CRC_W = 32;
  localparam PAYLOAD_BITS = `GSF_PAYLOAD_W;

  // Reassembly word {state, cells, running CRC, tail, head}
  localparam CNT_W = 8;
  localparam RS_HEAD_LSB = 0;
  localparam RS_TAIL_LSB = SW;
  localparam RS_CRC_LSB = 2 * SW;
  localparam RS_CNT_LSB = RS_CRC_LSB + CRC_W;
  localparam RS_STATE_LSB = RS_CNT_LSB + CNT_W;
  localparam RS_W = RS_STATE_LSB + 2;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_OPEN = 2'd1;
  localparam [1:0] ST_DROP = 2'd2;

  // CRC pass result {bad, left only, cell CRC, release descriptor}
  localparam RES_W = 2 + CRC_W + RDW;

  // Jobs toward the output side
  localparam SPLICE_W = 2 * SW + CNT_W + BW + 1 + FLOW_W;
  localparam DISC_W = SW + CNT_W;
  localparam JOB_DEPTH = 3;
  localparam JOB_CW = $clog2(JOB_DEPTH + 1);

  localparam [BW-1:0] CELL_BYTES = `GSF_PAYLOAD_BYTES;
  localparam [BW-1:0] CRC_BYTES = 4;
  localparam [CNT_W-1:0] CNT_ONE = 1;
  localparam [CNT_W-1:0] MAX_CELLS = `GSF_PKT_MAX_CELLS;
  localparam [CRC_W-1:0] POLY = 32'hEDB8_8320;

  // Register value expected after a cell ending in the CRC bytes, per byte
  // count: the residue carried through the zero bytes that pad the cell.
  function [57*CRC_W-1:0] residue_table;
    input integer unused;
    integer count;
    integer step;
    reg [CRC_W-1:0] value;
    begin
      residue_table = {57 * CRC_W{1'b0}};
      for (count = 0; count <= 56; count = count + 1) begin
        value = `GSF_CRC32_RESIDUE;
        for (step = 0; step < 8 * (56 - count); step = step + 1) begin
          value = value[0] ? ((value >> 1) ^ POLY) : (value >> 1);
        end
        residue_table[count*CRC_W+:CRC_W] = value;
      end
    end
  endfunction

  // Initial value carried through one full cell of zero bytes
  function [CRC_W-1:0] init_advanced;
    input integer unused;
    integer step;
    begin
      init_advanced = `GSF_CRC32_INIT;
      for (step = 0; step < PAYLOAD_BITS; step = step + 1) begin
        init_advanced = init_advanced[0] ? ((init_advanced >> 1) ^ POLY) : (init_advanced >> 1);
      end
    end
  endfunction

  localparam [57*CRC_W-1:0] RESIDUES = residue_table(0);
  localparam [CRC_W-1:0] FIRST_BASE = init_advanced(0);

  // ----------------------------------------------------------------------------
  // Initialization
  // ----------------------------------------------------------------------------
  reg  [FLOW_W:0] init_index_reg;
  reg             state_init_done_reg;
  wire            free_init_done;
  localparam integer LAST_FLOW = FLOWS - 1;

  always @(posedge clk) begin
    if (!rst_n) begin
      init_index_reg      <= {(FLOW_W + 1) {1'b0}};
      state_init_done_reg <= 1'b0;
    end else if (!state_init_done_reg) begin
      init_index_reg      <= init_index_reg + 1'b1;
      state_init_done_reg <= (init_index_reg == LAST_FLOW[FLOW_W:0]);
    end
  end

  wire ready_all = state_init_done_reg && free_init_done;
  assign init_done = ready_all;

  // ----------------------------------------------------------------------------
  // CRC pass
  // ----------------------------------------------------------------------------
  wire             res_valid;
  wire             res_pop;
  wire [RES_W-1:0] res_head;
  wire             res_empty = !res_valid;

  gsf_reasm_crc u_crc (
      .clk           (clk),
      .rst_n         (rst_n),
      .open          (ready_all),
      .s_rel_valid   (s_rel_valid),
      .s_rel_ready   (s_rel_ready),
      .s_rel_desc    (s_rel_desc),
      .crc_rd_valid  (crc_rd_valid),
      .crc_rd_ready  (crc_rd_ready),
      .crc_rd_slot   (crc_rd_slot),
      .crc_rd_half   (crc_rd_half),
      .crc_rsp_valid (crc_rsp_valid),
      .crc_rsp_uncorr(crc_rsp_uncorr),
      .crc_rsp_data  (crc_rsp_data),
      .m_res_valid   (res_valid),
      .m_res_data    (res_head),
      .m_res_pop     (res_pop)
  );

  // ----------------------------------------------------------------------------
  // Update pipeline
  // ----------------------------------------------------------------------------
  reg u1_valid_reg;
  reg [RES_W-1:0] u1_res_reg;
  reg u2_valid_reg;
  reg [RES_W-1:0] u2_res_reg;
  reg [RS_W-1:0] u2_word_reg;
  wire [RS_W-1:0] u2_wdata;

  wire splice_push;
  wire disc_push;
  wire [JOB_CW-1:0] splice_count;
  wire [JOB_CW-1:0] disc_count;
  wire [JOB_CW:0] splice_claim = {1'b0, splice_count} + {{JOB_CW{1'b0}}, u1_valid_reg} +
                                 {{JOB_CW{1'b0}}, u2_valid_reg};
  wire [JOB_CW:0] disc_claim = {1'b0, disc_count} + {{JOB_CW{1'b0}}, u1_valid_reg} +
                               {{JOB_CW{1'b0}}, u2_valid_reg};

  // Every operation writes back, so nothing issues while U2 holds one
  assign res_pop = state_init_done_reg && !res_empty && !u2_valid_reg &&
                   (splice_claim < JOB_DEPTH) && (disc_claim < JOB_DEPTH);

  wire [FLOW_W-1:0] head_flow;
  wire [FLOW_W-1:0] u1_flow;
  wire [FLOW_W-1:0] u2_flow;

  // Wire fields are wider than the flow index in the small build
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`GSF_NODE_W-1:0] head_src = res_head[`GSF_RD_SRC];
  wire [`GSF_CLASS_W-1:0] head_class = res_head[`GSF_RD_CLASS];
  wire [`GSF_NODE_W-1:0] u1_src = u1_res_reg[`GSF_RD_SRC];
  wire [`GSF_CLASS_W-1:0] u1_class = u1_res_reg[`GSF_RD_CLASS];
  wire [`GSF_NODE_W-1:0] u2_src = u2_res_reg[`GSF_RD_SRC];
  wire [`GSF_CLASS_W-1:0] u2_class = u2_res_reg[`GSF_RD_CLASS];
  /* verilator lint_on UNUSEDSIGNAL */

  assign head_flow = {head_src[NODE_IW-1:0], head_class[CLASS_IW-1:0]};
  assign u1_flow   = {u1_src[NODE_IW-1:0], u1_class[CLASS_IW-1:0]};
  assign u2_flow   = {u2_src[NODE_IW-1:0], u2_class[CLASS_IW-1:0]};

  wire rs_req = !state_init_done_reg || res_pop || u2_valid_reg;
  wire rs_we = !state_init_done_reg || u2_valid_reg;
  wire [FLOW_W-1:0] rs_addr = !state_init_done_reg ? init_index_reg[FLOW_W-1:0] :
                              u2_valid_reg ? u2_flow : head_flow;
  wire [RS_W-1:0] rs_wdata = !state_init_done_reg ? {RS_W{1'b0}} : u2_wdata;
  /* verilator lint_off UNUSEDSIGNAL */
  wire rs_rvalid;
  wire rs_rd_corr;
  wire rs_rd_uncorr;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [RS_W-1:0] rs_rdata;
  wire rs_err_corr;
  wire rs_err_uncorr;
  wire rs_err_repair;

  gsf_ram_mirror_1p #(
      .DEPTH (FLOWS),
      .DATA_W(RS_W)
  ) u_state_ram (
      .clk          (clk),
      .rst_n        (rst_n),
      .req          (rs_req),
      .we           (rs_we),
      .addr         (rs_addr),
      .wdata        (rs_wdata),
      .rvalid       (rs_rvalid),
      .rdata        (rs_rdata),
      .rd_err_corr  (rs_rd_corr),
      .rd_err_uncorr(rs_rd_uncorr),
      .scrub_en     (scrub_en),
      .err_corr     (rs_err_corr),
      .err_uncorr   (rs_err_uncorr),
      .err_repair   (rs_err_repair)
  );

  // The word read for U1 is one write behind when U2 holds the same flow
  wire forward = u2_valid_reg && (u2_flow == u1_flow);

  always @(posedge clk) begin
    if (!rst_n) begin
      u1_valid_reg <= 1'b0;
      u2_valid_reg <= 1'b0;
    end else begin
      u1_valid_reg <= res_pop;
      u2_valid_reg <= u1_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (res_pop) begin
      u1_res_reg <= res_head;
    end
    if (u1_valid_reg) begin
      u2_res_reg  <= u1_res_reg;
      u2_word_reg <= forward ? u2_wdata : rs_rdata;
    end
  end

  // ----------------------------------------------------------------------------
  // Packet decisions
  // ----------------------------------------------------------------------------
  wire [   SW-1:0] u2_slot = u2_res_reg[`GSF_RD_SLOT];
  wire [   BW-1:0] u2_bcnt = u2_res_reg[`GSF_RD_BCNT];
  wire [      1:0] u2_pos = u2_res_reg[`GSF_RD_POS];
  wire             u2_first = u2_pos[`GSF_POS_FIRST];
  wire             u2_last = u2_pos[`GSF_POS_LAST];
  wire             u2_lost = u2_res_reg[`GSF_RD_LOST];
  wire [CRC_W-1:0] u2_cell_crc = u2_res_reg[RDW+:CRC_W];
  wire             u2_bad = u2_res_reg[RES_W-1];
  wire             u2_short = u2_res_reg[RES_W-2];

  wire [   SW-1:0] old_head = u2_word_reg[RS_HEAD_LSB+:SW];
  wire [   SW-1:0] old_tail = u2_word_reg[RS_TAIL_LSB+:SW];
  wire [CRC_W-1:0] old_crc = u2_word_reg[RS_CRC_LSB+:CRC_W];
  wire [CNT_W-1:0] old_cells = u2_word_reg[RS_CNT_LSB+:CNT_W];
  wire [      1:0] old_state = u2_word_reg[RS_STATE_LSB+:2];
  wire             is_open = (old_state == ST_OPEN);
  wire             is_idle = (old_state == ST_IDLE);
  wire [CNT_W-1:0] cells_more = old_cells + CNT_ONE;

  // Running CRC carried over one full cell, then the cell itself added
  wire [CRC_W-1:0] old_advanced;

  gsf_crc32 #(
      .DATA_W(PAYLOAD_BITS)
  ) u_advance (
      .crc_in (old_crc),
      .data   ({PAYLOAD_BITS{1'b0}}),
      .crc_out(old_advanced)
  );

  // A cell read as its left half alone still spans 56 bytes, so its CRC is
  // carried over the 28 zero bytes that were not read
  wire [CRC_W-1:0] cell_padded;

  gsf_crc32 #(
      .DATA_W(HW)
  ) u_pad (
      .crc_in (u2_cell_crc),
      .data   ({HW{1'b0}}),
      .crc_out(cell_padded)
  );

  wire [CRC_W-1:0] cell_full = u2_short ? cell_padded : u2_cell_crc;
  wire [CRC_W-1:0] crc_next = (u2_first ? FIRST_BASE : old_advanced) ^ cell_full;
  wire [CRC_W-1:0] crc_expect = RESIDUES[u2_bcnt*CRC_W+:CRC_W];

  // Middle cells are full, a last cell carries at least the CRC bytes and a
  // single cell also one byte of packet
  wire bcnt_ok = (u2_bcnt != {BW{1'b0}}) && (u2_bcnt <= CELL_BYTES) &&
                 (u2_last ? (!u2_first || (u2_bcnt > CRC_BYTES)) : (u2_bcnt == CELL_BYTES));
  wire good_end = u2_last && bcnt_ok && !u2_bad && (crc_next == crc_expect);

  // Output bytes once the CRC is stripped, which can reach back one cell
  wire [BW-1:0] tail_obytes = (u2_last && (u2_bcnt < CRC_BYTES)) ?
                              CELL_BYTES - CRC_BYTES + u2_bcnt : CELL_BYTES;
  wire tail_eop = u2_last && (u2_bcnt <= CRC_BYTES);
  wire [BW-1:0] last_obytes = (u2_bcnt > CRC_BYTES) ? u2_bcnt - CRC_BYTES : {BW{1'b0}};
  wire last_eop = (u2_bcnt > CRC_BYTES);

  wire u2_op = u2_valid_reg;
  wire cell_has_slot = u2_op && !u2_lost;

  // A broken first cell after an open packet joins its chain, so one
  // discard job covers both
  wire merge = cell_has_slot && u2_first && is_open &&
               ((u2_last && !good_end) || (!u2_last && !bcnt_ok));

  reg [1:0] new_state;
  reg [SW-1:0] new_head;
  reg [SW-1:0] new_tail;
  reg [CNT_W-1:0] new_cells;
  reg [CRC_W-1:0] new_crc;
  reg chain_we;
  reg [BW-1:0] chain_obytes;
  reg chain_eop;
  reg splice_go;
  reg [SW-1:0] splice_head;
  reg [CNT_W-1:0] splice_cells;
  reg [BW-1:0] splice_obytes;
  reg disc_go;
  reg [SW-1:0] disc_head;
  reg [CNT_W-1:0] disc_cells;
  reg crc_bad;
  reg incomplete;
  reg headless;

  always @(*) begin
    new_state     = old_state;
    new_head      = old_head;
    new_tail      = old_tail;
    new_cells     = old_cells;
    new_crc       = old_crc;
    chain_we      = 1'b0;
    chain_obytes  = CELL_BYTES;
    chain_eop     = 1'b0;
    splice_go     = 1'b0;
    splice_head   = old_head;
    splice_cells  = cells_more;
    splice_obytes = last_obytes;
    disc_go       = 1'b0;
    disc_head     = old_head;
    disc_cells    = old_cells;
    crc_bad       = 1'b0;
    incomplete    = 1'b0;
    headless      = 1'b0;
    if (u2_op && u2_lost) begin
      if (is_open) begin
        disc_go = 1'b1;
      end
      incomplete = !(old_state == ST_DROP);
      new_state  = ST_DROP;
    end else if (merge) begin
      chain_we   = 1'b1;
      disc_go    = 1'b1;
      disc_cells = cells_more;
      incomplete = 1'b1;
      crc_bad    = 1'b1;
      new_state  = u2_last ? ST_IDLE : ST_DROP;
    end else if (cell_has_slot && u2_first) begin
      if (is_open) begin
        disc_go    = 1'b1;
        incomplete = 1'b1;
      end
      if (u2_last) begin
        new_state = ST_IDLE;
        if (good_end) begin
          splice_go    = 1'b1;
          splice_head  = u2_slot;
          splice_cells = CNT_ONE;
        end else begin
          disc_go    = 1'b1;
          disc_head  = u2_slot;
          disc_cells = CNT_ONE;
          crc_bad    = 1'b1;
        end
      end else if (!bcnt_ok) begin
        disc_go    = 1'b1;
        disc_head  = u2_slot;
        disc_cells = CNT_ONE;
        crc_bad    = 1'b1;
        new_state  = ST_DROP;
      end else begin
        new_state = ST_OPEN;
        new_head  = u2_slot;
        new_tail  = u2_slot;
        new_cells = CNT_ONE;
        new_crc   = crc_next;
      end
    end else if (cell_has_slot && is_open) begin
      chain_we     = 1'b1;
      chain_obytes = tail_obytes;
      chain_eop    = tail_eop;
      if (u2_last) begin
        new_state = ST_IDLE;
        if (good_end) begin
          splice_go = 1'b1;
        end else begin
          disc_go    = 1'b1;
          disc_cells = cells_more;
          crc_bad    = 1'b1;
        end
      end else if (!bcnt_ok || (cells_more >= MAX_CELLS)) begin
        disc_go    = 1'b1;
        disc_cells = cells_more;
        crc_bad    = 1'b1;
        new_state  = ST_DROP;
      end else begin
        new_tail  = u2_slot;
        new_cells = cells_more;
        new_crc   = crc_next;
      end
    end else if (cell_has_slot) begin
      disc_go    = 1'b1;
      disc_head  = u2_slot;
      disc_cells = CNT_ONE;
      headless   = is_idle;
      new_state  = u2_last ? ST_IDLE : ST_DROP;
    end
  end

  assign u2_wdata = {new_state, new_cells, new_crc, new_tail, new_head};

  assign ev_crc_bad    = crc_bad;
  assign ev_incomplete = incomplete;
  assign ev_headless   = headless;

  // ----------------------------------------------------------------------------
  // Jobs
  // ----------------------------------------------------------------------------
  wire                splice_valid;
  wire                splice_ready;
  wire [SPLICE_W-1:0] splice_job;
  wire                splice_empty;
  wire                disc_valid;
  wire                disc_ready;
  wire [  DISC_W-1:0] disc_job;
  wire                disc_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                splice_full;
  wire                disc_full;
  /* verilator lint_on UNUSEDSIGNAL */

  assign splice_push = splice_go;
  assign disc_push   = disc_go;

  gsf_fifo #(
      .WIDTH(SPLICE_W),
      .DEPTH(JOB_DEPTH)
  ) u_splice_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (splice_push),
      .push_data({u2_flow, last_eop, splice_obytes, splice_cells, u2_slot, splice_head}),
      .full     (splice_full),
      .pop      (splice_valid && splice_ready),
      .pop_data (splice_job),
      .empty    (splice_empty),
      .count    (splice_count)
  );

  gsf_fifo #(
      .WIDTH(DISC_W),
      .DEPTH(JOB_DEPTH)
  ) u_disc_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (disc_push),
      .push_data({disc_cells, disc_head}),
      .full     (disc_full),
      .pop      (disc_valid && disc_ready),
      .pop_data (disc_job),
      .empty    (disc_empty),
      .count    (disc_count)
  );

  assign splice_valid = !splice_empty;
  assign disc_valid   = !disc_empty;

  // ----------------------------------------------------------------------------
  // Output side and free slots
  // ----------------------------------------------------------------------------
  wire          out_free_valid;
  wire          out_free_ready;
  wire [SW-1:0] out_free_slot;
  wire          disc_free_valid;
  wire          disc_free_ready;
  wire [SW-1:0] disc_free_slot;
  wire          link_corr;
  wire          link_uncorr;
  wire          link_repair;
  wire          free_corr;
  wire          free_uncorr;
  wire          free_repair;

  gsf_reasm_out #(
      .EBUF_CELLS(EBUF_CELLS),
      .FLOW_W    (FLOW_W),
      .CLASS_IW  (CLASS_IW)
  ) u_out (
      .clk              (clk),
      .rst_n            (rst_n),
      .scrub_en         (scrub_en),
      .chain_valid      (chain_we),
      .chain_slot       (old_tail),
      .chain_next       (u2_slot),
      .chain_obytes     (chain_obytes),
      .chain_eop        (chain_eop),
      .chain_flow       (u2_flow),
      .s_splice_valid   (splice_valid),
      .s_splice_ready   (splice_ready),
      .s_splice_head    (splice_job[SW-1:0]),
      .s_splice_tail    (splice_job[SW+:SW]),
      .s_splice_cells   (splice_job[2*SW+:CNT_W]),
      .s_splice_obytes  (splice_job[2*SW+CNT_W+:BW]),
      .s_splice_eop     (splice_job[2*SW+CNT_W+BW]),
      .s_splice_flow    (splice_job[SPLICE_W-1-:FLOW_W]),
      .s_disc_valid     (disc_valid),
      .s_disc_ready     (disc_ready),
      .s_disc_head      (disc_job[SW-1:0]),
      .s_disc_cells     (disc_job[SW+:CNT_W]),
      .out_rd_valid     (out_rd_valid),
      .out_rd_ready     (out_rd_ready),
      .out_rd_slot      (out_rd_slot),
      .out_rd_half      (out_rd_half),
      .out_rsp_valid    (out_rsp_valid),
      .out_rsp_uncorr   (out_rsp_uncorr),
      .out_rsp_data     (out_rsp_data),
      .m_axis_tvalid    (m_axis_tvalid),
      .m_axis_tready    (m_axis_tready),
      .m_axis_tdata     (m_axis_tdata),
      .m_axis_tkeep     (m_axis_tkeep),
      .m_axis_tlast     (m_axis_tlast),
      .m_axis_tid       (m_axis_tid),
      .m_axis_tuser     (m_axis_tuser),
      .m_out_free_valid (out_free_valid),
      .m_out_free_ready (out_free_ready),
      .m_out_free_slot  (out_free_slot),
      .m_disc_free_valid(disc_free_valid),
      .m_disc_free_ready(disc_free_ready),
      .m_disc_free_slot (disc_free_slot),
      .space_cells      (space_cells),
      .ev_pkt_out       (ev_pkt_out),
      .ecc_corr         (link_corr),
      .ecc_uncorr       (link_uncorr),
      .ecc_repair       (link_repair)
  );

  gsf_reasm_free #(
      .LINKS     (LINKS),
      .EBUF_CELLS(EBUF_CELLS)
  ) u_free (
      .clk            (clk),
      .rst_n          (rst_n),
      .scrub_en       (scrub_en),
      .init_done      (free_init_done),
      .dslot_valid    (dslot_valid),
      .dslot          (dslot),
      .dslot_pop      (dslot_pop),
      .cslot_valid    (cslot_valid),
      .cslot          (cslot),
      .cslot_pop      (cslot_pop),
      .ret_valid      (ret_valid),
      .ret_ready      (ret_ready),
      .ret_slot       (ret_slot),
      .rsq_free_valid (rsq_free_valid),
      .rsq_free_ready (rsq_free_ready),
      .rsq_free_slot  (rsq_free_slot),
      .pc_free_valid  (pc_free_valid),
      .pc_free_ready  (pc_free_ready),
      .pc_free_slot   (pc_free_slot),
      .out_free_valid (out_free_valid),
      .out_free_ready (out_free_ready),
      .out_free_slot  (out_free_slot),
      .disc_free_valid(disc_free_valid),
      .disc_free_ready(disc_free_ready),
      .disc_free_slot (disc_free_slot),
      .free_count     (free_count),
      .ecc_corr       (free_corr),
      .ecc_uncorr     (free_uncorr),
      .ecc_repair     (free_repair)
  );

  // The pool of a returned slot is known from its index, and completed
  // packets leave whatever the enable bit says
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LINKS-1:0] ret_ctrl_unused = ret_ctrl;
  wire             enable_unused = cfg_enable;
  /* verilator lint_on UNUSEDSIGNAL */

  assign ecc_corr   = rs_err_corr || link_corr || free_corr;
  assign ecc_uncorr = rs_err_uncorr || link_uncorr || free_uncorr;
  assign ecc_repair = rs_err_repair || link_repair || free_repair;

endmodule
