// ============================================================================
// gsf_reasm_out.v
// Egress link RAM, output list and discards
// ============================================================================
`include "gsf_defs.vh"

module gsf_reasm_out #(
    parameter EBUF_CELLS = 1024,
    parameter FLOW_W     = 6,
    parameter CLASS_IW   = 2
) (
    input wire clk,
    input wire rst_n,
    input wire port_rst_n,
    input wire scrub_en,

    // Link RAM initialization, one slot a cycle
    input wire                   init_valid,
    input wire [`GSF_SLOT_W-1:0] init_slot,

    // Chain write from the update stage, always taken
    input wire                   chain_valid,
    input wire [`GSF_SLOT_W-1:0] chain_slot,
    input wire [`GSF_SLOT_W-1:0] chain_next,
    input wire [`GSF_BCNT_W-1:0] chain_obytes,
    input wire                   chain_eop,
    input wire [     FLOW_W-1:0] chain_flow,

    // Good packets onto the output list
    input  wire                   s_splice_valid,
    output wire                   s_splice_ready,
    input  wire [`GSF_SLOT_W-1:0] s_splice_head,
    input  wire [`GSF_SLOT_W-1:0] s_splice_tail,
    input  wire [            7:0] s_splice_cells,
    input  wire [`GSF_BCNT_W-1:0] s_splice_obytes,
    input  wire                   s_splice_eop,
    input  wire [     FLOW_W-1:0] s_splice_flow,

    // Chains to discard
    input  wire                   s_disc_valid,
    output wire                   s_disc_ready,
    input  wire [`GSF_SLOT_W-1:0] s_disc_head,
    input  wire [            7:0] s_disc_cells,

    // Buffer reads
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

    // Freed slots
    output wire                   m_out_free_valid,
    input  wire                   m_out_free_ready,
    output wire [`GSF_SLOT_W-1:0] m_out_free_slot,
    output wire                   m_disc_free_valid,
    input  wire                   m_disc_free_ready,
    output wire [`GSF_SLOT_W-1:0] m_disc_free_slot,
    output wire [            1:0] space_cells,

    // Events and errors
    output wire ev_pkt_out,
    output wire ecc_corr,
    output wire ecc_uncorr,
    output wire ecc_repair
);

  localparam SW = `GSF_SLOT_W;
  localparam BW = `GSF_BCNT_W;
  localparam ADDR_W = $clog2(EBUF_CELLS);

  // Link entry {flow, end of packet, output bytes, next}
  localparam INFO_W = FLOW_W + 1 + BW;
  localparam LINK_W = INFO_W + SW;

  localparam [7:0] CELLS_ONE = 8'd1;

  // ----------------------------------------------------------------------------
  // Link RAM ports
  // ----------------------------------------------------------------------------
  reg walk_busy_reg;
  reg [ADDR_W:0] list_count_reg;
  reg [SW-1:0] list_head_reg;
  reg [SW-1:0] list_tail_reg;
  reg [INFO_W-1:0] list_tail_info_reg;
  reg disc_active_reg;
  reg disc_busy_reg;
  reg [SW-1:0] disc_slot_reg;
  reg [7:0] disc_left_reg;

  wire walk_direct;
  wire walk_read;
  wire walk_return;
  wire splice_write;
  wire splice_take;
  wire disc_read;

  // The small build addresses with the low slot bits only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SW-1:0] link_wr_slot = init_valid ? init_slot : chain_valid ? chain_slot : list_tail_reg;
  wire [SW-1:0] link_rd_slot = walk_read ? list_head_reg : disc_slot_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  wire link_wr_req = init_valid || chain_valid || splice_write;
  wire [LINK_W-1:0] link_wr_data = init_valid ? {LINK_W{1'b0}} :
                                   chain_valid ? {chain_flow, chain_eop, chain_obytes, chain_next} :
                                                 {list_tail_info_reg, s_splice_head};
  wire link_rd_req = walk_read || disc_read;
  /* verilator lint_off UNUSEDSIGNAL */
  wire link_rvalid;
  wire link_rd_corr;
  wire link_rd_uncorr;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [LINK_W-1:0] link_rdata;

  gsf_ram_mirror_2p #(
      .DEPTH (EBUF_CELLS),
      .DATA_W(LINK_W)
  ) u_link_ram (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd_req       (link_rd_req),
      .rd_addr      (link_rd_slot[ADDR_W-1:0]),
      .rvalid       (link_rvalid),
      .rdata        (link_rdata),
      .rd_err_corr  (link_rd_corr),
      .rd_err_uncorr(link_rd_uncorr),
      .wr_req       (link_wr_req),
      .wr_addr      (link_wr_slot[ADDR_W-1:0]),
      .wr_data      (link_wr_data),
      .scrub_en     (scrub_en),
      .err_corr     (ecc_corr),
      .err_uncorr   (ecc_uncorr),
      .err_repair   (ecc_repair)
  );

  wire [SW-1:0] link_next = link_rdata[SW-1:0];
  wire [INFO_W-1:0] link_info = link_rdata[LINK_W-1:SW];

  // ----------------------------------------------------------------------------
  // Cells toward the output
  // ----------------------------------------------------------------------------
  wire queue_room;
  wire queue_pop;
  wire queue_push = walk_direct || walk_return;
  wire [SW-1:0] queue_push_slot = list_head_reg;
  wire [INFO_W-1:0] queue_push_info = walk_direct ? list_tail_info_reg : link_info;

  // ----------------------------------------------------------------------------
  // Output list
  // ----------------------------------------------------------------------------
  // Only the tail entry is unwritten, so the walk reads the head entry
  // while two or more cells are listed and takes a lone tail from registers.
  assign walk_direct = !walk_busy_reg && queue_room && (list_count_reg == 1);
  assign walk_read   = !walk_busy_reg && queue_room && (list_count_reg > 1);
  assign walk_return = walk_busy_reg;

  wire            list_take = walk_direct || walk_return;
  wire [ADDR_W:0] list_left = list_count_reg - {{ADDR_W{1'b0}}, list_take};
  assign splice_take = s_splice_valid && ((list_left == 0) || !chain_valid);
  assign splice_write = s_splice_valid && (list_left != 0) && !chain_valid;
  assign s_splice_ready = splice_take;

  always @(posedge clk) begin
    if (!rst_n) begin
      walk_busy_reg  <= 1'b0;
      list_count_reg <= {(ADDR_W + 1) {1'b0}};
    end else begin
      walk_busy_reg <= walk_read;
      list_count_reg <= list_left + (splice_take ? {{(ADDR_W - 7) {1'b0}}, s_splice_cells} :
                                                   {(ADDR_W + 1) {1'b0}});
    end
  end

  always @(posedge clk) begin
    if (splice_take && (list_left == 0)) begin
      list_head_reg <= s_splice_head;
    end else if (walk_return) begin
      list_head_reg <= link_next;
    end
    if (splice_take) begin
      list_tail_reg      <= s_splice_tail;
      list_tail_info_reg <= {s_splice_flow, s_splice_eop, s_splice_obytes};
    end
  end

  // ----------------------------------------------------------------------------
  // Discard walk
  // ----------------------------------------------------------------------------
  wire disc_free_full;
  wire disc_free_empty;
  wire disc_last = disc_active_reg && !disc_busy_reg && (disc_left_reg == CELLS_ONE);
  assign disc_read = disc_active_reg && !disc_busy_reg && (disc_left_reg != CELLS_ONE) &&
                     !walk_read && !disc_free_full;
  // A read in flight finds room, because disc_read waited for it
  wire disc_free_push = (disc_last && !disc_free_full) || disc_busy_reg;
  assign s_disc_ready = !disc_active_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      disc_active_reg <= 1'b0;
      disc_busy_reg   <= 1'b0;
    end else begin
      disc_busy_reg <= disc_read;
      if (s_disc_valid && s_disc_ready) begin
        disc_active_reg <= 1'b1;
      end else if (disc_last && !disc_free_full) begin
        disc_active_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (s_disc_valid && s_disc_ready) begin
      disc_slot_reg <= s_disc_head;
      disc_left_reg <= s_disc_cells;
    end else if (disc_busy_reg) begin
      disc_slot_reg <= link_next;
      disc_left_reg <= disc_left_reg - CELLS_ONE;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] disc_free_count;
  /* verilator lint_on UNUSEDSIGNAL */

  gsf_fifo #(
      .WIDTH(SW),
      .DEPTH(2)
  ) u_disc_free_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (disc_free_push),
      .push_data(disc_slot_reg),
      .full     (disc_free_full),
      .pop      (m_disc_free_valid && m_disc_free_ready),
      .pop_data (m_disc_free_slot),
      .empty    (disc_free_empty),
      .count    (disc_free_count)
  );

  assign m_disc_free_valid = !disc_free_empty;

  // ----------------------------------------------------------------------------
  // Cell queue and packet port
  // ----------------------------------------------------------------------------
  gsf_reasm_out_port #(
      .FLOW_W  (FLOW_W),
      .CLASS_IW(CLASS_IW)
  ) u_port (
      .clk             (clk),
      .rst_n           (rst_n),
      .port_rst_n      (port_rst_n),
      .walk_busy       (walk_busy_reg),
      .queue_room      (queue_room),
      .queue_push      (queue_push),
      .queue_push_slot (queue_push_slot),
      .queue_push_info (queue_push_info),
      .queue_pop       (queue_pop),
      .out_rd_valid    (out_rd_valid),
      .out_rd_ready    (out_rd_ready),
      .out_rd_slot     (out_rd_slot),
      .out_rd_half     (out_rd_half),
      .out_rsp_valid   (out_rsp_valid),
      .out_rsp_uncorr  (out_rsp_uncorr),
      .out_rsp_data    (out_rsp_data),
      .m_axis_tvalid   (m_axis_tvalid),
      .m_axis_tready   (m_axis_tready),
      .m_axis_tdata    (m_axis_tdata),
      .m_axis_tkeep    (m_axis_tkeep),
      .m_axis_tlast    (m_axis_tlast),
      .m_axis_tid      (m_axis_tid),
      .m_axis_tuser    (m_axis_tuser),
      .m_out_free_valid(m_out_free_valid),
      .m_out_free_ready(m_out_free_ready),
      .m_out_free_slot (m_out_free_slot),
      .ev_pkt_out      (ev_pkt_out)
  );

  // ----------------------------------------------------------------------------
  // Freed space
  // ----------------------------------------------------------------------------
  // Space is reported a cycle after the slot leaves, from a flop
  reg [1:0] space_cells_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      space_cells_reg <= 2'd0;
    end else begin
      space_cells_reg <= {1'b0, queue_pop} + {1'b0, disc_free_push};
    end
  end

  assign space_cells = space_cells_reg;

endmodule
