// ============================================================================
// gsf_reasm_crc.v
// Reassembly CRC pass: cell queue and half reads
// ============================================================================
`include "gsf_defs.vh"

module gsf_reasm_crc #(
    parameter FLOW_W   = 6,
    parameter CLASS_IW = 2
) (
    input wire clk,
    input wire rst_n,
    input wire open,

    // Released cells and lost markers
    input  wire                    s_rel_valid,
    output wire                    s_rel_ready,
    input  wire [`GSF_RDESC_W-1:0] s_rel_desc,

    // Open packet drops
    input  wire              drop_valid,
    output wire              drop_ready,
    input  wire [FLOW_W-1:0] drop_flow,

    // Buffer reads, bit 0 on bank L
    output wire [              1:0] crc_rd_valid,
    input  wire [              1:0] crc_rd_ready,
    output wire [2*`GSF_SLOT_W-1:0] crc_rd_slot,
    input  wire [              1:0] crc_rsp_valid,
    input  wire [              1:0] crc_rsp_uncorr,
    input  wire [2*`GSF_HALF_W-1:0] crc_rsp_data,

    // Operations in arrival order {bad, cell CRC, drop, release descriptor}
    output wire                                 m_op_valid,
    output wire [`GSF_RDESC_W+`GSF_CRC32_W+1:0] m_op_data,
    input  wire                                 m_op_pop
);

  localparam HW = `GSF_HALF_W;
  localparam SW = `GSF_SLOT_W;
  localparam BW = `GSF_BCNT_W;
  localparam RDW = `GSF_RDESC_W;
  localparam CRC_W = `GSF_CRC32_W;
  localparam CELL_BITS = `GSF_PAYLOAD_W;
  localparam NODE_IW = FLOW_W - CLASS_IW;

  localparam QUEUE_DEPTH = 8;
  localparam INDEX_W = 3;
  localparam PTR_W = INDEX_W + 1;
  // Releases that can still be ahead of a drop in the resequencer's E1
  // register and output FIFO once its query found nothing owed to the flow
  localparam [2:0] RELEASES_AHEAD = 3'd5;
  localparam ENTRY_W = RDW + 1;
  localparam TAG_W = INDEX_W + BW;

  localparam [BW-1:0] HALF_BYTES = `GSF_HALF_BYTES;
  localparam [CRC_W-1:0] POLY = 32'hEDB8_8320;
  localparam [PTR_W-1:0] PTR_ROOM = QUEUE_DEPTH - 2;

  // ----------------------------------------------------------------------------
  // Cell CRC masks
  // ----------------------------------------------------------------------------
  // The cell CRC runs from zero over all 56 bytes, so it is linear in the
  // cell bits. Payload bit i of the cell reaches the result as the
  // polynomial stepped through the 447 - i bits that follow it. Row j of a
  // half holds the half bits that feed result bit j.
  function [CRC_W*HW-1:0] half_rows;
    input integer half;
    integer stream_bit;
    integer row;
    reg [CRC_W-1:0] column;
    begin
      half_rows = {CRC_W * HW{1'b0}};
      column    = POLY;
      for (stream_bit = CELL_BITS - 1; stream_bit >= 0; stream_bit = stream_bit - 1) begin
        if ((stream_bit >= half * HW) && (stream_bit < (half + 1) * HW)) begin
          for (row = 0; row < CRC_W; row = row + 1) begin
            half_rows[row*HW+stream_bit-half*HW] = column[row];
          end
        end
        column = column[0] ? ((column >> 1) ^ POLY) : (column >> 1);
      end
    end
  endfunction

  localparam [CRC_W*HW-1:0] LEFT_ROWS = half_rows(0);
  localparam [CRC_W*HW-1:0] RIGHT_ROWS = half_rows(1);

  // ----------------------------------------------------------------------------
  // Cell queue
  // ----------------------------------------------------------------------------
  reg [PTR_W-1:0] wr_ptr_reg;
  reg [PTR_W-1:0] rd_ptr_reg;
  reg [PTR_W-1:0] left_ptr_reg;
  reg [PTR_W-1:0] right_ptr_reg;
  reg [QUEUE_DEPTH*ENTRY_W-1:0] entry_reg;
  reg [QUEUE_DEPTH*CRC_W-1:0] entry_crc_reg;
  reg [QUEUE_DEPTH-1:0] entry_bad_reg;

  reg room_reg;

  // A release and a drop of the same cycle both enter, the release first.
  // Room is worked out from the next pointers. A drop also waits until no
  // release is offered or RELEASES_AHEAD releases have entered since it
  // was offered, so it never overtakes a lost marker of its flow.
  reg [2:0] fence_reg;
  reg drop_taken_reg;

  // The drop is loaded from the held offer and acknowledged a cycle later
  // from a flop, so no path runs from s_rel_valid to drop_ready. The offer
  // stays valid and unchanged until then.
  wire drop_load = drop_valid && !drop_taken_reg && open && room_reg &&
                   (!s_rel_valid || (fence_reg == RELEASES_AHEAD));

  assign drop_ready  = drop_taken_reg;
  assign s_rel_ready = open && room_reg;

  wire rel_load = s_rel_valid && s_rel_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      fence_reg      <= 3'd0;
      drop_taken_reg <= 1'b0;
    end else begin
      drop_taken_reg <= drop_load;
      if (!drop_valid || drop_load || drop_taken_reg) begin
        fence_reg <= 3'd0;
      end else if (rel_load && (fence_reg != RELEASES_AHEAD)) begin
        fence_reg <= fence_reg + 3'd1;
      end
    end
  end

  wire [`GSF_NODE_W-1:0] drop_src = {
    {(`GSF_NODE_W - NODE_IW) {1'b0}}, drop_flow[FLOW_W-1:CLASS_IW]
  };
  wire [`GSF_CLASS_W-1:0] drop_class = {
    {(`GSF_CLASS_W - CLASS_IW) {1'b0}}, drop_flow[CLASS_IW-1:0]
  };
  reg [RDW-1:0] drop_desc;
  always @(*) begin
    drop_desc                = {RDW{1'b0}};
    drop_desc[`GSF_RD_SRC]   = drop_src;
    drop_desc[`GSF_RD_CLASS] = drop_class;
  end

  wire [INDEX_W-1:0] load_index = wr_ptr_reg[INDEX_W-1:0];
  wire [INDEX_W-1:0] drop_index = load_index + {{(INDEX_W - 1) {1'b0}}, rel_load};
  wire [PTR_W-1:0] load_count = {{(PTR_W - 1) {1'b0}}, drop_load} +
                                {{(PTR_W - 1) {1'b0}}, rel_load};

  // ----------------------------------------------------------------------------
  // Half request stages, each bank in queue order
  // ----------------------------------------------------------------------------
  // Each bank's request leaves from its own registers, so the queue index
  // never reaches a buffer bank address. Lost markers and drops read
  // nothing, and short cells read no R half.
  wire [INDEX_W-1:0] left_index = left_ptr_reg[INDEX_W-1:0];
  wire [INDEX_W-1:0] right_index = right_ptr_reg[INDEX_W-1:0];
  wire [ENTRY_W-1:0] left_entry = entry_reg[left_index*ENTRY_W+:ENTRY_W];
  wire [ENTRY_W-1:0] right_entry = entry_reg[right_index*ENTRY_W+:ENTRY_W];
  wire left_pending = (left_ptr_reg != wr_ptr_reg);
  wire right_pending = (right_ptr_reg != wr_ptr_reg);
  wire left_need = !left_entry[RDW] && !left_entry[`GSF_RD_LOST];
  wire right_need = !right_entry[RDW] && !right_entry[`GSF_RD_LOST] &&
                    (right_entry[`GSF_RD_BCNT] > HALF_BYTES);

  reg [1:0] stage_valid_reg;
  reg [SW-1:0] left_slot_reg;
  reg [SW-1:0] right_slot_reg;
  reg [TAG_W-1:0] left_stage_tag_reg;
  reg [TAG_W-1:0] right_stage_tag_reg;

  wire [1:0] read_go = stage_valid_reg & crc_rd_ready;
  wire [1:0] stage_open = ~stage_valid_reg | crc_rd_ready;
  wire left_step = left_pending && stage_open[0];
  wire right_step = right_pending && stage_open[1];
  wire left_fill = left_step && left_need;
  wire right_fill = right_step && right_need;

  assign crc_rd_valid = stage_valid_reg;
  assign crc_rd_slot  = {right_slot_reg, left_slot_reg};

  wire [PTR_W-1:0] wr_ptr_next = wr_ptr_reg + load_count;
  wire [PTR_W-1:0] rd_ptr_next = rd_ptr_reg + {{(PTR_W - 1) {1'b0}}, m_op_pop};
  wire [PTR_W-1:0] used_next = wr_ptr_next - rd_ptr_next;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg      <= {PTR_W{1'b0}};
      rd_ptr_reg      <= {PTR_W{1'b0}};
      left_ptr_reg    <= {PTR_W{1'b0}};
      right_ptr_reg   <= {PTR_W{1'b0}};
      room_reg        <= 1'b1;
      stage_valid_reg <= 2'b00;
    end else begin
      wr_ptr_reg <= wr_ptr_next;
      rd_ptr_reg <= rd_ptr_next;
      room_reg   <= (used_next <= PTR_ROOM);
      if (left_step) begin
        left_ptr_reg <= left_ptr_reg + 1'b1;
      end
      if (right_step) begin
        right_ptr_reg <= right_ptr_reg + 1'b1;
      end
      if (stage_open[0]) begin
        stage_valid_reg[0] <= left_fill;
      end
      if (stage_open[1]) begin
        stage_valid_reg[1] <= right_fill;
      end
    end
  end

  always @(posedge clk) begin
    if (left_fill) begin
      left_slot_reg      <= left_entry[`GSF_RD_SLOT];
      left_stage_tag_reg <= {left_index, left_entry[`GSF_RD_BCNT]};
    end
    if (right_fill) begin
      right_slot_reg      <= right_entry[`GSF_RD_SLOT];
      right_stage_tag_reg <= {right_index, right_entry[`GSF_RD_BCNT]};
    end
  end

  // ----------------------------------------------------------------------------
  // Reads in flight
  // ----------------------------------------------------------------------------
  // Answers come back in request order per bank, after a delay that depends
  // on the other readers, so each bank keeps its tags in a small FIFO. The
  // buffer holds at most four reads of one reader.
  localparam TAG_DEPTH = 4;

  wire [              TAG_W-1:0] left_tag;
  wire [              TAG_W-1:0] right_tag;
  reg  [        QUEUE_DEPTH-1:0] left_wait_reg;
  reg  [        QUEUE_DEPTH-1:0] right_wait_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                           left_tags_full;
  wire                           right_tags_full;
  wire                           left_tags_empty;
  wire                           right_tags_empty;
  wire [$clog2(TAG_DEPTH+1)-1:0] left_tags_count;
  wire [$clog2(TAG_DEPTH+1)-1:0] right_tags_count;
  /* verilator lint_on UNUSEDSIGNAL */

  gsf_fifo #(
      .WIDTH(TAG_W),
      .DEPTH(TAG_DEPTH)
  ) u_left_tags (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (read_go[0]),
      .push_data(left_stage_tag_reg),
      .full     (left_tags_full),
      .pop      (crc_rsp_valid[0]),
      .pop_data (left_tag),
      .empty    (left_tags_empty),
      .count    (left_tags_count)
  );

  gsf_fifo #(
      .WIDTH(TAG_W),
      .DEPTH(TAG_DEPTH)
  ) u_right_tags (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (read_go[1]),
      .push_data(right_stage_tag_reg),
      .full     (right_tags_full),
      .pop      (crc_rsp_valid[1]),
      .pop_data (right_tag),
      .empty    (right_tags_empty),
      .count    (right_tags_count)
  );

  wire [INDEX_W-1:0] left_tag_index = left_tag[TAG_W-1:BW];
  wire [INDEX_W-1:0] right_tag_index = right_tag[TAG_W-1:BW];
  wire [     BW-1:0] left_bcnt = left_tag[BW-1:0];
  wire [     BW-1:0] right_bcnt = right_tag[BW-1:0];

  // An entry waits from the fill of its stage until its answer
  genvar entry;
  generate
    for (entry = 0; entry < QUEUE_DEPTH; entry = entry + 1) begin : g_wait
      always @(posedge clk) begin
        if (!rst_n) begin
          left_wait_reg[entry]  <= 1'b0;
          right_wait_reg[entry] <= 1'b0;
        end else begin
          if (left_fill && (left_index == entry)) begin
            left_wait_reg[entry] <= 1'b1;
          end else if (crc_rsp_valid[0] && (left_tag_index == entry)) begin
            left_wait_reg[entry] <= 1'b0;
          end
          if (right_fill && (right_index == entry)) begin
            right_wait_reg[entry] <= 1'b1;
          end else if (crc_rsp_valid[1] && (right_tag_index == entry)) begin
            right_wait_reg[entry] <= 1'b0;
          end
        end
      end
    end
  endgenerate

  // ----------------------------------------------------------------------------
  // Half CRC terms
  // ----------------------------------------------------------------------------
  // Bytes past the byte count are taken as zero
  wire    [   HW-1:0] left_data = crc_rsp_data[HW-1:0];
  wire    [   HW-1:0] right_data = crc_rsp_data[2*HW-1:HW];
  reg     [   HW-1:0] left_masked;
  reg     [   HW-1:0] right_masked;
  reg     [CRC_W-1:0] left_term;
  reg     [CRC_W-1:0] right_term;
  integer             byte_index;
  integer             row;

  always @(*) begin
    for (byte_index = 0; byte_index < `GSF_HALF_BYTES; byte_index = byte_index + 1) begin
      left_masked[byte_index*8+:8] = left_data[byte_index*8+:8] &
          {8{byte_index[BW-1:0] < left_bcnt}};
      right_masked[byte_index*8+:8] = right_data[byte_index*8+:8] &
          {8{(HALF_BYTES + byte_index[BW-1:0]) < right_bcnt}};
    end
    for (row = 0; row < CRC_W; row = row + 1) begin
      left_term[row]  = ^(left_masked & LEFT_ROWS[row*HW+:HW]);
      right_term[row] = ^(right_masked & RIGHT_ROWS[row*HW+:HW]);
    end
  end

  // ----------------------------------------------------------------------------
  // Entry update
  // ----------------------------------------------------------------------------
  wire [ENTRY_W-1:0] drop_entry = {1'b1, drop_desc};
  wire [ENTRY_W-1:0] rel_entry = {1'b0, s_rel_desc};

  generate
    for (entry = 0; entry < QUEUE_DEPTH; entry = entry + 1) begin : g_entry
      wire rel_here = rel_load && (load_index == entry);
      wire drop_here = drop_load && (drop_index == entry);
      wire left_hit = crc_rsp_valid[0] && (left_tag_index == entry);
      wire right_hit = crc_rsp_valid[1] && (right_tag_index == entry);
      wire [CRC_W-1:0] term = (left_hit ? left_term : {CRC_W{1'b0}}) ^
                              (right_hit ? right_term : {CRC_W{1'b0}});
      wire uncorr = (left_hit && crc_rsp_uncorr[0]) || (right_hit && crc_rsp_uncorr[1]);

      always @(posedge clk) begin
        if (drop_here || rel_here) begin
          entry_reg[entry*ENTRY_W+:ENTRY_W] <= drop_here ? drop_entry : rel_entry;
          entry_crc_reg[entry*CRC_W+:CRC_W] <= {CRC_W{1'b0}};
          entry_bad_reg[entry]              <= 1'b0;
        end else begin
          entry_crc_reg[entry*CRC_W+:CRC_W] <= entry_crc_reg[entry*CRC_W+:CRC_W] ^ term;
          entry_bad_reg[entry]              <= entry_bad_reg[entry] || uncorr;
        end
      end
    end
  endgenerate

  // ----------------------------------------------------------------------------
  // Head
  // ----------------------------------------------------------------------------
  // The head leaves once both banks have passed it and its answers are in
  wire [INDEX_W-1:0] head_index = rd_ptr_reg[INDEX_W-1:0];
  wire head_present = (rd_ptr_reg != wr_ptr_reg);
  wire head_passed = (left_ptr_reg != rd_ptr_reg) && (right_ptr_reg != rd_ptr_reg);
  wire head_waiting = left_wait_reg[head_index] || right_wait_reg[head_index];

  assign m_op_valid = head_present && head_passed && !head_waiting;
  assign m_op_data = {
    entry_bad_reg[head_index],
    entry_crc_reg[head_index*CRC_W+:CRC_W],
    entry_reg[head_index*ENTRY_W+:ENTRY_W]
  };

endmodule
