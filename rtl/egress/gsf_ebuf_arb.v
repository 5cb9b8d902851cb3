// ============================================================================
// gsf_ebuf_arb.v
// Egress cell buffer banks and arbiter
// ============================================================================
`include "gsf_defs.vh"

module gsf_ebuf_arb #(
    parameter LINKS      = 4,
    parameter EBUF_CELLS = 1024
) (
    input wire clk,
    input wire rst_n,
    input wire scrub_en,

    // Link receiver writes, 10-cycle deadline
    input  wire [            LINKS-1:0] rx_wr_valid,
    output wire [            LINKS-1:0] rx_wr_ready,
    input  wire [LINKS*`GSF_SLOT_W-1:0] rx_wr_slot,
    input  wire [            LINKS-1:0] rx_wr_half,
    input  wire [LINKS*`GSF_HALF_W-1:0] rx_wr_data,

    // Reassembly CRC pass reads, one port per bank (bit 0 is L)
    input  wire [              1:0] crc_rd_valid,
    output wire [              1:0] crc_rd_ready,
    input  wire [2*`GSF_SLOT_W-1:0] crc_rd_slot,
    output wire [              1:0] crc_rsp_valid,
    output wire [              1:0] crc_rsp_uncorr,
    output wire [2*`GSF_HALF_W-1:0] crc_rsp_data,

    // Output reads
    input  wire                   out_rd_valid,
    output wire                   out_rd_ready,
    input  wire [`GSF_SLOT_W-1:0] out_rd_slot,
    input  wire                   out_rd_half,
    output wire                   out_rsp_valid,
    output wire                   out_rsp_uncorr,
    output wire [`GSF_HALF_W-1:0] out_rsp_data,

    // Peer controller reads (control cells)
    input  wire                   pc_rd_valid,
    output wire                   pc_rd_ready,
    input  wire [`GSF_SLOT_W-1:0] pc_rd_slot,
    input  wire                   pc_rd_half,
    output wire                   pc_rsp_valid,
    output wire                   pc_rsp_uncorr,
    output wire [`GSF_HALF_W-1:0] pc_rsp_data,

    // Status and events
    output wire ev_write_late,
    output wire init_done,
    output wire ecc_corr,
    output wire ecc_uncorr
);

  localparam SW = `GSF_SLOT_W;
  localparam HW = `GSF_HALF_W;
  localparam ADDR_W = $clog2(EBUF_CELLS);
  localparam BANK_CELLS = EBUF_CELLS / 2;
  localparam BANKS = 4;
  localparam BANK_IW = 2;
  localparam LINK_IW = LINKS > 1 ? $clog2(LINKS) : 1;
  localparam READERS = 4;
  localparam READER_IW = 2;
  localparam WAIT_W = 4;
  localparam [WAIT_W-1:0] DEADLINE = `GSF_RX_WRITE_DEADLINE;

  // Reader order in the request vectors
  localparam RD_CRC_L = 0;
  localparam RD_CRC_R = 1;
  localparam RD_OUT = 2;
  localparam RD_PC = 3;

  // An output or peer controller read that has waited this long goes ahead
  // of the CRC pass
  localparam PATIENCE_W = 3;
  localparam [PATIENCE_W-1:0] PATIENCE = 3'd6;
  localparam [READERS-1:0] CRC_READERS = 4'b0011;

  wire [   READERS-1:0] rd_in_valid = {pc_rd_valid, out_rd_valid, crc_rd_valid};
  wire [   READERS-1:0] rd_in_half = {pc_rd_half, out_rd_half, `GSF_HALF_R, `GSF_HALF_L};
  wire [READERS*SW-1:0] rd_in_slot = {pc_rd_slot, out_rd_slot, crc_rd_slot};
  wire [  LINKS*SW-1:0] wr_slot = rx_wr_slot;

  // Read requests waiting for a bank, and the request each reader offers
  wire [   READERS-1:0] rd_valid;
  wire [   READERS-1:0] rd_half;
  wire [READERS*SW-1:0] rd_slot;
  wire [   READERS-1:0] rd_ready;

  // Bank {slot bit 0, half} of every request
  wire [ READERS*BANK_IW-1:0] rd_bank;
  wire [   LINKS*BANK_IW-1:0] wr_bank;

  genvar reader;
  generate
    for (reader = 0; reader < READERS; reader = reader + 1) begin : g_rd_bank
      assign rd_bank[reader*BANK_IW+:BANK_IW] = {rd_slot[reader*SW], rd_half[reader]};
    end
  endgenerate

  genvar link;
  generate
    for (link = 0; link < LINKS; link = link + 1) begin : g_wr_bank
      assign wr_bank[link*BANK_IW+:BANK_IW] = {wr_slot[link*SW], rx_wr_half[link]};
    end
  endgenerate

  // ----------------------------------------------------------------------------
  // Read request queues
  // ----------------------------------------------------------------------------
  // Every reader has two queue entries, so its ready comes from a flop and it
  // can still issue one read a cycle. A request that finds its queue empty
  // goes to the bank arbiter in the cycle it arrives.
  reg  [   READERS-1:0] head_valid_reg;
  reg  [READERS*SW-1:0] head_slot_reg;
  reg  [   READERS-1:0] head_half_reg;
  reg  [   READERS-1:0] second_valid_reg;
  reg  [READERS*SW-1:0] second_slot_reg;
  reg  [   READERS-1:0] second_half_reg;
  wire [   READERS-1:0] rd_grant_any;

  generate
    for (reader = 0; reader < READERS; reader = reader + 1) begin : g_rd_queue
      wire head_queued = head_valid_reg[reader];
      wire second_queued = second_valid_reg[reader];
      wire arrive = rd_in_valid[reader] && !second_queued;
      wire taken = rd_grant_any[reader];
      wire [SW-1:0] in_slot = rd_in_slot[reader*SW+:SW];

      assign rd_ready[reader] = !second_queued;
      assign rd_valid[reader] = head_queued || rd_in_valid[reader];
      assign rd_slot[reader*SW+:SW] = head_queued ? head_slot_reg[reader*SW+:SW] : in_slot;
      assign rd_half[reader] = head_queued ? head_half_reg[reader] : rd_in_half[reader];

      // Entry 0 is the head. An arrival behind a queued head lands in the
      // first entry left free.
      wire head_next = taken ? (second_queued || (head_queued && arrive)) : (head_queued || arrive);
      wire second_next = second_queued ? !taken : (head_queued && !taken && arrive);
      wire head_from_second = taken && second_queued;
      wire head_from_input = arrive && (head_queued ? (taken && !second_queued) : !taken);

      always @(posedge clk) begin
        if (!rst_n) begin
          head_valid_reg[reader]   <= 1'b0;
          second_valid_reg[reader] <= 1'b0;
        end else begin
          head_valid_reg[reader]   <= head_next;
          second_valid_reg[reader] <= second_next;
        end
      end

      always @(posedge clk) begin
        if (head_from_second) begin
          head_slot_reg[reader*SW+:SW] <= second_slot_reg[reader*SW+:SW];
          head_half_reg[reader]        <= second_half_reg[reader];
        end else if (head_from_input) begin
          head_slot_reg[reader*SW+:SW] <= in_slot;
          head_half_reg[reader]        <= rd_in_half[reader];
        end
        if (arrive && head_queued && !taken) begin
          second_slot_reg[reader*SW+:SW] <= in_slot;
          second_half_reg[reader]        <= rd_in_half[reader];
        end
      end
    end
  endgenerate

  // ----------------------------------------------------------------------------
  // Read patience
  // ----------------------------------------------------------------------------
  reg  [READERS*PATIENCE_W-1:0] waited_reg;
  wire [           READERS-1:0] urgent;

  generate
    for (reader = 0; reader < READERS; reader = reader + 1) begin : g_patience
      wire [PATIENCE_W-1:0] waited = waited_reg[reader*PATIENCE_W+:PATIENCE_W];

      always @(posedge clk) begin
        if (!rst_n) begin
          waited_reg[reader*PATIENCE_W+:PATIENCE_W] <= {PATIENCE_W{1'b0}};
        end else if (!rd_valid[reader] || rd_grant_any[reader]) begin
          waited_reg[reader*PATIENCE_W+:PATIENCE_W] <= {PATIENCE_W{1'b0}};
        end else if (waited != PATIENCE) begin
          waited_reg[reader*PATIENCE_W+:PATIENCE_W] <= waited + 1'b1;
        end
      end

      assign urgent[reader] = !CRC_READERS[reader] && (waited == PATIENCE);
    end
  endgenerate

  wire [  BANKS*LINKS-1:0] wr_grant_bank;
  wire [BANKS*READERS-1:0] rd_grant_bank;
  wire [     BANKS*HW-1:0] bank_rdata;
  wire [        BANKS-1:0] bank_uncorr;
  wire [        BANKS-1:0] bank_err_corr;
  wire [        BANKS-1:0] bank_err_uncorr;

  // A link whose write is made this cycle still shows that request, so it
  // sits out this arbitration and asks again for its other half next cycle.
  wire [        LINKS-1:0] wr_busy;

  // ----------------------------------------------------------------------------
  // Banks by half and slot parity
  // ----------------------------------------------------------------------------
  // Every row of the four banks is written once after reset, so the scrub
  // never reads a word that has no valid check bits. No request is taken
  // until the walk ends.
  localparam ROW_W = ADDR_W - 1;
  localparam integer LAST_ROW = BANK_CELLS - 1;

  reg  [ROW_W-1:0] init_row_reg;
  reg              init_done_reg;
  wire             init_write = !init_done_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      init_row_reg  <= {ROW_W{1'b0}};
      init_done_reg <= 1'b0;
    end else if (init_write) begin
      init_row_reg <= init_row_reg + 1'b1;
      if (init_row_reg == LAST_ROW[ROW_W-1:0]) begin
        init_done_reg <= 1'b1;
      end
    end
  end

  assign init_done = init_done_reg;

  // Odd and even slots sit in separate banks, so the output and the peer
  // controller mostly find a bank that the CRC pass is not reading, and the
  // CRC pass can take a cell in every cycle.
  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      wire [LINKS-1:0] wr_req;
      wire [READERS-1:0] rd_req;
      wire [LINKS-1:0] wr_grant;
      wire [READERS-1:0] rd_pick;
      wire [READERS-1:0] rd_grant_raw;
      wire [READER_IW-1:0] rd_index;
      /* verilator lint_off UNUSEDSIGNAL */
      wire [LINK_IW-1:0] wr_index;
      // Responses are timed by the grant, not by rvalid
      wire rd_corr;
      wire rvalid;
      /* verilator lint_on UNUSEDSIGNAL */

      genvar index;
      for (index = 0; index < LINKS; index = index + 1) begin : g_wr_req
        assign wr_req[index] = rx_wr_valid[index] && !wr_busy[index] &&
            (wr_bank[index*BANK_IW+:BANK_IW] == bank);
      end
      for (index = 0; index < READERS; index = index + 1) begin : g_rd_req
        assign rd_req[index] = rd_valid[index] && (rd_bank[index*BANK_IW+:BANK_IW] == bank);
      end

      // Writes are granted one cycle ahead and made from registers, so the
      // 224-bit data select is steered by a flop and not by the arbiter.
      reg              writing_reg;
      reg  [LINKS-1:0] wr_grant_reg;

      wire             write_next = init_done_reg && (|wr_req);
      wire             reading = init_done_reg && !writing_reg && (|rd_req);

      always @(posedge clk) begin
        if (!rst_n) begin
          writing_reg  <= 1'b0;
          wr_grant_reg <= {LINKS{1'b0}};
        end else begin
          writing_reg  <= write_next;
          wr_grant_reg <= wr_grant & {LINKS{write_next}};
        end
      end

      // Waiting readers first, then the CRC pass, then the rest
      assign rd_pick = (|(rd_req & urgent)) ? (rd_req & urgent) :
          (|(rd_req & CRC_READERS)) ? (rd_req & CRC_READERS) : rd_req;

      // Writes first, so a receiver never waits behind a read
      gsf_rr_arb #(
          .N(LINKS)
      ) u_wr_arb (
          .clk      (clk),
          .rst_n    (rst_n),
          .req      (wr_req),
          .grant    (wr_grant),
          .grant_idx(wr_index),
          .accept   (write_next)
      );

      gsf_rr_arb #(
          .N(READERS)
      ) u_rd_arb (
          .clk      (clk),
          .rst_n    (rst_n),
          .req      (rd_pick),
          .grant    (rd_grant_raw),
          .grant_idx(rd_index),
          .accept   (reading)
      );

      // Write select from the registered one-hot grant
      reg [SW-1:0] wr_slot_pick;
      reg [HW-1:0] wr_data_pick;

      integer pick;
      always @(*) begin
        wr_slot_pick = {SW{1'b0}};
        wr_data_pick = {HW{1'b0}};
        for (pick = 0; pick < LINKS; pick = pick + 1) begin
          wr_slot_pick = wr_slot_pick | (wr_slot[pick*SW+:SW] & {SW{wr_grant_reg[pick]}});
          wr_data_pick = wr_data_pick | (rx_wr_data[pick*HW+:HW] & {HW{wr_grant_reg[pick]}});
        end
      end

      // Bit 0 picks the bank, and the small build drops the top slot bit
      /* verilator lint_off UNUSEDSIGNAL */
      wire [SW-1:0] rd_slot_pick = rd_slot[rd_index*SW+:SW];
      /* verilator lint_on UNUSEDSIGNAL */

      wire [ROW_W-1:0] bank_addr = init_write ? init_row_reg :
          writing_reg ? wr_slot_pick[ADDR_W-1:1] : rd_slot_pick[ADDR_W-1:1];

      // The bank registers the code word off the macro and decodes it
      // behind the register, so the answer carries the decoder
      gsf_ram_1p #(
          .DEPTH    (BANK_CELLS),
          .DATA_W   (HW),
          .READ_REG (1),
          .READ_CODE(1)
      ) u_half_ram (
          .clk          (clk),
          .rst_n        (rst_n),
          .req          (init_write || writing_reg || reading),
          .we           (init_write || writing_reg),
          .addr         (bank_addr),
          .wdata        (init_write ? {HW{1'b0}} : wr_data_pick),
          .rvalid       (rvalid),
          .rdata        (bank_rdata[bank*HW+:HW]),
          .rd_err_corr  (rd_corr),
          .rd_err_uncorr(bank_uncorr[bank]),
          .scrub_en     (scrub_en && init_done_reg),
          .err_corr     (bank_err_corr[bank]),
          .err_uncorr   (bank_err_uncorr[bank])
      );

      assign wr_grant_bank[bank*LINKS+:LINKS]     = wr_grant_reg;
      assign rd_grant_bank[bank*READERS+:READERS] = rd_grant_raw & {READERS{reading}};
    end
  endgenerate

  // ----------------------------------------------------------------------------
  // Grants
  // ----------------------------------------------------------------------------
  reg [LINKS-1:0] wr_grant_any;
  reg [READERS-1:0] rd_grant_or;

  integer grant_bank;
  always @(*) begin
    wr_grant_any = {LINKS{1'b0}};
    rd_grant_or  = {READERS{1'b0}};
    for (grant_bank = 0; grant_bank < BANKS; grant_bank = grant_bank + 1) begin
      wr_grant_any = wr_grant_any | wr_grant_bank[grant_bank*LINKS+:LINKS];
      rd_grant_or  = rd_grant_or | rd_grant_bank[grant_bank*READERS+:READERS];
    end
  end

  assign wr_busy      = wr_grant_any;
  assign rd_grant_any = rd_grant_or;
  assign rx_wr_ready  = wr_grant_any;
  assign crc_rd_ready = rd_ready[RD_CRC_R:RD_CRC_L];
  assign out_rd_ready = rd_ready[RD_OUT];
  assign pc_rd_ready  = rd_ready[RD_PC];

  // ----------------------------------------------------------------------------
  // Responses, two cycles after the grant
  // ----------------------------------------------------------------------------
  // The code word waits in its bank's read register and is decoded there,
  // and each reader takes it through a select of the banks held in flops.
  // A bank is read at most once a cycle, so its register still holds the
  // word in the cycle of the answer. The select is held twice, the second
  // copy for the upper half of the word, so that each copy drives half the
  // answer bits. The second copy loads only around an answer, which keeps
  // synthesis from merging the two.
  localparam LOWER_W = HW / 2;

  reg [        READERS-1:0] read_reg;
  reg [READERS*BANK_IW-1:0] read_bank_reg;
  reg [        READERS-1:0] rsp_valid_reg;
  reg [  READERS*BANKS-1:0] rsp_from_reg;
  reg [  READERS*BANKS-1:0] rsp_upper_reg;
  reg [        READERS-1:0] rsp_uncorr;
  reg [     READERS*HW-1:0] rsp_data;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_reg      <= {READERS{1'b0}};
      rsp_valid_reg <= {READERS{1'b0}};
    end else begin
      read_reg      <= rd_grant_any;
      rsp_valid_reg <= read_reg;
    end
  end

  always @(posedge clk) begin
    read_bank_reg <= rd_bank;
  end

  // Bank of each answer, one-hot
  generate
    for (reader = 0; reader < READERS; reader = reader + 1) begin : g_rsp_from
      wire [BANKS-1:0] from = {{(BANKS - 1) {1'b0}}, read_reg[reader]} <<
          read_bank_reg[reader*BANK_IW+:BANK_IW];

      always @(posedge clk) begin
        if (!rst_n) begin
          rsp_from_reg[reader*BANKS+:BANKS]  <= {BANKS{1'b0}};
          rsp_upper_reg[reader*BANKS+:BANKS] <= {BANKS{1'b0}};
        end else begin
          rsp_from_reg[reader*BANKS+:BANKS] <= from;
          if (read_reg[reader] || rsp_valid_reg[reader]) begin
            rsp_upper_reg[reader*BANKS+:BANKS] <= from;
          end
        end
      end
    end
  endgenerate

  integer rsp_reader;
  integer rsp_bank;
  always @(*) begin
    rsp_uncorr = {READERS{1'b0}};
    rsp_data   = {(READERS * HW) {1'b0}};
    for (rsp_reader = 0; rsp_reader < READERS; rsp_reader = rsp_reader + 1) begin
      for (rsp_bank = 0; rsp_bank < BANKS; rsp_bank = rsp_bank + 1) begin
        if (rsp_from_reg[rsp_reader*BANKS+rsp_bank]) begin
          rsp_uncorr[rsp_reader] = rsp_uncorr[rsp_reader] | bank_uncorr[rsp_bank];
          rsp_data[rsp_reader*HW+:LOWER_W] = rsp_data[rsp_reader*HW+:LOWER_W] |
              bank_rdata[rsp_bank*HW+:LOWER_W];
        end
        if (rsp_upper_reg[rsp_reader*BANKS+rsp_bank]) begin
          rsp_data[rsp_reader*HW+LOWER_W+:HW-LOWER_W] =
              rsp_data[rsp_reader*HW+LOWER_W+:HW-LOWER_W] |
              bank_rdata[rsp_bank*HW+LOWER_W+:HW-LOWER_W];
        end
      end
    end
  end

  assign crc_rsp_valid  = rsp_valid_reg[RD_CRC_R:RD_CRC_L];
  assign crc_rsp_data   = rsp_data[2*HW-1:0];
  assign crc_rsp_uncorr = rsp_uncorr[RD_CRC_R:RD_CRC_L];
  assign out_rsp_valid  = rsp_valid_reg[RD_OUT];
  assign out_rsp_data   = rsp_data[RD_OUT*HW+:HW];
  assign out_rsp_uncorr = rsp_uncorr[RD_OUT];
  assign pc_rsp_valid   = rsp_valid_reg[RD_PC];
  assign pc_rsp_data    = rsp_data[RD_PC*HW+:HW];
  assign pc_rsp_uncorr  = rsp_uncorr[RD_PC];

  // ----------------------------------------------------------------------------
  // Write deadline
  // ----------------------------------------------------------------------------
  reg  [LINKS*WAIT_W-1:0] wait_reg;
  wire [       LINKS-1:0] late;

  generate
    for (link = 0; link < LINKS; link = link + 1) begin : g_wait
      wire [WAIT_W-1:0] waited = wait_reg[link*WAIT_W+:WAIT_W];
      wire stalled = rx_wr_valid[link] && !rx_wr_ready[link];

      always @(posedge clk) begin
        if (!rst_n) begin
          wait_reg[link*WAIT_W+:WAIT_W] <= {WAIT_W{1'b0}};
        end else if (!stalled) begin
          wait_reg[link*WAIT_W+:WAIT_W] <= {WAIT_W{1'b0}};
        end else if (waited != {WAIT_W{1'b1}}) begin
          wait_reg[link*WAIT_W+:WAIT_W] <= waited + 1'b1;
        end
      end

      // The tenth cycle without completion counts once
      assign late[link] = stalled && (waited == DEADLINE - 1'b1);
    end
  endgenerate

  // The event is registered, so no receiver request reaches an output
  reg late_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      late_reg <= 1'b0;
    end else begin
      late_reg <= |late;
    end
  end

  assign ev_write_late = late_reg;
  assign ecc_corr      = |bank_err_corr;
  assign ecc_uncorr    = |bank_err_uncorr;

endmodule
