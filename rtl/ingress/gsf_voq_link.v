// ============================================================================
// gsf_voq_link.v
// Ingress link RAMs, cursor port and chain walkers
// ============================================================================
`include "gsf_defs.vh"

module gsf_voq_link #(
    parameter IBUF_CELLS = 1024,
    parameter SIW        = $clog2(IBUF_CELLS),
    parameter CNT_W      = SIW + 1
) (
    input wire clk,
    input wire rst_n,
    input wire scrub_en,

    // Initialization from the VOQ manager
    input wire           init_active,
    input wire [SIW-1:0] init_index,
    input wire           init_done,

    // State pipeline access: link RAMs in S1, packet RAM in S2
    input  wire                    deq_rd,
    input  wire [         SIW-1:0] deq_rd_slot,
    input  wire                    spl_use,
    input  wire                    spl_link,
    input  wire [         SIW-1:0] spl_link_slot,
    input  wire [         SIW-1:0] spl_link_data,
    input  wire                    spl_pkt,
    input  wire [         SIW-1:0] spl_first,
    input  wire [             7:0] spl_cells,
    output wire [         SIW-1:0] nxt_rdata,
    output wire [  `GSF_POS_W-1:0] dsc_pos,
    output wire [ `GSF_BCNT_W-1:0] dsc_bcnt,
    output wire [`GSF_CRC16_W-1:0] dsc_crc,
    output wire                    dsc_rd_uncorr,

    // Link RAM entry per cell from the segmenter
    input  wire                    lnk_wr_valid,
    output wire                    lnk_wr_ready,
    input  wire [         SIW-1:0] lnk_wr_slot,
    input  wire [         SIW-1:0] lnk_wr_next,
    input  wire [  `GSF_POS_W-1:0] lnk_wr_pos,
    input  wire [ `GSF_BCNT_W-1:0] lnk_wr_bcnt,
    input  wire [`GSF_CRC16_W-1:0] lnk_wr_crc,

    // Request cursor access to first-cell entries
    input  wire           cur_req_valid,
    output wire           cur_req_ready,
    input  wire           cur_req_write,
    input  wire [SIW-1:0] cur_req_slot,
    input  wire [SIW-1:0] cur_req_next,
    output wire           cur_rsp_valid,
    output wire [    7:0] cur_rsp_cells,
    output wire [SIW-1:0] cur_rsp_next,

    // Dropped packets and flushed lists
    input  wire             drop_valid,
    output wire             drop_take,
    input  wire [  SIW-1:0] drop_head,
    input  wire [  SIW-1:0] drop_tail,
    input  wire [      7:0] drop_cells,
    input  wire             flush_load,
    input  wire [  SIW-1:0] flush_head,
    input  wire [  SIW-1:0] flush_tail,
    input  wire [CNT_W-1:0] flush_cells,
    output wire             flush_link_pending,
    output wire             flush_link_full,

    // Slots to the free FIFO, drop walker in bit 0
    output wire [      1:0] push_valid,
    output wire [2*SIW-1:0] push_slot,
    input  wire [      1:0] push_ready,

    // ECC events
    output wire nxt_corr,
    output wire nxt_uncorr,
    output wire nxt_repair,
    output wire dsc_corr,
    output wire dsc_uncorr,
    output wire pcl_corr,
    output wire pcl_uncorr,
    output wire pnx_corr,
    output wire pnx_uncorr,
    output wire pnx_repair
);

  localparam DESC_W = `GSF_POS_W + `GSF_BCNT_W + `GSF_CRC16_W;
  localparam PCELL_W = 8;

  // Appends can come from a flush and from dequeues ending started packets
  // in consecutive cycles, and the S1 reads of those dequeues hold the port.
  localparam FLUSH_LINK_DEPTH = 8;

  // ----------------------------------------------------------------------------
  // Link RAM port: S1 operation, flush link, segmenter entry, walkers
  // ----------------------------------------------------------------------------
  wire           drop_rd_req;
  wire [SIW-1:0] drop_rd_addr;
  wire           drop_link_need;
  wire [SIW-1:0] drop_link_addr;
  wire [SIW-1:0] drop_link_data;
  wire           flush_rd_req;
  wire [SIW-1:0] flush_rd_addr;
  wire [SIW-1:0] flush_link_addr;
  wire [SIW-1:0] flush_link_data;

  // A dequeue or splice in S1 holds the port whether or not it finds cells,
  // so the port choice is steered by the stage's flops alone
  wire           s1_link_use = deq_rd || spl_use;
  wire           port_free = init_done && !s1_link_use;
  wire           flush_link_go = port_free && flush_link_pending;
  wire           drop_link_go = port_free && !flush_link_pending && drop_valid && drop_link_need;
  wire           links_done = !flush_link_pending && !drop_link_go;
  wire           lnk_go = port_free && links_done && lnk_wr_valid;
  wire           walk_free = port_free && links_done && !lnk_wr_valid;
  wire           drop_rd_go = walk_free && drop_rd_req;
  wire           flush_rd_go = walk_free && !drop_rd_req && flush_rd_req;

  assign lnk_wr_ready = lnk_go;

  // A dropped chain joins a running walk by a link from the walk's tail,
  // written in the cycle it is taken, unless the walk stands on that tail
  assign drop_take    = drop_valid && (!drop_link_need || drop_link_go);

  wire nxt_req = init_active || s1_link_use || lnk_go || flush_link_go || drop_link_go ||
      drop_rd_go || flush_rd_go;
  wire nxt_we = init_active || spl_link || lnk_go || flush_link_go || drop_link_go;
  reg [SIW-1:0] nxt_addr;
  reg [SIW-1:0] nxt_wdata;

  always @(*) begin
    nxt_addr  = flush_rd_addr;
    nxt_wdata = lnk_wr_next;
    if (init_active) begin
      nxt_addr  = init_index;
      nxt_wdata = {SIW{1'b0}};
    end else if (deq_rd) begin
      nxt_addr = deq_rd_slot;
    end else if (spl_use) begin
      nxt_addr  = spl_link_slot;
      nxt_wdata = spl_link_data;
    end else if (flush_link_go) begin
      nxt_addr  = flush_link_addr;
      nxt_wdata = flush_link_data;
    end else if (drop_link_go) begin
      nxt_addr  = drop_link_addr;
      nxt_wdata = drop_link_data;
    end else if (lnk_go) begin
      nxt_addr = lnk_wr_slot;
    end else if (drop_rd_go) begin
      nxt_addr = drop_rd_addr;
    end
  end

  wire dsc_req = init_active || deq_rd || lnk_go;
  wire dsc_we = init_active || lnk_go;
  wire [SIW-1:0] dsc_addr = init_active ? init_index : deq_rd ? deq_rd_slot : lnk_wr_slot;
  wire [DESC_W-1:0] dsc_wdata = init_active ? {DESC_W{1'b0}} :
      {lnk_wr_crc, lnk_wr_bcnt, lnk_wr_pos};
  wire [DESC_W-1:0] dsc_rdata;

  /* verilator lint_off PINCONNECTEMPTY */
  gsf_ram_mirror_1p #(
      .DEPTH (IBUF_CELLS),
      .DATA_W(SIW)
  ) u_nxt (
      .clk          (clk),
      .rst_n        (rst_n),
      .req          (nxt_req),
      .we           (nxt_we),
      .addr         (nxt_addr),
      .wdata        (nxt_wdata),
      .rvalid       (),
      .rdata        (nxt_rdata),
      .rd_err_corr  (),
      .rd_err_uncorr(),
      .scrub_en     (scrub_en && init_done),
      .err_corr     (nxt_corr),
      .err_uncorr   (nxt_uncorr),
      .err_repair   (nxt_repair)
  );

  gsf_ram_1p #(
      .DEPTH (IBUF_CELLS),
      .DATA_W(DESC_W)
  ) u_dsc (
      .clk          (clk),
      .rst_n        (rst_n),
      .req          (dsc_req),
      .we           (dsc_we),
      .addr         (dsc_addr),
      .wdata        (dsc_wdata),
      .rvalid       (),
      .rdata        (dsc_rdata),
      .rd_err_corr  (),
      .rd_err_uncorr(dsc_rd_uncorr),
      .scrub_en     (scrub_en && init_done),
      .err_corr     (dsc_corr),
      .err_uncorr   (dsc_uncorr)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign dsc_pos = dsc_rdata[0+:`GSF_POS_W];
  assign dsc_bcnt = dsc_rdata[`GSF_POS_W+:`GSF_BCNT_W];
  assign dsc_crc = dsc_rdata[`GSF_POS_W+`GSF_BCNT_W+:`GSF_CRC16_W];

  // ----------------------------------------------------------------------------
  // Packet RAMs: cell count and next-packet link per first cell
  // ----------------------------------------------------------------------------
  assign cur_req_ready = init_done && !spl_pkt;

  wire               cur_go = cur_req_ready && cur_req_valid;

  wire               pcl_req = init_active || spl_pkt || (cur_go && !cur_req_write);
  wire               pcl_we = init_active || spl_pkt;
  wire [    SIW-1:0] pcl_addr = init_active ? init_index : spl_pkt ? spl_first : cur_req_slot;
  wire [PCELL_W-1:0] pcl_wdata = init_active ? {PCELL_W{1'b0}} : spl_cells;
  wire [PCELL_W-1:0] pcl_rdata;

  wire               pnx_req = init_active || cur_go;
  wire               pnx_we = init_active || cur_req_write;
  wire [    SIW-1:0] pnx_addr = init_active ? init_index : cur_req_slot;
  wire [    SIW-1:0] pnx_wdata = init_active ? {SIW{1'b0}} : cur_req_next;
  wire [    SIW-1:0] pnx_rdata;

  /* verilator lint_off PINCONNECTEMPTY */
  gsf_ram_1p #(
      .DEPTH (IBUF_CELLS),
      .DATA_W(PCELL_W)
  ) u_pcl (
      .clk          (clk),
      .rst_n        (rst_n),
      .req          (pcl_req),
      .we           (pcl_we),
      .addr         (pcl_addr),
      .wdata        (pcl_wdata),
      .rvalid       (),
      .rdata        (pcl_rdata),
      .rd_err_corr  (),
      .rd_err_uncorr(),
      .scrub_en     (scrub_en && init_done),
      .err_corr     (pcl_corr),
      .err_uncorr   (pcl_uncorr)
  );

  gsf_ram_mirror_1p #(
      .DEPTH (IBUF_CELLS),
      .DATA_W(SIW)
  ) u_pnx (
      .clk          (clk),
      .rst_n        (rst_n),
      .req          (pnx_req),
      .we           (pnx_we),
      .addr         (pnx_addr),
      .wdata        (pnx_wdata),
      .rvalid       (),
      .rdata        (pnx_rdata),
      .rd_err_corr  (),
      .rd_err_uncorr(),
      .scrub_en     (scrub_en && init_done),
      .err_corr     (pnx_corr),
      .err_uncorr   (pnx_uncorr),
      .err_repair   (pnx_repair)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Cursor read answer, registered
  reg               cur_rd_reg;
  reg               cur_rsp_valid_reg;
  reg [PCELL_W-1:0] cur_rsp_cells_reg;
  reg [    SIW-1:0] cur_rsp_next_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      cur_rd_reg        <= 1'b0;
      cur_rsp_valid_reg <= 1'b0;
    end else begin
      cur_rd_reg        <= cur_go && !cur_req_write;
      cur_rsp_valid_reg <= cur_rd_reg;
    end
  end

  always @(posedge clk) begin
    if (cur_rd_reg) begin
      cur_rsp_cells_reg <= pcl_rdata;
      cur_rsp_next_reg  <= pnx_rdata;
    end
  end

  assign cur_rsp_valid = cur_rsp_valid_reg;
  assign cur_rsp_cells = cur_rsp_cells_reg;
  assign cur_rsp_next  = cur_rsp_next_reg;

  // ----------------------------------------------------------------------------
  // Chain walkers
  // ----------------------------------------------------------------------------
  wire unused_flush_busy;
  wire unused_flush_need;
  wire unused_drop_busy;
  wire unused_drop_link_req;
  wire unused_drop_link_full;

  gsf_voq_walk #(
      .SIW       (SIW),
      .CNT_W     (CNT_W),
      .LINK_DEPTH(0)
  ) u_drop_walk (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_valid(drop_take),
      .load_head (drop_head),
      .load_tail (drop_tail),
      .load_cells({{(CNT_W - PCELL_W) {1'b0}}, drop_cells}),
      .busy      (unused_drop_busy),
      .rd_req    (drop_rd_req),
      .rd_addr   (drop_rd_addr),
      .rd_go     (drop_rd_go),
      .rd_data   (nxt_rdata),
      .link_need (drop_link_need),
      .link_req  (unused_drop_link_req),
      .link_full (unused_drop_link_full),
      .link_addr (drop_link_addr),
      .link_data (drop_link_data),
      .link_go   (drop_link_go),
      .push_valid(push_valid[0]),
      .push_slot (push_slot[0+:SIW]),
      .push_ready(push_ready[0])
  );

  gsf_voq_walk #(
      .SIW       (SIW),
      .CNT_W     (CNT_W),
      .LINK_DEPTH(FLUSH_LINK_DEPTH)
  ) u_flush_walk (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_valid(flush_load),
      .load_head (flush_head),
      .load_tail (flush_tail),
      .load_cells(flush_cells),
      .busy      (unused_flush_busy),
      .link_need (unused_flush_need),
      .rd_req    (flush_rd_req),
      .rd_addr   (flush_rd_addr),
      .rd_go     (flush_rd_go),
      .rd_data   (nxt_rdata),
      .link_req  (flush_link_pending),
      .link_full (flush_link_full),
      .link_addr (flush_link_addr),
      .link_data (flush_link_data),
      .link_go   (flush_link_go),
      .push_valid(push_valid[1]),
      .push_slot (push_slot[SIW+:SIW]),
      .push_ready(push_ready[1])
  );

endmodule
