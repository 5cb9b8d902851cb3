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
  // each ready comes from a flop. It goes to its bank in the same cycle when
  // no read wants the bank, and otherwise waits here. The segmenter has two
  // entries, so that a write held behind a read does not cost it a cycle.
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
  wire              seg_write = seg_held || seg_take;
  wire [   SIW-1:0] seg_write_slot = seg_held ? seg_slot0_reg : seg_wr_slot[SIW-1:0];
  wire              seg_write_half = seg_held ? seg_half0_reg : seg_wr_half;
  wire [HALF_W-1:0] seg_write_data = seg_held ? seg_data0_reg : seg_wr_data;
  wire              seg_written = (seg_pick != {BANKS{1'b0}});
  wire              seg_shift = seg_written && (seg_count_reg == 2'd2);
  wire              seg_load0 = seg_take && (seg_held ? seg_written : !seg_written);
  wire              seg_load1 = seg_take && seg_held && !seg_written;

  wire              pc_take = pc_wr_valid && pc_wr_ready;
  wire              pc_write = pc_hold_valid_reg || pc_take;
  wire [   SIW-1:0] pc_write_slot = pc_hold_valid_reg ? pc_hold_slot_reg : pc_wr_slot[SIW-1:0];
  wire              pc_write_half = pc_hold_valid_reg ? pc_hold_half_reg : pc_wr_half;
  wire [HALF_W-1:0] pc_write_data = pc_hold_valid_reg ? pc_hold_data_reg : pc_wr_data;

  always @(posedge clk) begin
    if (!rst_n) begin
      seg_count_reg     <= 2'd0;
      pc_hold_valid_reg <= 1'b0;
    end else begin
      seg_count_reg     <= seg_count_reg + {1'b0, seg_take} - {1'b0, seg_written};
      pc_hold_valid_reg <= pc_write && (pc_pick == {BANKS{1'b0}});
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

  // Read stage
  reg  [        BANKS-1:0] read_reg;
  reg  [        BANKS-1:0] fwd_seg_reg;
  reg  [        BANKS-1:0] fwd_seg_second_reg;
  reg  [        BANKS-1:0] fwd_pc_reg;
  reg  [ BANKS*HALF_W-1:0] data_reg;
  reg  [        BANKS-1:0] uncorr_reg;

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
      // the SECDED encoder.
      wire seg_want = seg_write && (seg_write_half == bank[0]);
      wire pc_want = pc_write && (pc_write_half == bank[0]);
      wire pc_first = pc_want && (!seg_want || pc_first_reg[bank]);
      assign pc_pick[bank]  = !bank_read[bank] && pc_first;
      assign seg_pick[bank] = !bank_read[bank] && seg_want && !pc_first;

      wire init_write = !init_done_reg && !bank_read[bank];
      wire ram_req = bank_read[bank] || seg_pick[bank] || pc_pick[bank] || init_write;
      wire ram_we = !bank_read[bank];
      wire [SIW-1:0] ram_addr = bank_read[bank] ? read_slot :
          pc_pick[bank] ? pc_write_slot :
          seg_pick[bank] ? seg_write_slot : init_index_reg;
      wire [HALF_W-1:0] ram_wdata = !init_done_reg ? {HALF_W{1'b0}} :
          pc_first ? pc_write_data : seg_write_data;

      // A read of a half still held for writing returns the held data, the
      // newer entry when both match. An entry that matches is for this bank,
      // so it is not written in this cycle, and the second entry moves to
      // the first only when the first goes to the other bank.
      wire seg_fwd0 = seg_held && (seg_half0_reg == bank[0]) && (seg_slot0_reg == read_slot);
      wire seg_fwd1 = (seg_count_reg == 2'd2) && (seg_half1_reg == bank[0]) &&
          (seg_slot1_reg == read_slot);
      wire pc_fwd = pc_hold_valid_reg && (pc_hold_half_reg == bank[0]) &&
          (pc_hold_slot_reg == read_slot);

      /* verilator lint_off PINCONNECTEMPTY */
      gsf_ram_1p #(
          .DEPTH (IBUF_CELLS),
          .DATA_W(HALF_W)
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
        end else if (seg_want && pc_want && !bank_read[bank]) begin
          pc_first_reg[bank] <= !pc_first_reg[bank];
        end
      end

      // Read data is registered after SECDED, so no output starts at the
      // macro. The holding registers keep their word through the next
      // cycle because a writer is not ready while its word is held.
      always @(posedge clk) begin
        if (!rst_n) begin
          read_reg[bank] <= 1'b0;
        end else begin
          read_reg[bank] <= bank_read[bank];
        end
      end

      always @(posedge clk) begin
        fwd_seg_reg[bank]        <= seg_fwd0 || seg_fwd1;
        fwd_seg_second_reg[bank] <= seg_fwd1 && !seg_shift;
        fwd_pc_reg[bank]         <= pc_fwd;
        if (read_reg[bank]) begin
          data_reg[bank*HALF_W+:HALF_W] <= fwd_pc_reg[bank] ? pc_hold_data_reg :
              !fwd_seg_reg[bank] ? bank_rdata[bank*HALF_W+:HALF_W] :
              fwd_seg_second_reg[bank] ? seg_data1_reg : seg_data0_reg;
          uncorr_reg[bank] <= bank_uncorr[bank] && !fwd_pc_reg[bank] && !fwd_seg_reg[bank];
        end
      end
    end
  endgenerate

  // ----------------------------------------------------------------------------
  // Answers, one per link and cycle
  // ----------------------------------------------------------------------------
  // Each link has its own answer flag and bank select, so every answer bit
  // is one mux after the bank's data register.
  reg [       LINKS-1:0] read_valid_reg;
  reg [       LINKS-1:0] read_bank_reg;
  reg [       LINKS-1:0] rsp_valid_reg;
  reg [       LINKS-1:0] rsp_bank_reg;
  reg [       LINKS-1:0] rsp_uncorr;
  reg [LINKS*HALF_W-1:0] rsp_data;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_valid_reg <= {LINKS{1'b0}};
      rsp_valid_reg  <= {LINKS{1'b0}};
    end else begin
      read_valid_reg <= served;
      rsp_valid_reg  <= read_valid_reg;
    end
  end

  always @(posedge clk) begin
    read_bank_reg <= grant[LINKS+:LINKS];
    rsp_bank_reg  <= read_bank_reg;
  end

  always @(*) begin
    for (link = 0; link < LINKS; link = link + 1) begin
      rsp_uncorr[link] = rsp_valid_reg[link] && uncorr_reg[rsp_bank_reg[link]];
      rsp_data[link*HALF_W+:HALF_W] = rsp_bank_reg[link] ? data_reg[HALF_W+:HALF_W] :
          data_reg[0+:HALF_W];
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
