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
    input  wire port_rst_n,
    output wire init_done,
    input  wire scrub_en,
    input  wire cfg_enable,

    // Released cells from the resequencer
    input  wire                    s_rel_valid,
    output wire                    s_rel_ready,
    input  wire [`GSF_RDESC_W-1:0] s_rel_desc,

    // Open packet drops on resync
    input  wire              drop_valid,
    output wire              drop_ready,
    input  wire [FLOW_W-1:0] drop_flow,

    // Buffer reads, CRC pass on both banks (bit 0 on L) and output
    output wire [              1:0] crc_rd_valid,
    input  wire [              1:0] crc_rd_ready,
    output wire [2*`GSF_SLOT_W-1:0] crc_rd_slot,
    input  wire [              1:0] crc_rsp_valid,
    input  wire [              1:0] crc_rsp_uncorr,
    input  wire [2*`GSF_HALF_W-1:0] crc_rsp_data,
    output wire                     out_rd_valid,
    input  wire                     out_rd_ready,
    output wire [  `GSF_SLOT_W-1:0] out_rd_slot,
    output wire                     out_rd_half,
    input  wire                     out_rsp_valid,
    input  wire                     out_rsp_uncorr,
    input  wire [  `GSF_HALF_W-1:0] out_rsp_data,

    // Packet port
    output wire                    m_axis_tvalid,
    input  wire                    m_axis_tready,
    output wire [            63:0] m_axis_tdata,
    output wire [             7:0] m_axis_tkeep,
    output wire                    m_axis_tlast,
    output wire [ `GSF_NODE_W-1:0] m_axis_tid,
    output wire [`GSF_CLASS_W-1:0] m_axis_tuser,

    // Slots for the link receivers, data and control pools
    input  wire [            LINKS-1:0] dslot_req,
    output wire [            LINKS-1:0] dslot_valid,
    output wire [LINKS*`GSF_SLOT_W-1:0] dslot,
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
    output wire                 space_lost,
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
  // Sizes
  // ----------------------------------------------------------------------------
  localparam FLOWS = NODES * CLASSES;
  localparam CLASS_IW = $clog2(CLASSES);
  localparam SW = `GSF_SLOT_W;
  localparam BW = `GSF_BCNT_W;
  localparam OP_W = `GSF_RDESC_W + `GSF_CRC32_W + 2;

  // ----------------------------------------------------------------------------
  // Initialization
  // ----------------------------------------------------------------------------
  // One walk over the slots writes the link RAM, and its first FLOWS steps
  // also write the reassembly RAM. The scrub waits for it, because the link
  // RAM starts from random contents.
  localparam ADDR_W = $clog2(EBUF_CELLS);
  localparam integer LAST_SLOT = EBUF_CELLS - 1;
  localparam [ADDR_W:0] FLOW_COUNT = FLOWS;

  reg  [ADDR_W-1:0] init_index_reg;
  reg               state_init_done_reg;
  wire              free_init_done;
  wire              state_init = !state_init_done_reg && ({1'b0, init_index_reg} < FLOW_COUNT);
  wire              init_scrub_en = scrub_en && state_init_done_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      init_index_reg      <= {ADDR_W{1'b0}};
      state_init_done_reg <= 1'b0;
    end else if (!state_init_done_reg) begin
      init_index_reg      <= init_index_reg + 1'b1;
      state_init_done_reg <= (init_index_reg == LAST_SLOT[ADDR_W-1:0]);
    end
  end

  wire ready_all = state_init_done_reg && free_init_done;
  assign init_done = ready_all;

  // ----------------------------------------------------------------------------
  // CRC pass
  // ----------------------------------------------------------------------------
  wire            op_valid;
  wire [OP_W-1:0] op_data;
  wire            op_pop;

  gsf_reasm_crc #(
      .FLOW_W  (FLOW_W),
      .CLASS_IW(CLASS_IW)
  ) u_crc (
      .clk           (clk),
      .rst_n         (rst_n),
      .open          (ready_all),
      .s_rel_valid   (s_rel_valid),
      .s_rel_ready   (s_rel_ready),
      .s_rel_desc    (s_rel_desc),
      .drop_valid    (drop_valid),
      .drop_ready    (drop_ready),
      .drop_flow     (drop_flow),
      .crc_rd_valid  (crc_rd_valid),
      .crc_rd_ready  (crc_rd_ready),
      .crc_rd_slot   (crc_rd_slot),
      .crc_rsp_valid (crc_rsp_valid),
      .crc_rsp_uncorr(crc_rsp_uncorr),
      .crc_rsp_data  (crc_rsp_data),
      .m_op_valid    (op_valid),
      .m_op_data     (op_data),
      .m_op_pop      (op_pop)
  );

  // ----------------------------------------------------------------------------
  // State pipeline
  // ----------------------------------------------------------------------------
  wire              chain_valid;
  wire [    SW-1:0] chain_slot;
  wire [    SW-1:0] chain_next;
  wire [    BW-1:0] chain_obytes;
  wire              chain_eop;
  wire [FLOW_W-1:0] chain_flow;
  wire              splice_valid;
  wire              splice_ready;
  wire [    SW-1:0] splice_head;
  wire [    SW-1:0] splice_tail;
  wire [       7:0] splice_cells;
  wire [    BW-1:0] splice_obytes;
  wire              splice_eop;
  wire [FLOW_W-1:0] splice_flow;
  wire              disc_valid;
  wire              disc_ready;
  wire [    SW-1:0] disc_head;
  wire [       7:0] disc_cells;
  wire              rs_err_corr;
  wire              rs_err_uncorr;
  wire              rs_err_repair;

  gsf_reasm_upd #(
      .FLOWS   (FLOWS),
      .FLOW_W  (FLOW_W),
      .CLASS_IW(CLASS_IW)
  ) u_upd (
      .clk            (clk),
      .rst_n          (rst_n),
      .scrub_en       (init_scrub_en),
      .init_valid     (state_init),
      .init_flow      (init_index_reg[FLOW_W-1:0]),
      .s_op_valid     (op_valid),
      .s_op_data      (op_data),
      .s_op_pop       (op_pop),
      .chain_valid    (chain_valid),
      .chain_slot     (chain_slot),
      .chain_next     (chain_next),
      .chain_obytes   (chain_obytes),
      .chain_eop      (chain_eop),
      .chain_flow     (chain_flow),
      .m_splice_valid (splice_valid),
      .m_splice_ready (splice_ready),
      .m_splice_head  (splice_head),
      .m_splice_tail  (splice_tail),
      .m_splice_cells (splice_cells),
      .m_splice_obytes(splice_obytes),
      .m_splice_eop   (splice_eop),
      .m_splice_flow  (splice_flow),
      .m_disc_valid   (disc_valid),
      .m_disc_ready   (disc_ready),
      .m_disc_head    (disc_head),
      .m_disc_cells   (disc_cells),
      .ev_crc_bad     (ev_crc_bad),
      .ev_incomplete  (ev_incomplete),
      .ev_headless    (ev_headless),
      .ecc_corr       (rs_err_corr),
      .ecc_uncorr     (rs_err_uncorr),
      .ecc_repair     (rs_err_repair)
  );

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
      .port_rst_n       (port_rst_n),
      .scrub_en         (init_scrub_en),
      .init_valid       (!state_init_done_reg),
      .init_slot        ({{(SW - ADDR_W) {1'b0}}, init_index_reg}),
      .chain_valid      (chain_valid),
      .chain_slot       (chain_slot),
      .chain_next       (chain_next),
      .chain_obytes     (chain_obytes),
      .chain_eop        (chain_eop),
      .chain_flow       (chain_flow),
      .s_splice_valid   (splice_valid),
      .s_splice_ready   (splice_ready),
      .s_splice_head    (splice_head),
      .s_splice_tail    (splice_tail),
      .s_splice_cells   (splice_cells),
      .s_splice_obytes  (splice_obytes),
      .s_splice_eop     (splice_eop),
      .s_splice_flow    (splice_flow),
      .s_disc_valid     (disc_valid),
      .s_disc_ready     (disc_ready),
      .s_disc_head      (disc_head),
      .s_disc_cells     (disc_cells),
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
      .dslot_req      (dslot_req),
      .dslot_valid    (dslot_valid),
      .dslot          (dslot),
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
      .free_lost      (space_lost),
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
