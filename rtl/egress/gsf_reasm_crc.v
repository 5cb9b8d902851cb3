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
  localparam BW = `GSF_BCNT_W;
  localparam RDW = `GSF_RDESC_W;
  localparam CRC_W = `GSF_CRC32_W;
  localparam CELL_BITS = `GSF_PAYLOAD_W;
  localparam NODE_IW = FLOW_W - CLASS_IW;

  localparam QUEUE_DEPTH = 4;
  localparam INDEX_W = 2;
  localparam PTR_W = INDEX_W + 1;
  localparam ENTRY_W = RDW + 1;

  localparam [BW-1:0] HALF_BYTES = `GSF_HALF_BYTES;
  localparam [CRC_W-1:0] POLY = 32'hEDB8_8320;
  localparam [PTR_W-1:0] PTR_FULL = QUEUE_DEPTH;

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
  reg  [              PTR_W-1:0] wr_ptr_reg;
  reg  [              PTR_W-1:0] rd_ptr_reg;
  reg  [              PTR_W-1:0] left_ptr_reg;
  reg  [              PTR_W-1:0] right_ptr_reg;
  reg  [QUEUE_DEPTH*ENTRY_W-1:0] entry_reg;
  reg  [  QUEUE_DEPTH*CRC_W-1:0] entry_crc_reg;
  reg  [        QUEUE_DEPTH-1:0] entry_bad_reg;

  wire [              PTR_W-1:0] used = wr_ptr_reg - rd_ptr_reg;
  wire                           room = (used != PTR_FULL);

  // A drop takes the cycle over a release, both being rare at once
  assign drop_ready  = open && room;
  assign s_rel_ready = open && room && !drop_valid;

  wire drop_load = drop_valid && drop_ready;
  wire rel_load = s_rel_valid && s_rel_ready;
  wire load = drop_load || rel_load;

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

  wire [ENTRY_W-1:0] load_entry = drop_load ? {1'b1, drop_desc} : {1'b0, s_rel_desc};

  // ----------------------------------------------------------------------------
  // Half requests, each bank in queue order
  // ----------------------------------------------------------------------------
  wire [INDEX_W-1:0] left_index = left_ptr_reg[INDEX_W-1:0];
  wire [INDEX_W-1:0] right_index = right_ptr_reg[INDEX_W-1:0];
  wire [ENTRY_W-1:0] left_entry = entry_reg[left_index*ENTRY_W+:ENTRY_W];
  wire [ENTRY_W-1:0] right_entry = entry_reg[right_index*ENTRY_W+:ENTRY_W];
  wire left_pending = (left_ptr_reg != wr_ptr_reg);
  wire right_pending = (right_ptr_reg != wr_ptr_reg);

  // Lost markers and drops read nothing, short cells read no R half
  wire left_need = !left_entry[RDW] && !left_entry[`GSF_RD_LOST];
  wire right_need = !right_entry[RDW] && !right_entry[`GSF_RD_LOST] &&
                    (right_entry[`GSF_RD_BCNT] > HALF_BYTES);

  assign crc_rd_valid = {right_pending && right_need, left_pending && left_need};
  assign crc_rd_slot  = {right_entry[`GSF_RD_SLOT], left_entry[`GSF_RD_SLOT]};

  wire [        1:0] read_go = crc_rd_valid & crc_rd_ready;
  wire               left_step = left_pending && (!left_need || read_go[0]);
  wire               right_step = right_pending && (!right_need || read_go[1]);

  reg  [        1:0] busy_reg;
  reg  [INDEX_W-1:0] left_tag_reg;
  reg  [INDEX_W-1:0] right_tag_reg;
  reg  [     BW-1:0] left_bcnt_reg;
  reg  [     BW-1:0] right_bcnt_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg    <= {PTR_W{1'b0}};
      rd_ptr_reg    <= {PTR_W{1'b0}};
      left_ptr_reg  <= {PTR_W{1'b0}};
      right_ptr_reg <= {PTR_W{1'b0}};
      busy_reg      <= 2'b00;
    end else begin
      if (load) begin
        wr_ptr_reg <= wr_ptr_reg + 1'b1;
      end
      if (m_op_pop) begin
        rd_ptr_reg <= rd_ptr_reg + 1'b1;
      end
      if (left_step) begin
        left_ptr_reg <= left_ptr_reg + 1'b1;
      end
      if (right_step) begin
        right_ptr_reg <= right_ptr_reg + 1'b1;
      end
      busy_reg <= read_go;
    end
  end

  always @(posedge clk) begin
    if (read_go[0]) begin
      left_tag_reg  <= left_index;
      left_bcnt_reg <= left_entry[`GSF_RD_BCNT];
    end
    if (read_go[1]) begin
      right_tag_reg  <= right_index;
      right_bcnt_reg <= right_entry[`GSF_RD_BCNT];
    end
  end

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
          {8{byte_index[BW-1:0] < left_bcnt_reg}};
      right_masked[byte_index*8+:8] = right_data[byte_index*8+:8] &
          {8{(HALF_BYTES + byte_index[BW-1:0]) < right_bcnt_reg}};
    end
    for (row = 0; row < CRC_W; row = row + 1) begin
      left_term[row]  = ^(left_masked & LEFT_ROWS[row*HW+:HW]);
      right_term[row] = ^(right_masked & RIGHT_ROWS[row*HW+:HW]);
    end
  end

  // ----------------------------------------------------------------------------
  // Entry update
  // ----------------------------------------------------------------------------
  wire [INDEX_W-1:0] load_index = wr_ptr_reg[INDEX_W-1:0];

  genvar entry;
  generate
    for (entry = 0; entry < QUEUE_DEPTH; entry = entry + 1) begin : g_entry
      wire left_hit = crc_rsp_valid[0] && (left_tag_reg == entry);
      wire right_hit = crc_rsp_valid[1] && (right_tag_reg == entry);
      wire [CRC_W-1:0] term = (left_hit ? left_term : {CRC_W{1'b0}}) ^
                              (right_hit ? right_term : {CRC_W{1'b0}});
      wire uncorr = (left_hit && crc_rsp_uncorr[0]) || (right_hit && crc_rsp_uncorr[1]);

      always @(posedge clk) begin
        if (load && (load_index == entry)) begin
          entry_reg[entry*ENTRY_W+:ENTRY_W] <= load_entry;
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
  wire head_waiting = (busy_reg[0] && (left_tag_reg == head_index)) ||
                      (busy_reg[1] && (right_tag_reg == head_index));

  assign m_op_valid = head_present && head_passed && !head_waiting;
  assign m_op_data = {
    entry_bad_reg[head_index],
    entry_crc_reg[head_index*CRC_W+:CRC_W],
    entry_reg[head_index*ENTRY_W+:ENTRY_W]
  };

endmodule
