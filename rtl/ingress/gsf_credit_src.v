// ============================================================================
// gsf_credit_src.v
// Credit table operation sources and timers
// ============================================================================
`include "gsf_defs.vh"

module gsf_credit_src #(
    parameter NODES     = 16,
    parameter CLASSES   = 4,
    parameter VOQ_W     = $clog2(NODES * CLASSES),
    parameter NODE_IW   = NODES > 1 ? $clog2(NODES) : 1,
    parameter EVQ_DEPTH = 4
) (
    input wire clk,
    input wire rst_n,

    // Initialization walk and time base
    output wire             init_active,
    output wire [VOQ_W-1:0] init_index,
    output wire             init_done,
    output wire [     15:0] now,

    // VOQ manager events, kept in arrival order
    input  wire                    pkt_valid,
    input  wire [       VOQ_W-1:0] pkt_voq,
    input  wire [ `GSF_SLOT_W-1:0] pkt_first,
    input  wire [             7:0] pkt_cells,
    input  wire                    flush_done_valid,
    input  wire [       VOQ_W-1:0] flush_done_voq,
    input  wire [            15:0] flush_done_cells,
    output wire                    evq_valid,
    output wire                    evq_is_flush,
    output wire [       VOQ_W-1:0] evq_voq,
    output wire [             7:0] evq_cells,
    output wire [ `GSF_SLOT_W-1:0] evq_slot,
    output wire [`GSF_COUNT_W-1:0] evq_flushed,
    input  wire                    evq_pop,

    // Freeze sequencer, one class at a time
    input  wire               fz_accept,
    input  wire [NODE_IW-1:0] fz_peer,
    input  wire                         fz_repeat,
    input  wire [`GSF_CE_STAMP_W-1:0] fz_epoch,
    input  wire                         fz_issue,
    output wire                         fz_active,
    output wire                         fz_again,
    output wire                         fz_ready,
    output wire [            VOQ_W-1:0] fz_voq,
    output wire [`GSF_CE_STAMP_W-1:0] fz_stamp,

    // Scan over the VOQs and refresh passes
    input  wire [     15:0] cfg_refresh_time,
    input  wire             scan_issue,
    output wire             scan_want,
    output wire [VOQ_W-1:0] scan_index,
    output wire             refresh_pass
);

  localparam VOQS = NODES * CLASSES;
  localparam CLASS_IW = CLASSES > 1 ? $clog2(CLASSES) : 1;
  localparam SW = `GSF_SLOT_W;
  localparam CW = `GSF_COUNT_W;
  localparam TW = 16;
  localparam SCAN_GAP = 3;
  localparam integer LAST_VOQ = VOQS - 1;
  localparam integer LAST_CLASS = CLASSES - 1;

  // Dequeues picked before the scheduler saw the freeze are in the pipeline
  // by then
  localparam FREEZE_WAIT = 5;

  // ----------------------------------------------------------------------------
  // Initialization
  // ----------------------------------------------------------------------------
  reg             init_active_reg;
  reg [VOQ_W-1:0] init_index_reg;
  reg             init_done_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      init_active_reg <= 1'b1;
      init_index_reg  <= {VOQ_W{1'b0}};
      init_done_reg   <= 1'b0;
    end else if (init_active_reg) begin
      init_index_reg <= init_index_reg + 1'b1;
      if (init_index_reg == LAST_VOQ[VOQ_W-1:0]) begin
        init_active_reg <= 1'b0;
        init_done_reg   <= 1'b1;
      end
    end
  end

  assign init_active = init_active_reg;
  assign init_index  = init_index_reg;
  assign init_done   = init_done_reg;

  // ----------------------------------------------------------------------------
  // Time base
  // ----------------------------------------------------------------------------
  reg [TW-1:0] now_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      now_reg <= {TW{1'b0}};
    end else begin
      now_reg <= now_reg + 1'b1;
    end
  end

  assign now = now_reg;

  // ----------------------------------------------------------------------------
  // VOQ manager events
  // ----------------------------------------------------------------------------
  // A pkt and a flush_done in the same cycle are queued pkt first, because
  // the splice that raised the pkt happened before the flush finished.
  localparam EV_W = 1 + VOQ_W + 8 + SW;
  localparam EVQ_PTR_W = $clog2(EVQ_DEPTH);
  localparam EVQ_CNT_W = $clog2(EVQ_DEPTH + 1);

  reg [EV_W-1:0] evq_mem[0:EVQ_DEPTH-1];
  reg [EVQ_PTR_W-1:0] evq_wr_reg;
  reg [EVQ_PTR_W-1:0] evq_rd_reg;
  reg [EVQ_CNT_W-1:0] evq_count_reg;
  wire [EV_W-1:0] evq_head = evq_mem[evq_rd_reg];

  // Flushed cell counts above 2047 never occur in either build
  wire [EV_W-1:0] pkt_entry = {1'b0, pkt_voq, pkt_cells, pkt_first};
  wire [EV_W-1:0] flush_entry = {1'b1, flush_done_voq, {(SW + 8 - 16) {1'b0}}, flush_done_cells};
  wire [EVQ_PTR_W-1:0] evq_wr_next = evq_wr_reg + 1'b1;

  always @(posedge clk) begin
    if (pkt_valid) begin
      evq_mem[evq_wr_reg] <= pkt_entry;
    end
    if (flush_done_valid) begin
      evq_mem[pkt_valid?evq_wr_next : evq_wr_reg] <= flush_entry;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      evq_wr_reg    <= {EVQ_PTR_W{1'b0}};
      evq_rd_reg    <= {EVQ_PTR_W{1'b0}};
      evq_count_reg <= {EVQ_CNT_W{1'b0}};
    end else begin
      evq_wr_reg <= evq_wr_reg + {{(EVQ_PTR_W - 1) {1'b0}}, pkt_valid}
          + {{(EVQ_PTR_W - 1) {1'b0}}, flush_done_valid};
      evq_rd_reg <= evq_rd_reg + {{(EVQ_PTR_W - 1) {1'b0}}, evq_pop};
      evq_count_reg <= evq_count_reg + {{(EVQ_CNT_W - 1) {1'b0}}, pkt_valid}
          + {{(EVQ_CNT_W - 1) {1'b0}}, flush_done_valid} - {{(EVQ_CNT_W - 1) {1'b0}}, evq_pop};
    end
  end

  assign evq_valid    = (evq_count_reg != {EVQ_CNT_W{1'b0}});
  assign evq_is_flush = evq_head[EV_W-1];
  assign evq_voq      = evq_head[EV_W-2-:VOQ_W];
  assign evq_cells    = evq_head[SW+:8];
  assign evq_slot     = evq_head[SW-1:0];
  assign evq_flushed  = evq_head[CW-1:0];

  // ----------------------------------------------------------------------------
  // Freeze sequencer
  // ----------------------------------------------------------------------------
  // Class ops start FREEZE_WAIT cycles after dest_frozen rises, so every
  // dequeue picked before the freeze is in the STATE entry with its
  // sequence and inside bit.
  reg                fz_active_reg;
  reg [ NODE_IW-1:0] fz_peer_reg;
  reg [CLASS_IW-1:0] fz_class_reg;
  reg [         2:0] fz_wait_reg;
  reg                fz_repeat_reg;

  // Stamp of the freeze epoch, which the peer controller matches to its own
  // before it keeps a state entry
  reg [`GSF_CE_STAMP_W-1:0] fz_stamp_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      fz_active_reg <= 1'b0;
      fz_peer_reg   <= {NODE_IW{1'b0}};
      fz_class_reg  <= {CLASS_IW{1'b0}};
      fz_wait_reg   <= 3'd0;
      fz_repeat_reg <= 1'b0;
    end else if (fz_accept) begin
      fz_active_reg <= 1'b1;
      fz_peer_reg   <= fz_peer;
      fz_repeat_reg <= fz_repeat;
      fz_class_reg  <= {CLASS_IW{1'b0}};
      fz_wait_reg   <= FREEZE_WAIT[2:0];
    end else if (fz_active_reg) begin
      if (fz_wait_reg != 3'd0) begin
        fz_wait_reg <= fz_wait_reg - 1'b1;
      end else if (fz_issue) begin
        fz_class_reg <= fz_class_reg + 1'b1;
        if (fz_class_reg == LAST_CLASS[CLASS_IW-1:0]) begin
          fz_active_reg <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (fz_accept) begin
      fz_stamp_reg <= fz_epoch;
    end
  end

  assign fz_active = fz_active_reg;
  assign fz_again  = fz_repeat_reg;
  assign fz_ready  = fz_active_reg && (fz_wait_reg == 3'd0);
  assign fz_voq    = {fz_peer_reg, fz_class_reg};
  assign fz_stamp  = fz_stamp_reg;

  // ----------------------------------------------------------------------------
  // Scan and refresh timer
  // ----------------------------------------------------------------------------
  reg [VOQ_W-1:0] scan_index_reg;
  reg [1:0] scan_gap_reg;
  reg [TW-1:0] refresh_timer_reg;
  reg refresh_armed_reg;
  reg refresh_pass_reg;
  wire scan_last = (scan_index_reg == LAST_VOQ[VOQ_W-1:0]);
  wire refresh_due = (cfg_refresh_time != {TW{1'b0}})
      && (refresh_timer_reg >= cfg_refresh_time - 1'b1);

  always @(posedge clk) begin
    if (!rst_n) begin
      scan_index_reg    <= {VOQ_W{1'b0}};
      scan_gap_reg      <= SCAN_GAP[1:0];
      refresh_timer_reg <= {TW{1'b0}};
      refresh_armed_reg <= 1'b0;
      refresh_pass_reg  <= 1'b0;
    end else begin
      if (scan_issue) begin
        scan_gap_reg   <= SCAN_GAP[1:0];
        scan_index_reg <= scan_last ? {VOQ_W{1'b0}} : scan_index_reg + 1'b1;
      end else if (init_done_reg && (scan_gap_reg != 2'd0)) begin
        scan_gap_reg <= scan_gap_reg - 1'b1;
      end

      if (refresh_due || (cfg_refresh_time == {TW{1'b0}})) begin
        refresh_timer_reg <= {TW{1'b0}};
      end else begin
        refresh_timer_reg <= refresh_timer_reg + 1'b1;
      end

      // A refresh pass covers one whole walk starting at VOQ 0
      if (scan_issue && scan_last) begin
        refresh_pass_reg  <= refresh_armed_reg;
        refresh_armed_reg <= refresh_due;
      end else if (refresh_due) begin
        refresh_armed_reg <= 1'b1;
      end
    end
  end

  assign scan_want    = (scan_gap_reg == 2'd0);
  assign scan_index   = scan_index_reg;
  assign refresh_pass = refresh_pass_reg;

endmodule
