// ============================================================================
// gsf_seg_write.v
// Segmenter half writes, payload CRC-16 and link entries
// ============================================================================
`include "gsf_defs.vh"

module gsf_seg_write #(
    parameter IBUF_CELLS = 1024,
    parameter SIW        = $clog2(IBUF_CELLS),
    parameter SPARE_W    = 64
) (
    input wire clk,
    input wire rst_n,

    // Halves loaded by the beat
    input  wire                   load_full,
    input  wire                   load_spare,
    input  wire                   load_zero,
    input  wire                   spill,
    input  wire                   high_half,
    input  wire [        SIW-1:0] cur_slot,
    input  wire [        SIW-1:0] new_slot,
    input  wire [`GSF_HALF_W-1:0] half_data,
    input  wire [    SPARE_W-1:0] spare_data,
    output wire                   full_free,
    output wire                   spare_free,
    output wire                   zero_free,
    output wire [            2:0] write_next,
    output wire [            2:0] write_fired,

    // Finished packet
    input  wire       last_beat,
    input  wire       fin_pending,
    input  wire [2:0] fin_mask,
    output wire       out_fin,

    // Link entries pushed by the beat
    input  wire       crc_save,
    input  wire       overflow,
    input  wire       store,
    input  wire       in_last,
    input  wire [2:0] pos,
    input  wire       slot_valid,
    input  wire       first_cell,
    input  wire [5:0] fill,
    output wire [1:0] job_count,
    output wire [1:0] lq_left,

    // Link entry writes
    output wire                    lnk_wr_valid,
    input  wire                    lnk_wr_ready,
    output wire [ `GSF_SLOT_W-1:0] lnk_wr_slot,
    output wire [ `GSF_SLOT_W-1:0] lnk_wr_next,
    output wire [  `GSF_POS_W-1:0] lnk_wr_pos,
    output wire [ `GSF_BCNT_W-1:0] lnk_wr_bcnt,
    output wire [`GSF_CRC16_W-1:0] lnk_wr_crc,

    // Cell buffer writes
    output wire                   buf_wr_valid,
    input  wire                   buf_wr_ready,
    output wire [`GSF_SLOT_W-1:0] buf_wr_slot,
    output wire                   buf_wr_half,
    output wire [`GSF_HALF_W-1:0] buf_wr_data
);

  localparam PAD_W = `GSF_SLOT_W - SIW;
  localparam HALF_W = `GSF_HALF_W;
  localparam BCNT_W = `GSF_BCNT_W;
  localparam CRC16_W = `GSF_CRC16_W;

  // Entry fields
  localparam E_SLOT = 0;
  localparam E_NEXT = SIW;
  localparam E_POS = 2 * SIW;
  localparam E_BCNT = E_POS + `GSF_POS_W;
  localparam E_CRC = E_BCNT + BCNT_W;
  localparam ENTRY_W = E_CRC + CRC16_W;

  localparam [5:0] HALF_FILL = `GSF_HALF_BYTES;
  localparam [BCNT_W-1:0] CELL_BYTES = `GSF_PAYLOAD_BYTES;

  // Write sources
  localparam [1:0] SRC_FULL = 2'd0;
  localparam [1:0] SRC_SPARE = 2'd1;
  localparam [1:0] SRC_ZERO = 2'd2;

  // ----------------------------------------------------------------------------
  // Registers
  // ----------------------------------------------------------------------------
  // Pending half writes: one full half, one short half, one zero half
  reg full_valid_reg;
  reg [SIW-1:0] full_slot_reg;
  reg full_half_reg;
  reg [HALF_W-1:0] full_data_reg;
  reg spare_valid_reg;
  reg [SIW-1:0] spare_slot_reg;
  reg spare_half_reg;
  reg [SPARE_W-1:0] spare_data_reg;
  reg zero_valid_reg;
  reg [SIW-1:0] zero_slot_reg;

  // Buffer write register in front of the port
  reg out_valid_reg;
  reg [SIW-1:0] out_slot_reg;
  reg out_half_reg;
  reg [HALF_W-1:0] out_data_reg;
  reg out_fin_reg;

  // Entries waiting for their CRC-16, then the link entry queue, two deep
  reg job_save_reg;
  reg job_high_reg;
  reg job_over_reg;
  reg [1:0] job_count_reg;
  reg [E_CRC-1:0] job_a_reg;
  reg [E_CRC-1:0] job_b_reg;
  reg [1:0] lq_count_reg;
  reg [ENTRY_W-1:0] lq0_reg;
  reg [ENTRY_W-1:0] lq1_reg;
  reg [CRC16_W-1:0] crc16_reg;

  // ----------------------------------------------------------------------------
  // Write register and entry queue room
  // ----------------------------------------------------------------------------
  // A pending half moves into the write register whenever that is free
  wire [1:0] buf_src = full_valid_reg ? SRC_FULL : spare_valid_reg ? SRC_SPARE : SRC_ZERO;
  wire buf_valid = full_valid_reg || spare_valid_reg || zero_valid_reg;
  wire out_free = !out_valid_reg || buf_wr_ready;
  wire buf_fire = buf_valid && out_free;
  assign full_free  = !full_valid_reg || (buf_fire && (buf_src == SRC_FULL));
  assign spare_free = !spare_valid_reg || (buf_fire && (buf_src == SRC_SPARE));
  assign zero_free  = !zero_valid_reg || (buf_fire && (buf_src == SRC_ZERO));

  wire lq_pop = (lq_count_reg != 2'd0) && lnk_wr_ready;
  assign lq_left = lq_count_reg - {1'b0, lq_pop};

  wire full_next = load_full || (full_valid_reg && !(buf_fire && (buf_src == SRC_FULL)));
  wire spare_next = load_spare || (spare_valid_reg && !(buf_fire && (buf_src == SRC_SPARE)));
  wire zero_next = load_zero || (zero_valid_reg && !(buf_fire && (buf_src == SRC_ZERO)));

  assign write_next = {zero_next, spare_next, full_next};
  assign write_fired = {
    buf_fire && (buf_src == SRC_ZERO),
    buf_fire && (buf_src == SRC_SPARE),
    buf_fire && (buf_src == SRC_FULL)
  };

  // ----------------------------------------------------------------------------
  // Half writes
  // ----------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      full_valid_reg  <= 1'b0;
      spare_valid_reg <= 1'b0;
      zero_valid_reg  <= 1'b0;
      out_valid_reg   <= 1'b0;
    end else begin
      if (buf_fire) begin
        out_valid_reg <= 1'b1;
      end else if (buf_wr_ready) begin
        out_valid_reg <= 1'b0;
      end
      if (load_full) begin
        full_valid_reg <= 1'b1;
      end else if (buf_fire && (buf_src == SRC_FULL)) begin
        full_valid_reg <= 1'b0;
      end
      if (load_spare) begin
        spare_valid_reg <= 1'b1;
      end else if (buf_fire && (buf_src == SRC_SPARE)) begin
        spare_valid_reg <= 1'b0;
      end
      if (load_zero) begin
        zero_valid_reg <= 1'b1;
      end else if (buf_fire && (buf_src == SRC_ZERO)) begin
        zero_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (load_full) begin
      full_slot_reg <= cur_slot;
      full_half_reg <= high_half;
      full_data_reg <= half_data;
    end
    if (load_spare) begin
      spare_slot_reg <= spill ? new_slot : cur_slot;
      spare_half_reg <= !high_half;
      spare_data_reg <= spare_data;
    end
    if (load_zero) begin
      zero_slot_reg <= spill ? new_slot : cur_slot;
    end
  end

  reg [   SIW-1:0] buf_slot;
  reg              buf_half;
  reg [HALF_W-1:0] buf_data;

  always @(*) begin
    case (buf_src)
      SRC_FULL: begin
        buf_slot = full_slot_reg;
        buf_half = full_half_reg;
        buf_data = full_data_reg;
      end
      SRC_SPARE: begin
        buf_slot = spare_slot_reg;
        buf_half = spare_half_reg;
        buf_data = {{(HALF_W - SPARE_W) {1'b0}}, spare_data_reg};
      end
      default: begin
        buf_slot = zero_slot_reg;
        buf_half = `GSF_HALF_R;
        buf_data = {HALF_W{1'b0}};
      end
    endcase
  end

  // A half of the finished packet still in the write register holds its
  // hand-over, like one still pending
  wire src_fin = |(fin_mask & write_fired);

  always @(posedge clk) begin
    if (buf_fire) begin
      out_slot_reg <= buf_slot;
      out_half_reg <= buf_half;
      out_data_reg <= buf_data;
      out_fin_reg  <= last_beat || (fin_pending && src_fin);
    end else if (last_beat) begin
      out_fin_reg <= 1'b1;
    end
  end

  assign buf_wr_valid = out_valid_reg;
  assign buf_wr_slot  = {{PAD_W{1'b0}}, out_slot_reg};
  assign buf_wr_half  = out_half_reg;
  assign buf_wr_data  = out_data_reg;
  assign out_fin      = out_valid_reg && out_fin_reg;
  assign job_count    = job_count_reg;

  // ----------------------------------------------------------------------------
  // Entries pushed by this beat
  // ----------------------------------------------------------------------------
  reg [E_CRC-1:0] entry_a;
  reg [E_CRC-1:0] entry_b;
  reg [1:0] push_count;

  always @(*) begin
    entry_a = {E_CRC{1'b0}};
    entry_b = {E_CRC{1'b0}};
    push_count = 2'd0;
    entry_a[E_SLOT+:SIW] = cur_slot;
    entry_a[E_NEXT+:SIW] = new_slot;
    entry_a[E_POS+`GSF_POS_FIRST] = first_cell;
    if (store && !in_last && (pos == 3'd6)) begin
      push_count = slot_valid ? 2'd1 : 2'd0;
      entry_a[E_BCNT+:BCNT_W] = CELL_BYTES;
    end else if (store && spill) begin
      push_count = slot_valid ? 2'd2 : 2'd0;
      entry_a[E_BCNT+:BCNT_W] = CELL_BYTES;
      entry_b[E_SLOT+:SIW] = new_slot;
      entry_b[E_POS+`GSF_POS_LAST] = 1'b1;
      entry_b[E_BCNT+:BCNT_W] = fill - HALF_FILL;
    end else if (store && in_last) begin
      push_count = 2'd1;
      entry_a[E_POS+`GSF_POS_LAST] = 1'b1;
      entry_a[E_BCNT+:BCNT_W] = high_half ? (fill + HALF_FILL) : fill;
    end
  end

  // ----------------------------------------------------------------------------
  // Payload CRC-16 stage
  // ----------------------------------------------------------------------------
  // The payload CRC-16 of a cell is taken a cycle after its beat, from the
  // half registers that the beat loaded, and its link entries are pushed
  // then. A beat in that cycle may load the half registers again, which
  // takes effect only at the following edge.
  always @(posedge clk) begin
    if (!rst_n) begin
      job_save_reg  <= 1'b0;
      job_count_reg <= 2'd0;
    end else begin
      job_save_reg  <= crc_save;
      job_count_reg <= push_count;
    end
  end

  always @(posedge clk) begin
    job_high_reg <= high_half;
    job_over_reg <= overflow;
    job_a_reg    <= entry_a;
    job_b_reg    <= entry_b;
  end

  // The half, the half and its overflow bytes, and the half with the zero
  // tail of the cell are three parallel trees after c16a. The spilled cell's
  // own CRC, its overflow bytes and a zero tail, does not need c16a at all.
  wire [CRC16_W-1:0] c16a;
  wire [CRC16_W-1:0] c16b;
  wire [CRC16_W-1:0] c16z;
  wire [CRC16_W-1:0] c16s;

  gsf_crc16 #(
      .DATA_W(HALF_W)
  ) u_crc16_half (
      .crc_in (job_high_reg ? crc16_reg : `GSF_CRC16_INIT),
      .data   (full_data_reg),
      .crc_out(c16a)
  );

  gsf_crc16 #(
      .DATA_W(HALF_W)
  ) u_crc16_over (
      .crc_in (c16a),
      .data   ({{(HALF_W - SPARE_W) {1'b0}}, spare_data_reg}),
      .crc_out(c16b)
  );

  gsf_crc16 #(
      .DATA_W(HALF_W)
  ) u_crc16_zero (
      .crc_in (c16a),
      .data   ({HALF_W{1'b0}}),
      .crc_out(c16z)
  );

  gsf_crc16 #(
      .DATA_W(2 * HALF_W)
  ) u_crc16_spill (
      .crc_in (`GSF_CRC16_INIT),
      .data   ({{(2 * HALF_W - SPARE_W) {1'b0}}, spare_data_reg}),
      .crc_out(c16s)
  );

  always @(posedge clk) begin
    if (job_save_reg) begin
      crc16_reg <= c16a;
    end
  end

  wire [CRC16_W-1:0] job_a_crc = job_high_reg ? c16a : job_over_reg ? c16b : c16z;
  wire [ENTRY_W-1:0] push_a = {job_a_crc, job_a_reg};
  wire [ENTRY_W-1:0] push_b = {c16s, job_b_reg};

  // ----------------------------------------------------------------------------
  // Link entry queue
  // ----------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      lq_count_reg <= 2'd0;
    end else begin
      lq_count_reg <= lq_left + job_count_reg;
    end
  end

  always @(posedge clk) begin
    case ({
      lq_left, job_count_reg
    })
      {2'd0, 2'd1} : lq0_reg <= push_a;
      {
        2'd0, 2'd2
      } : begin
        lq0_reg <= push_a;
        lq1_reg <= push_b;
      end
      {2'd1, 2'd0} : lq0_reg <= lq_pop ? lq1_reg : lq0_reg;
      {
        2'd1, 2'd1
      } : begin
        lq0_reg <= lq_pop ? lq1_reg : lq0_reg;
        lq1_reg <= push_a;
      end
      default: begin
      end
    endcase
  end

  assign lnk_wr_valid = (lq_count_reg != 2'd0);
  assign lnk_wr_slot  = {{PAD_W{1'b0}}, lq0_reg[E_SLOT+:SIW]};
  assign lnk_wr_next  = {{PAD_W{1'b0}}, lq0_reg[E_NEXT+:SIW]};
  assign lnk_wr_pos   = lq0_reg[E_POS+:`GSF_POS_W];
  assign lnk_wr_bcnt  = lq0_reg[E_BCNT+:BCNT_W];
  assign lnk_wr_crc   = lq0_reg[E_CRC+:CRC16_W];

endmodule
