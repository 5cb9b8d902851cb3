// ============================================================================
// gsf_credit_io.v
// Credit table cursor, entry and retry queues
// ============================================================================
`include "gsf_defs.vh"

module gsf_credit_io #(
    parameter VOQ_W       = 6,
    parameter CE_DEPTH    = 2,
    parameter CUR_DEPTH   = 2,
    parameter RSP_DEPTH   = 2,
    parameter RETRY_DEPTH = 2,
    parameter CE_IN_DEPTH = 2
) (
    input wire clk,
    input wire rst_n,
    input wire init_done,

    // Credit entries in, and the head entry offered to S0
    input  wire                   ce_in_valid,
    output wire                   ce_in_ready,
    input  wire [`GSF_CENT_W-1:0] ce_in,
    output wire                   ce_head_valid,
    output wire [`GSF_CENT_W-1:0] ce_head,
    input  wire                   ce_head_pop,

    // Words leaving S3
    input wire [      VOQ_W-1:0] s3_voq,
    input wire                   s3_cur_push,
    input wire                   s3_cur_write,
    input wire [`GSF_SLOT_W-1:0] s3_cur_slot,
    input wire [`GSF_SLOT_W-1:0] s3_cur_next,
    input wire                   s3_ce_push,
    input wire [`GSF_CENT_W-1:0] s3_ce_data,
    input wire                   s3_defer,

    // Cursor requests to the VOQ manager and their answers
    output wire                           cur_req_valid,
    input  wire                           cur_req_ready,
    output wire                           cur_req_write,
    output wire [        `GSF_SLOT_W-1:0] cur_req_slot,
    output wire [        `GSF_SLOT_W-1:0] cur_req_next,
    output wire [$clog2(CUR_DEPTH+1)-1:0] cur_count,
    input  wire                           cur_rsp_valid,
    input  wire [                    7:0] cur_rsp_cells,
    input  wire [        `GSF_SLOT_W-1:0] cur_rsp_next,
    output wire                           rsp_ready,
    output wire [              VOQ_W-1:0] rsp_voq,
    output wire [        `GSF_SLOT_W-1:0] rsp_track,
    output wire [                    7:0] rsp_cells,
    output wire [        `GSF_SLOT_W-1:0] rsp_next,
    input  wire                           rsp_pop,
    output wire                           read_room,

    // Credit entries out
    output wire                          ce_out_valid,
    input  wire                          ce_out_ready,
    output wire [       `GSF_CENT_W-1:0] ce_out,
    output wire [$clog2(CE_DEPTH+1)-1:0] ce_count,

    // VOQs whose entry found no room
    output wire             retry_valid,
    output wire [VOQ_W-1:0] retry_voq,
    input  wire             retry_pop
);

  localparam SW = `GSF_SLOT_W;
  localparam TRACK_W = VOQ_W + SW;
  localparam RSP_W = 8 + SW;
  localparam RSP_CNT_W = $clog2(RSP_DEPTH + 1);
  localparam CUR_ENTRY_W = 1 + 2 * SW;

  // ----------------------------------------------------------------------------
  // Credit entries in
  // ----------------------------------------------------------------------------
  // Entries wait here for the S0 slot, so ce_in_ready comes from the count
  // flops alone. Two entries keep one per cycle flowing while S0 takes one.
  wire ce_in_full;
  wire ce_in_empty;

  assign ce_in_ready = init_done && !ce_in_full;

  /* verilator lint_off PINCONNECTEMPTY */
  gsf_fifo #(
      .WIDTH(`GSF_CENT_W),
      .DEPTH(CE_IN_DEPTH)
  ) u_ce_in_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (ce_in_valid && ce_in_ready),
      .push_data(ce_in),
      .full     (ce_in_full),
      .pop      (ce_head_pop),
      .pop_data (ce_head),
      .empty    (ce_in_empty),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign ce_head_valid = !ce_in_empty;

  // ----------------------------------------------------------------------------
  // Cursor responses
  // ----------------------------------------------------------------------------
  // Every read issued pushes its VOQ and slot, every response its data. Both
  // queues pop together when the cursor step enters the pipeline.
  wire                 track_push = s3_cur_push && !s3_cur_write;
  wire [  TRACK_W-1:0] track_head;
  wire                 track_empty;
  wire [    RSP_W-1:0] rsp_head;
  wire                 rsp_empty;
  reg  [RSP_CNT_W-1:0] reads_out_reg;

  /* verilator lint_off PINCONNECTEMPTY */
  gsf_fifo #(
      .WIDTH(TRACK_W),
      .DEPTH(RSP_DEPTH)
  ) u_track_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (track_push),
      .push_data({s3_voq, s3_cur_slot}),
      .full     (),
      .pop      (rsp_pop),
      .pop_data (track_head),
      .empty    (track_empty),
      .count    ()
  );

  gsf_fifo #(
      .WIDTH(RSP_W),
      .DEPTH(RSP_DEPTH)
  ) u_rsp_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (cur_rsp_valid),
      .push_data({cur_rsp_cells, cur_rsp_next}),
      .full     (),
      .pop      (rsp_pop),
      .pop_data (rsp_head),
      .empty    (rsp_empty),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign rsp_ready = !rsp_empty && !track_empty;
  assign rsp_voq   = track_head[SW+:VOQ_W];
  assign rsp_track = track_head[SW-1:0];
  assign rsp_cells = rsp_head[SW+:8];
  assign rsp_next  = rsp_head[SW-1:0];

  // Outstanding cursor reads
  always @(posedge clk) begin
    if (!rst_n) begin
      reads_out_reg <= {RSP_CNT_W{1'b0}};
    end else begin
      reads_out_reg <= reads_out_reg + {{(RSP_CNT_W - 1) {1'b0}}, track_push}
          - {{(RSP_CNT_W - 1) {1'b0}}, rsp_pop};
    end
  end

  assign read_room = ({1'b0, reads_out_reg} + {{RSP_CNT_W{1'b0}}, track_push}) < RSP_DEPTH;

  // ----------------------------------------------------------------------------
  // Output queues
  // ----------------------------------------------------------------------------
  wire                   ce_empty;
  wire                   cur_empty;
  wire [CUR_ENTRY_W-1:0] cur_head;

  /* verilator lint_off PINCONNECTEMPTY */
  gsf_fifo #(
      .WIDTH(`GSF_CENT_W),
      .DEPTH(CE_DEPTH)
  ) u_ce_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (s3_ce_push),
      .push_data(s3_ce_data),
      .full     (),
      .pop      (ce_out_valid && ce_out_ready),
      .pop_data (ce_out),
      .empty    (ce_empty),
      .count    (ce_count)
  );

  gsf_fifo #(
      .WIDTH(CUR_ENTRY_W),
      .DEPTH(CUR_DEPTH)
  ) u_cur_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (s3_cur_push),
      .push_data({s3_cur_write, s3_cur_slot, s3_cur_next}),
      .full     (),
      .pop      (cur_req_valid && cur_req_ready),
      .pop_data (cur_head),
      .empty    (cur_empty),
      .count    (cur_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign ce_out_valid  = !ce_empty;
  assign cur_req_valid = !cur_empty;
  assign cur_req_write = cur_head[CUR_ENTRY_W-1];
  assign cur_req_slot  = cur_head[SW+:SW];
  assign cur_req_next  = cur_head[SW-1:0];

  // ----------------------------------------------------------------------------
  // Deferred credit entries
  // ----------------------------------------------------------------------------
  // An op that found no room for its entry queues its VOQ for a retry. When
  // this queue is full the scan sends the entry on its next visit.
  wire retry_full;
  wire retry_empty;

  /* verilator lint_off PINCONNECTEMPTY */
  gsf_fifo #(
      .WIDTH(VOQ_W),
      .DEPTH(RETRY_DEPTH)
  ) u_retry_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (s3_defer && !retry_full),
      .push_data(s3_voq),
      .full     (retry_full),
      .pop      (retry_pop),
      .pop_data (retry_voq),
      .empty    (retry_empty),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign retry_valid = !retry_empty;

endmodule
