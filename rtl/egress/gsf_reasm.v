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
    input  wire                        clk,
    input  wire                        rst_n,
    output wire                        init_done,
    input  wire                        scrub_en,
    input  wire                        cfg_enable,

    // Released cells from the resequencer
    input  wire                        s_rel_valid,
    output wire                        s_rel_ready,
    input  wire [`GSF_RDESC_W-1:0]     s_rel_desc,

    // Buffer reads, CRC pass and output
    output wire                        crc_rd_valid,
    input  wire                        crc_rd_ready,
    output wire [`GSF_SLOT_W-1:0]      crc_rd_slot,
    output wire                        crc_rd_half,
    input  wire                        crc_rsp_valid,
    input  wire                        crc_rsp_uncorr,
    input  wire [`GSF_HALF_W-1:0]      crc_rsp_data,
    output wire                        out_rd_valid,
    input  wire                        out_rd_ready,
    output wire [`GSF_SLOT_W-1:0]      out_rd_slot,
    output wire                        out_rd_half,
    input  wire                        out_rsp_valid,
    input  wire                        out_rsp_uncorr,
    input  wire [`GSF_HALF_W-1:0]      out_rsp_data,

    // Packet port
    output wire                        m_axis_tvalid,
    input  wire                        m_axis_tready,
    output wire [63:0]                 m_axis_tdata,
    output wire [7:0]                  m_axis_tkeep,
    output wire                        m_axis_tlast,
    output wire [`GSF_NODE_W-1:0]      m_axis_tid,
    output wire [`GSF_CLASS_W-1:0]     m_axis_tuser,

    // Slots for the link receivers, data and control pools
    output wire [LINKS-1:0]            dslot_valid,
    output wire [LINKS*`GSF_SLOT_W-1:0] dslot,
    input  wire [LINKS-1:0]            dslot_pop,
    output wire [LINKS-1:0]            cslot_valid,
    output wire [LINKS*`GSF_SLOT_W-1:0] cslot,
    input  wire [LINKS-1:0]            cslot_pop,

    // Slot returns: bad cells, dropped cells, read control cells
    input  wire [LINKS-1:0]            ret_valid,
    output wire [LINKS-1:0]            ret_ready,
    input  wire [LINKS*`GSF_SLOT_W-1:0] ret_slot,
    input  wire [LINKS-1:0]            ret_ctrl,
    input  wire                        rsq_free_valid,
    output wire                        rsq_free_ready,
    input  wire [`GSF_SLOT_W-1:0]      rsq_free_slot,
    input  wire                        pc_free_valid,
    output wire                        pc_free_ready,
    input  wire [`GSF_SLOT_W-1:0]      pc_free_slot,

    // Free space accounting, to the egress scheduler
    output wire [1:0]                  space_cells,
    output wire [`GSF_SLOT_W:0]        free_count,

    // Status and events
    output wire                        ev_pkt_out,
    output wire                        ev_crc_bad,
    output wire                        ev_incomplete,
    output wire                        ev_headless,
    output wire                        ecc_corr,
    output wire                        ecc_uncorr,
    output wire                        ecc_repair
);

  assign init_done = 1'b0;
  assign s_rel_ready = 1'b0;
  assign crc_rd_valid = 1'b0;
  assign crc_rd_slot = {(`GSF_SLOT_W-1 + 1){1'b0}};
  assign crc_rd_half = 1'b0;
  assign out_rd_valid = 1'b0;
  assign out_rd_slot = {(`GSF_SLOT_W-1 + 1){1'b0}};
  assign out_rd_half = 1'b0;
  assign m_axis_tvalid = 1'b0;
  assign m_axis_tdata = {(63 + 1){1'b0}};
  assign m_axis_tkeep = {(7 + 1){1'b0}};
  assign m_axis_tlast = 1'b0;
  assign m_axis_tid = {(`GSF_NODE_W-1 + 1){1'b0}};
  assign m_axis_tuser = {(`GSF_CLASS_W-1 + 1){1'b0}};
  assign dslot_valid = {(LINKS-1 + 1){1'b0}};
  assign dslot = {(LINKS*`GSF_SLOT_W-1 + 1){1'b0}};
  assign cslot_valid = {(LINKS-1 + 1){1'b0}};
  assign cslot = {(LINKS*`GSF_SLOT_W-1 + 1){1'b0}};
  assign ret_ready = {(LINKS-1 + 1){1'b0}};
  assign rsq_free_ready = 1'b0;
  assign pc_free_ready = 1'b0;
  assign space_cells = {(1 + 1){1'b0}};
  assign free_count = {(`GSF_SLOT_W + 1){1'b0}};
  assign ev_pkt_out = 1'b0;
  assign ev_crc_bad = 1'b0;
  assign ev_incomplete = 1'b0;
  assign ev_headless = 1'b0;
  assign ecc_corr = 1'b0;
  assign ecc_uncorr = 1'b0;
  assign ecc_repair = 1'b0;

endmodule
