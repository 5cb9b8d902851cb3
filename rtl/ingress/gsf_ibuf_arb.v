// ============================================================================
// gsf_ibuf_arb.v
// Ingress cell buffer banks and arbiter
// ============================================================================
`include "gsf_defs.vh"

module gsf_ibuf_arb #(
    parameter LINKS      = 4,
    parameter IBUF_CELLS = 1024
) (
    input wire clk,
    input wire rst_n,
    input wire scrub_en,

    // Segmenter writes
    input  wire                   seg_wr_valid,
    output wire                   seg_wr_ready,
    input  wire [`GSF_SLOT_W-1:0] seg_wr_slot,
    input  wire                   seg_wr_half,
    input  wire [`GSF_HALF_W-1:0] seg_wr_data,

    // Peer controller writes (control cells)
    input  wire                   pc_wr_valid,
    output wire                   pc_wr_ready,
    input  wire [`GSF_SLOT_W-1:0] pc_wr_slot,
    input  wire                   pc_wr_half,
    input  wire [`GSF_HALF_W-1:0] pc_wr_data,

    // Link transmitter reads, 7-cycle deadline
    input  wire [            LINKS-1:0] tx_rd_valid,
    input  wire [LINKS*`GSF_SLOT_W-1:0] tx_rd_slot,
    input  wire [            LINKS-1:0] tx_rd_half,
    output wire [            LINKS-1:0] tx_rsp_valid,
    output wire [            LINKS-1:0] tx_rsp_uncorr,
    output wire [LINKS*`GSF_HALF_W-1:0] tx_rsp_data,

    // Status and events
    output wire ecc_corr,
    output wire ecc_uncorr
);

  localparam SIW = $clog2(IBUF_CELLS);
  localparam LINK_IW = LINKS > 1 ? $clog2(LINKS) : 1;
  localparam PICK_N = 1 << LINK_IW;
  localparam HALF_W = `GSF_HALF_W;
  localparam BANKS = 2;
  localparam PAD_W = `GSF_SLOT_W - SIW;
  localparam AGE_W = 4;
  localparam [AGE_W-1:0] AGE_ONE = {{(AGE_W - 1) {1'b0}}, 1'b1};
  localparam [AGE_W-1:0] AGE_MAX = {AGE_W{1'b1}};

  // ----------------------------------------------------------------------------
  // Buffer initialization
  // ----------------------------------------------------------------------------
  // Every word is written once after reset so that the scrubber and any read
  // see consistent check bits. Writers wait until it ends.
  reg  [  SIW-1:0] init_index_reg;
  reg              init_done_reg;
  wire [BANKS-1:0] bank_read;
  wire             init_step = !init_done_reg && (bank_read == {BANKS{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      init_index_reg <= {SIW{1'b0}};
      init_done_reg  <= 1'b0;
    end else if (init_step) begin
      init_index_reg <= init_index_reg + 1'b1;
      if (init_index_reg == IBUF_CELLS[SIW-1:0] - 1'b1) begin
        init_done_reg <= 1'b1;
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Per-link request queues, two deep
  // ----------------------------------------------------------------------------
  // A request competes in the cycle it is raised, because the transmitter
  // drives it from flops. One that is not served waits here, and a waiting
  // request goes ahead of the link's new one.
  reg     [      LINKS-1:0] q0_valid_reg;
  reg     [      LINKS-1:0] q1_valid_reg;
  reg     [  LINKS*SIW-1:0] q0_slot_reg;
  reg     [  LINKS*SIW-1:0] q1_slot_reg;
  reg     [      LINKS-1:0] q0_half_reg;
  reg     [      LINKS-1:0] q1_half_reg;
  reg     [LINKS*AGE_W-1:0] q0_age_reg;
  reg     [LINKS*AGE_W-1:0] q1_age_reg;

  wire    [      LINKS-1:0] head_valid = q0_valid_reg | tx_rd_valid;
  wire    [  LINKS*SIW-1:0] head_slot;
  wire    [      LINKS-1:0] head_half;
  wire    [LINKS*AGE_W-1:0] head_age;
  wire    [      LINKS-1:0] served;

  integer                   link;

  genvar head;
  generate
    for (head = 0; head < LINKS; head = head + 1) begin : gen_head
      assign head_slot[head*SIW+:SIW] = q0_valid_reg[head] ? q0_slot_reg[head*SIW+:SIW] :
          tx_rd_slot[head*`GSF_SLOT_W+:SIW];
      assign head_half[head] = q0_valid_reg[head] ? q0_half_reg[head] : tx_rd_half[head];
      assign head_age[head*AGE_W+:AGE_W] = q0_valid_reg[head] ? q0_age_reg[head*AGE_W+:AGE_W] :
          {AGE_W{1'b0}};
    end
  endgenerate

  // Cycles each queued request has waited, saturating
  function [AGE_W-1:0] age_step;
    input [AGE_W-1:0] age;
    begin
      age_step = (age == AGE_MAX) ? AGE_MAX : age + AGE_ONE;
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      q0_age_reg <= {(LINKS * AGE_W) {1'b0}};
      q1_age_reg <= {(LINKS * AGE_W) {1'b0}};
    end else begin
      for (link = 0; link < LINKS; link = link + 1) begin
        if (q0_valid_reg[link] && served[link]) begin
          q0_age_reg[link*AGE_W+:AGE_W] <= q1_valid_reg[link] ? age_step(
              q1_age_reg[link*AGE_W+:AGE_W]
          ) : AGE_ONE;
          q1_age_reg[link*AGE_W+:AGE_W] <= AGE_ONE;
        end else if (q0_valid_reg[link]) begin
          q0_age_reg[link*AGE_W+:AGE_W] <= age_step(q0_age_reg[link*AGE_W+:AGE_W]);
          q1_age_reg[link*AGE_W+:AGE_W] <= q1_valid_reg[link] ? age_step(
              q1_age_reg[link*AGE_W+:AGE_W]
          ) : AGE_ONE;
        end else begin
          q0_age_reg[link*AGE_W+:AGE_W] <= AGE_ONE;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      q0_valid_reg <= {LINKS{1'b0}};
      q1_valid_reg <= {LINKS{1'b0}};
    end else begin
      for (link = 0; link < LINKS; link = link + 1) begin
        if (q0_valid_reg[link]) begin
          // Head from the queue: pop it if served, append a new request
          if (served[link]) begin
            q0_valid_reg[link] <= q1_valid_reg[link] || tx_rd_valid[link];
            q1_valid_reg[link] <= q1_valid_reg[link] && tx_rd_valid[link];
          end else if (tx_rd_valid[link]) begin
            q1_valid_reg[link] <= 1'b1;
          end
        end else begin
          q0_valid_reg[link] <= tx_rd_valid[link] && !served[link];
        end
      end
    end
  end

  always @(posedge clk) begin
    for (link = 0; link < LINKS; link = link + 1) begin
      if (q0_valid_reg[link] && served[link]) begin
        q0_slot_reg[link*SIW+:SIW] <= q1_valid_reg[link] ? q1_slot_reg[link*SIW+:SIW] :
            tx_rd_slot[link*`GSF_SLOT_W+:SIW];
        q0_half_reg[link] <= q1_valid_reg[link] ? q1_half_reg[link] : tx_rd_half[link];
        if (q1_valid_reg[link]) begin
          q1_slot_reg[link*SIW+:SIW] <= tx_rd_slot[link*`GSF_SLOT_W+:SIW];
          q1_half_reg[link] <= tx_rd_half[link];
        end
      end else if (q0_valid_reg[link]) begin
        if (!q1_valid_reg[link]) begin
          q1_slot_reg[link*SIW+:SIW] <= tx_rd_slot[link*`GSF_SLOT_W+:SIW];
          q1_half_reg[link] <= tx_rd_half[link];
        end
      end else begin
        q0_slot_reg[link*SIW+:SIW] <= tx_rd_slot[link*`GSF_SLOT_W+:SIW];
        q0_half_reg[link] <= tx_rd_half[link];
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Write holding registers
  // ----------------------------------------------------------------------------
  // A write is taken whenever its writer has a free holding register, so
  // each ready comes from a flop. It goes to its bank from the register, at
  // the earliest in the next cycle, so the writer choice and the write data
  // select depend on flops only. The segmenter has two entries, so that a
  // write held behind a read does not cost it a cycle.
  wire [ BANKS-1:0] seg_pick;
  wire [ BANKS-1:0] pc_pick;

  reg  [       1:0] seg_count_reg;
  reg  [   SIW-1:0] seg_slot0_reg;
  reg  [   SIW-1:0] seg_slot1_reg;
  reg               seg_half0_reg;
  reg               seg_half1_reg;
  reg  [HALF_W-1:0] seg_data0_reg;
  reg  [HALF_W-1:0] seg_data1_reg;
  reg               pc_hold_valid_reg;
  reg  [   SIW-1:0] pc_hold_slot_reg;
  reg               pc_hold_half_reg;
  reg  [HALF_W-1:0] pc_hold_data_reg;

  wire              seg_take = seg_wr_valid && seg_wr_ready;
  wire              seg_held = (seg_count_reg != 2'd0);
  wire              seg_written = (seg_pick != {BANKS{1'b0}});
  wire              seg_shift = seg_written && (seg_count_reg == 2'd2);
  wire              seg_load0 = seg_take && (seg_held ? seg_written : !seg_written);
  wire              seg_load1 = seg_take && seg_held && !seg_written;

  wire              pc_take = pc_wr_valid && pc_wr_ready;
  wire              pc_written = (pc_pick != {BANKS{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      seg_count_reg     <= 2'd0;
      pc_hold_valid_reg <= 1'b0;
    end else begin
      seg_count_reg     <= seg_count_reg + {1'b0, seg_take} - {1'b0, seg_written};
      pc_hold_valid_reg <= pc_take || (pc_hold_valid_reg && !pc_written);
    end
  end

  always @(posedge clk) begin
    if (seg_shift) begin
      seg_slot0_reg <= seg_slot1_reg;
      seg_half0_reg <= seg_half1_reg;
      seg_data0_reg <= seg_data1_reg;
    end else if (seg_load0) begin
      seg_slot0_reg <= seg_wr_slot[SIW-1:0];
      seg_half0_reg <= seg_wr_half;
      seg_data0_reg <= seg_wr_data;
    end
    if (seg_load1) begin
      seg_slot1_reg <= seg_wr_slot[SIW-1:0];
      seg_half1_reg <= seg_wr_half;
      seg_data1_reg <= seg_wr_data;
    end
    if (pc_take) begin
      pc_hold_slot_reg <= pc_wr_slot[SIW-1:0];
      pc_hold_half_reg <= pc_wr_half;
      pc_hold_data_reg <= pc_wr_data;
    end
  end

  assign seg_wr_ready = init_done_reg && (seg_count_reg != 2'd2);
  assign pc_wr_ready  = init_done_reg && !pc_hold_valid_reg;

  // ----------------------------------------------------------------------------
  // Banks: reads first, then one writer, then initialization
  // ----------------------------------------------------------------------------
  wire [  BANKS*LINKS-1:0] grant;
  wire [BANKS*LINK_IW-1:0] grant_idx;
  wire [ BANKS*HALF_W-1:0] bank_rdata;
  wire [        BANKS-1:0] bank_uncorr;
  wire [        BANKS-1:0] bank_err_corr;
  wire [        BANKS-1:0] bank_err_uncorr;
  reg  [        BANKS-1:0] pc_first_reg;

  // Reads answered from a holding register, by bank
  reg  [        BANKS-1:0] fwd_pc_reg;
  reg  [        BANKS-1:0] fwd_seg_reg;
  reg  [        BANKS-1:0] fwd_seg_second_reg;

  // Source of an answer, one-hot
  localparam SOURCES = 5;
  localparam SRC_RAM0 = 0;
  localparam SRC_RAM1 = 1;
  localparam SRC_PC = 2;
  localparam SRC_SEG0 = 3;
  localparam SRC_SEG1 = 4;
  wire [BANKS*SOURCES-1:0] bank_source;

  assign served = grant[0+:LINKS] | grant[LINKS+:LINKS];

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : gen_bank
      wire    [         LINKS-1:0] want = head_valid & (bank[0] ? head_half : ~head_half);
      wire    [           SIW-1:0] read_slot = head_slot[grant_idx[bank*LINK_IW+:LINK_IW]*SIW+:SIW];

      // Oldest request first, lower link on a tie. Round-robin alone can
      // make a second read wait behind every other link twice. The choice is
      // a tree of pairs, so its depth grows with log2 of the links.
      wire    [        PICK_N-1:0] leaf_want;
      wire    [  PICK_N*AGE_W-1:0] leaf_age;
      reg     [        PICK_N-1:0] node_want;
      reg     [  PICK_N*AGE_W-1:0] node_age;
      reg     [PICK_N*LINK_IW-1:0] node_idx;
      reg     [       LINK_IW-1:0] pick;
      reg                          pick_found;
      reg                          take_right;
      integer                      width;
      integer                      cand;

      genvar leaf;
      for (leaf = 0; leaf < PICK_N; leaf = leaf + 1) begin : gen_leaf
        if (leaf < LINKS) begin : gen_used
          assign leaf_want[leaf] = want[leaf];
          assign leaf_age[leaf*AGE_W+:AGE_W] = head_age[leaf*AGE_W+:AGE_W];
        end else begin : gen_empty
          assign leaf_want[leaf] = 1'b0;
          assign leaf_age[leaf*AGE_W+:AGE_W] = {AGE_W{1'b0}};
        end
      end

      always @(*) begin
        node_want = leaf_want;
        node_age  = leaf_age;
        for (cand = 0; cand < PICK_N; cand = cand + 1) begin
          node_idx[cand*LINK_IW+:LINK_IW] = cand[LINK_IW-1:0];
        end
        take_right = 1'b0;
        for (width = PICK_N / 2; width >= 1; width = width / 2) begin
          for (cand = 0; cand < width; cand = cand + 1) begin
            take_right = node_want[2*cand+1] && (!node_want[2*cand] ||
                (node_age[(2*cand+1)*AGE_W+:AGE_W] > node_age[2*cand*AGE_W+:AGE_W]));
            node_want[cand] = node_want[2*cand] || node_want[2*cand+1];
            node_age[cand*AGE_W+:AGE_W] = take_right ? node_age[(2*cand+1)*AGE_W+:AGE_W] :
                node_age[2*cand*AGE_W+:AGE_W];
            node_idx[cand*LINK_IW+:LINK_IW] = take_right ?
                node_idx[(2*cand+1)*LINK_IW+:LINK_IW] : node_idx[2*cand*LINK_IW+:LINK_IW];
          end
        end
        pick       = node_idx[0+:LINK_IW];
        pick_found = node_want[0];
      end

      assign grant_idx[bank*LINK_IW+:LINK_IW] = pick;
      assign grant[bank*LINKS+:LINKS] = want & ({{(LINKS - 1) {1'b0}}, pick_found} << pick);

      assign bank_read[bank] = (want != {LINKS{1'b0}});

      // Writers alternate when both want the bank. The choice leaves out the
      // reads, so the read arbitration does not reach the write data mux and
      // the SECDED encoder. A bank takes no write in the cycle after a read
      // answered from a holding register, so that the register keeps its
      // word until the answer leaves.
      wire seg_want = seg_held && (seg_half0_reg == bank[0]);
      wire pc_want = pc_hold_valid_reg && (pc_hold_half_reg == bank[0]);
      wire pc_first = pc_want && (!seg_want || pc_first_reg[bank]);
      wire write_open = !bank_read[bank] && !fwd_pc_reg[bank] && !fwd_seg_reg[bank];
      assign pc_pick[bank]  = write_open && pc_first;
      assign seg_pick[bank] = write_open && seg_want && !pc_first;

      wire init_write = !init_done_reg && !bank_read[bank];
      wire ram_req = bank_read[bank] || seg_pick[bank] || pc_pick[bank] || init_write;
      wire ram_we = !bank_read[bank];
      wire [SIW-1:0] ram_addr = bank_read[bank] ? read_slot :
          !init_done_reg ? init_index_reg :
          pc_first ? pc_hold_slot_reg : seg_slot0_reg;
      wire [HALF_W-1:0] ram_wdata = !init_done_reg ? {HALF_W{1'b0}} :
          pc_first ? pc_hold_data_reg : seg_data0_reg;

      // A read of a half still held for writing is answered from the
      // holding register, the newer entry when both match
      wire seg_fwd0 = seg_held && (seg_half0_reg == bank[0]) && (seg_slot0_reg == read_slot);
      wire seg_fwd1 = (seg_count_reg == 2'd2) && (seg_half1_reg == bank[0]) &&
          (seg_slot1_reg == read_slot);
      wire pc_fwd = pc_hold_valid_reg && (pc_hold_half_reg == bank[0]) &&
          (pc_hold_slot_reg == read_slot);

      // The bank registers the code word off the macro and decodes it
      // behind the register, so the answer carries the decoder
      /* verilator lint_off PINCONNECTEMPTY */
      gsf_ram_1p #(
          .DEPTH    (IBUF_CELLS),
          .DATA_W   (HALF_W),
          .READ_REG (1),
          .READ_CODE(1)
      ) u_ram (
          .clk          (clk),
          .rst_n        (rst_n),
          .req          (ram_req),
          .we           (ram_we),
          .addr         (ram_addr),
          .wdata        (ram_wdata),
          .rvalid       (),
          .rdata        (bank_rdata[bank*HALF_W+:HALF_W]),
          .rd_err_corr  (),
          .rd_err_uncorr(bank_uncorr[bank]),
          .scrub_en     (scrub_en && init_done_reg),
          .err_corr     (bank_err_corr[bank]),
          .err_uncorr   (bank_err_uncorr[bank])
      );
      /* verilator lint_on PINCONNECTEMPTY */

      always @(posedge clk) begin
        if (!rst_n) begin
          pc_first_reg[bank] <= 1'b0;
        end else if (seg_want && pc_want && write_open) begin
          pc_first_reg[bank] <= !pc_first_reg[bank];
        end
      end

      // Reads answered from a holding register
      always @(posedge clk) begin
        if (!rst_n) begin
          fwd_pc_reg[bank]         <= 1'b0;
          fwd_seg_reg[bank]        <= 1'b0;
          fwd_seg_second_reg[bank] <= 1'b0;
        end else begin
          fwd_pc_reg[bank]         <= bank_read[bank] && pc_fwd;
          fwd_seg_reg[bank]        <= bank_read[bank] && (seg_fwd0 || seg_fwd1);
          fwd_seg_second_reg[bank] <= bank_read[bank] && seg_fwd1 && !seg_shift;
        end
      end

      // The entry is followed through one more shift on its way to the
      // answer. The peer controller entry goes ahead of the segmenter's.
      wire from_seg = fwd_seg_reg[bank] && !fwd_pc_reg[bank];
      wire in_second = fwd_seg_second_reg[bank] && !seg_shift;

      assign bank_source[bank*SOURCES+SRC_RAM0] = (bank == 0) && !fwd_pc_reg[bank] &&
          !fwd_seg_reg[bank];
      assign bank_source[bank*SOURCES+SRC_RAM1] = (bank == 1) && !fwd_pc_reg[bank] &&
          !fwd_seg_reg[bank];
      assign bank_source[bank*SOURCES+SRC_PC] = fwd_pc_reg[bank];
      assign bank_source[bank*SOURCES+SRC_SEG0] = from_seg && !in_second;
      assign bank_source[bank*SOURCES+SRC_SEG1] = from_seg && in_second;
    end
  endgenerate

  // ----------------------------------------------------------------------------
  // Answers, one per link and cycle
  // ----------------------------------------------------------------------------
  // Each link holds the source of its answer in flops, so every answer bit
  // is one AND-OR after the bank decoders and the holding registers.
  // The source is held twice, the second copy for the upper half of the
  // word, so that each copy drives half the answer bits. The second copy
  // loads only around an answer, which keeps synthesis from merging the
  // two.
  localparam LOWER_W = HALF_W / 2;

  reg  [        LINKS-1:0] read_valid_reg;
  reg  [        LINKS-1:0] read_bank_reg;
  reg  [        LINKS-1:0] rsp_valid_reg;
  reg  [LINKS*SOURCES-1:0] rsp_source_reg;
  reg  [LINKS*SOURCES-1:0] rsp_upper_reg;
  reg  [        LINKS-1:0] rsp_uncorr;
  reg  [ LINKS*HALF_W-1:0] rsp_data;
  wire [LINKS*SOURCES-1:0] rsp_source_next;

  genvar answer;
  generate
    for (answer = 0; answer < LINKS; answer = answer + 1) begin : gen_source
      assign rsp_source_next[answer*SOURCES+:SOURCES] = {SOURCES{read_valid_reg[answer]}} &
          (read_bank_reg[answer] ? bank_source[SOURCES+:SOURCES] : bank_source[0+:SOURCES]);
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      read_valid_reg <= {LINKS{1'b0}};
      rsp_valid_reg  <= {LINKS{1'b0}};
      rsp_source_reg <= {(LINKS * SOURCES) {1'b0}};
    end else begin
      read_valid_reg <= served;
      rsp_valid_reg  <= read_valid_reg;
      rsp_source_reg <= rsp_source_next;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_upper_reg <= {(LINKS * SOURCES) {1'b0}};
    end else begin
      for (link = 0; link < LINKS; link = link + 1) begin
        if (read_valid_reg[link] || rsp_valid_reg[link]) begin
          rsp_upper_reg[link*SOURCES+:SOURCES] <= rsp_source_next[link*SOURCES+:SOURCES];
        end
      end
    end
  end

  always @(posedge clk) begin
    read_bank_reg <= grant[LINKS+:LINKS];
  end

  always @(*) begin
    for (link = 0; link < LINKS; link = link + 1) begin
      rsp_uncorr[link] = (rsp_source_reg[link*SOURCES+SRC_RAM0] && bank_uncorr[0]) ||
          (rsp_source_reg[link*SOURCES+SRC_RAM1] && bank_uncorr[1]);
      rsp_data[link*HALF_W+:LOWER_W] =
          ({LOWER_W{rsp_source_reg[link*SOURCES+SRC_RAM0]}} & bank_rdata[0+:LOWER_W]) |
          ({LOWER_W{rsp_source_reg[link*SOURCES+SRC_RAM1]}} & bank_rdata[HALF_W+:LOWER_W]) |
          ({LOWER_W{rsp_source_reg[link*SOURCES+SRC_PC]}} & pc_hold_data_reg[0+:LOWER_W]) |
          ({LOWER_W{rsp_source_reg[link*SOURCES+SRC_SEG0]}} & seg_data0_reg[0+:LOWER_W]) |
          ({LOWER_W{rsp_source_reg[link*SOURCES+SRC_SEG1]}} & seg_data1_reg[0+:LOWER_W]);
      rsp_data[link*HALF_W+LOWER_W+:HALF_W-LOWER_W] =
          ({(HALF_W - LOWER_W) {rsp_upper_reg[link*SOURCES+SRC_RAM0]}} &
           bank_rdata[LOWER_W+:HALF_W-LOWER_W]) |
          ({(HALF_W - LOWER_W) {rsp_upper_reg[link*SOURCES+SRC_RAM1]}} &
           bank_rdata[HALF_W+LOWER_W+:HALF_W-LOWER_W]) |
          ({(HALF_W - LOWER_W) {rsp_upper_reg[link*SOURCES+SRC_PC]}} &
           pc_hold_data_reg[LOWER_W+:HALF_W-LOWER_W]) |
          ({(HALF_W - LOWER_W) {rsp_upper_reg[link*SOURCES+SRC_SEG0]}} &
           seg_data0_reg[LOWER_W+:HALF_W-LOWER_W]) |
          ({(HALF_W - LOWER_W) {rsp_upper_reg[link*SOURCES+SRC_SEG1]}} &
           seg_data1_reg[LOWER_W+:HALF_W-LOWER_W]);
    end
  end

  assign tx_rsp_valid  = rsp_valid_reg;
  assign tx_rsp_uncorr = rsp_uncorr;
  assign tx_rsp_data   = rsp_data;

  // Upper slot bits are zero in the small build
  generate
    if (PAD_W > 0) begin : gen_pad
      wire unused_slot_bits = ^{seg_wr_slot[`GSF_SLOT_W-1:SIW], pc_wr_slot[`GSF_SLOT_W-1:SIW]};
    end
  endgenerate

  assign ecc_corr   = |bank_err_corr;
  assign ecc_uncorr = |bank_err_uncorr;

endmodule
