// ============================================================================
// gsf_voq_free.v
// Ingress free FIFO, prefetch and control pool
// ============================================================================
`include "gsf_defs.vh"

module gsf_voq_free #(
    parameter LINKS      = 4,
    parameter IBUF_CELLS = 1024,
    parameter CTRL_SLOTS = `GSF_CTRL_SLOTS,
    parameter SLOT_IW    = $clog2(IBUF_CELLS)
) (
    input wire clk,
    input wire rst_n,
    input wire scrub_en,

    // Initialization from the VOQ manager
    input wire               init_active,
    input wire [SLOT_IW-1:0] init_index,
    input wire               init_done,

    // Free data slots, first-word fall-through, and the entry behind the head
    output wire               free_valid,
    output wire [SLOT_IW-1:0] free_slot,
    output wire               free_second_valid,
    output wire [SLOT_IW-1:0] free_second_slot,
    input  wire               free_pop,

    // Slots from the two chain walkers
    input  wire [          1:0] walk_push_valid,
    output wire [          1:0] walk_push_ready,
    input  wire [2*SLOT_IW-1:0] walk_push_slot,

    // Slot release from the link transmitters
    input  wire [            LINKS-1:0] rel_valid,
    output wire [            LINKS-1:0] rel_ready,
    input  wire [LINKS*`GSF_SLOT_W-1:0] rel_slot,
    input  wire [            LINKS-1:0] rel_ctrl,

    // Control slot pool
    output wire               cpool_valid,
    output wire [SLOT_IW-1:0] cpool_slot,
    input  wire               cpool_pop,

    // Status
    output wire [SLOT_IW:0] free_count,
    output wire             err_corr,
    output wire             err_uncorr,
    output wire             err_repair
);

  localparam DATA_SLOTS = IBUF_CELLS - CTRL_SLOTS;
  localparam CTRL_IW = $clog2(CTRL_SLOTS);
  localparam PF_DEPTH = 4;
  localparam PF_COUNT_W = $clog2(PF_DEPTH + 1);
  localparam PF_PTR_W = $clog2(PF_DEPTH);
  localparam PUSHERS = LINKS + 2;
  localparam PUSH_IW = $clog2(PUSHERS);
  localparam [SLOT_IW-1:0] DATA_BASE = CTRL_SLOTS[SLOT_IW-1:0];
  localparam [SLOT_IW:0] DATA_COUNT = DATA_SLOTS[SLOT_IW:0];
  localparam integer LAST_INDEX = IBUF_CELLS - 1;
  localparam [SLOT_IW-1:0] LAST_WORD = LAST_INDEX[SLOT_IW-1:0];

  // ----------------------------------------------------------------------------
  // Release holding registers
  // ----------------------------------------------------------------------------
  // A data slot released by a link waits here for the RAM port, so rel_ready
  // is a flop. A control slot goes straight back to the pool.
  wire    [      PUSHERS-1:0] push_grant;
  wire                        push_go;
  reg     [        LINKS-1:0] hold_valid_reg;
  reg     [LINKS*SLOT_IW-1:0] hold_slot_reg;
  wire    [        LINKS-1:0] rel_take = rel_valid & rel_ready & ~rel_ctrl;
  wire    [        LINKS-1:0] hold_done = push_grant[LINKS-1:0] & {LINKS{push_go}};

  integer                     link;

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_valid_reg <= {LINKS{1'b0}};
    end else begin
      hold_valid_reg <= (hold_valid_reg & ~hold_done) | rel_take;
    end
  end

  always @(posedge clk) begin
    for (link = 0; link < LINKS; link = link + 1) begin
      if (rel_take[link]) begin
        hold_slot_reg[link*SLOT_IW+:SLOT_IW] <= rel_slot[link*`GSF_SLOT_W+:SLOT_IW];
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Push arbitration: held releases and walkers
  // ----------------------------------------------------------------------------
  wire [PUSHERS-1:0] push_req;
  wire [PUSH_IW-1:0] push_grant_idx;
  reg  [SLOT_IW-1:0] push_slot;

  assign push_req = {walk_push_valid, hold_valid_reg};

  gsf_rr_arb #(
      .N(PUSHERS)
  ) u_push_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (push_req),
      .grant    (push_grant),
      .grant_idx(push_grant_idx),
      .accept   (push_go)
  );

  always @(*) begin
    push_slot = (push_grant_idx == LINKS[PUSH_IW-1:0]) ? walk_push_slot[0+:SLOT_IW] :
        walk_push_slot[SLOT_IW+:SLOT_IW];
    for (link = 0; link < LINKS; link = link + 1) begin
      if (push_grant_idx == link[PUSH_IW-1:0]) begin
        push_slot = hold_slot_reg[link*SLOT_IW+:SLOT_IW];
      end
    end
  end

  // ----------------------------------------------------------------------------
  // RAM port: refill first, then push
  // ----------------------------------------------------------------------------
  reg [SLOT_IW-1:0] wr_ptr_reg;
  reg [SLOT_IW-1:0] rd_ptr_reg;
  reg [SLOT_IW:0] ram_count_reg;
  reg inflight_reg;
  reg [PF_COUNT_W-1:0] pf_count;

  wire pf_room = ({1'b0, pf_count} + {{PF_COUNT_W{1'b0}}, inflight_reg}) < PF_DEPTH;
  wire refill_go = init_done && pf_room && (ram_count_reg != {(SLOT_IW + 1) {1'b0}});
  assign push_go = init_done && !refill_go && (push_req != {PUSHERS{1'b0}});

  wire ram_req = init_active || refill_go || push_go;
  wire ram_we = init_active || push_go;
  wire [SLOT_IW-1:0] ram_addr = init_active ? init_index : refill_go ? rd_ptr_reg : wr_ptr_reg;
  // Data slots sit above the control pool
  wire [SLOT_IW-1:0] init_word = (init_index < DATA_SLOTS[SLOT_IW-1:0]) ? init_index + DATA_BASE :
      {SLOT_IW{1'b0}};
  wire [SLOT_IW-1:0] ram_wdata = init_active ? init_word : push_slot;
  wire ram_rvalid;
  wire [SLOT_IW-1:0] ram_rdata;
  wire ram_rd_uncorr;

  /* verilator lint_off PINCONNECTEMPTY */
  gsf_ram_mirror_1p #(
      .DEPTH (IBUF_CELLS),
      .DATA_W(SLOT_IW)
  ) u_ram (
      .clk          (clk),
      .rst_n        (rst_n),
      .req          (ram_req),
      .we           (ram_we),
      .addr         (ram_addr),
      .wdata        (ram_wdata),
      .rvalid       (ram_rvalid),
      .rdata        (ram_rdata),
      .rd_err_corr  (),
      .rd_err_uncorr(ram_rd_uncorr),
      .scrub_en     (scrub_en && init_done),
      .err_corr     (err_corr),
      .err_uncorr   (err_uncorr),
      .err_repair   (err_repair)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg    <= DATA_SLOTS[SLOT_IW-1:0];
      rd_ptr_reg    <= {SLOT_IW{1'b0}};
      ram_count_reg <= DATA_COUNT;
      inflight_reg  <= 1'b0;
    end else begin
      inflight_reg <= refill_go;
      if (refill_go) begin
        rd_ptr_reg <= (rd_ptr_reg == LAST_WORD) ? {SLOT_IW{1'b0}} : rd_ptr_reg + 1'b1;
      end
      if (push_go) begin
        wr_ptr_reg <= (wr_ptr_reg == LAST_WORD) ? {SLOT_IW{1'b0}} : wr_ptr_reg + 1'b1;
      end
      if (push_go && !refill_go) begin
        ram_count_reg <= ram_count_reg + 1'b1;
      end else if (refill_go && !push_go) begin
        ram_count_reg <= ram_count_reg - 1'b1;
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Prefetch
  // ----------------------------------------------------------------------------
  // An entry that is uncorrectable in both copies names no known slot, so it
  // is dropped here and the next refill takes the following entry. The slot it
  // held leaks until reset, and the RAM's own error pulse counts it.
  wire entry_read = inflight_reg && ram_rvalid;
  wire entry_lost = entry_read && ram_rd_uncorr;

  reg [SLOT_IW-1:0] pf_mem[0:PF_DEPTH-1];
  reg [PF_PTR_W-1:0] pf_wr_reg;
  reg [PF_PTR_W-1:0] pf_rd_reg;
  wire pf_push = entry_read && !entry_lost;
  wire pf_pop = free_pop && free_valid;
  wire [PF_PTR_W-1:0] pf_second = pf_rd_reg + 1'b1;

  always @(posedge clk) begin
    if (pf_push) begin
      pf_mem[pf_wr_reg] <= ram_rdata;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pf_wr_reg <= {PF_PTR_W{1'b0}};
      pf_rd_reg <= {PF_PTR_W{1'b0}};
      pf_count  <= {PF_COUNT_W{1'b0}};
    end else begin
      if (pf_push) begin
        pf_wr_reg <= pf_wr_reg + 1'b1;
      end
      if (pf_pop) begin
        pf_rd_reg <= pf_second;
      end
      pf_count <= pf_count + {{(PF_COUNT_W - 1) {1'b0}}, pf_push} -
          {{(PF_COUNT_W - 1) {1'b0}}, pf_pop};
    end
  end

  assign free_valid = init_done && (pf_count != {PF_COUNT_W{1'b0}});
  assign free_slot = pf_mem[pf_rd_reg];
  assign free_second_valid = init_done && (pf_count > {{(PF_COUNT_W - 1) {1'b0}}, 1'b1});
  assign free_second_slot = pf_mem[pf_second];
  assign free_count = ram_count_reg + {{(SLOT_IW + 1 - PF_COUNT_W) {1'b0}}, pf_count} +
      {{SLOT_IW{1'b0}}, inflight_reg};

  // ----------------------------------------------------------------------------
  // Control pool bitmap
  // ----------------------------------------------------------------------------
  reg     [CTRL_SLOTS-1:0] cpool_free_reg;
  reg     [   CTRL_IW-1:0] cpool_pick;
  reg     [CTRL_SLOTS-1:0] cpool_return;
  integer                  bit_index;

  always @(*) begin
    cpool_pick = {CTRL_IW{1'b0}};
    for (bit_index = CTRL_SLOTS - 1; bit_index >= 0; bit_index = bit_index - 1) begin
      if (cpool_free_reg[bit_index]) begin
        cpool_pick = bit_index[CTRL_IW-1:0];
      end
    end
  end

  always @(*) begin
    cpool_return = {CTRL_SLOTS{1'b0}};
    for (link = 0; link < LINKS; link = link + 1) begin
      if (rel_valid[link] && rel_ready[link] && rel_ctrl[link]) begin
        cpool_return[rel_slot[link*`GSF_SLOT_W+:CTRL_IW]] = 1'b1;
      end
    end
  end

  wire cpool_take = cpool_pop && cpool_valid;
  wire [CTRL_SLOTS-1:0] cpool_clear = {{(CTRL_SLOTS - 1) {1'b0}}, cpool_take} << cpool_pick;

  always @(posedge clk) begin
    if (!rst_n) begin
      cpool_free_reg <= {CTRL_SLOTS{1'b1}};
    end else begin
      cpool_free_reg <= (cpool_free_reg & ~cpool_clear) | cpool_return;
    end
  end

  assign cpool_valid = init_done && (cpool_free_reg != {CTRL_SLOTS{1'b0}});
  assign cpool_slot = {{(SLOT_IW - CTRL_IW) {1'b0}}, cpool_pick};

  // ----------------------------------------------------------------------------
  // Handshake returns
  // ----------------------------------------------------------------------------
  assign rel_ready = {LINKS{init_done}} & ~hold_valid_reg;
  assign walk_push_ready = push_grant[LINKS+:2] & {2{push_go}};

endmodule
