// ============================================================================
// gsf_reasm_free.v
// Egress free FIFO, control pool and staged slots
// ============================================================================
`include "gsf_defs.vh"

module gsf_reasm_free #(
    parameter LINKS      = 4,
    parameter EBUF_CELLS = 1024
) (
    input  wire clk,
    input  wire rst_n,
    input  wire scrub_en,
    output wire init_done,

    // Staged data slots shared by the link receivers, control slots per link
    input  wire [            LINKS-1:0] dslot_req,
    output wire [            LINKS-1:0] dslot_valid,
    output wire [LINKS*`GSF_SLOT_W-1:0] dslot,
    output wire [            LINKS-1:0] cslot_valid,
    output wire [LINKS*`GSF_SLOT_W-1:0] cslot,
    input  wire [            LINKS-1:0] cslot_pop,

    // Slot returns
    input  wire [            LINKS-1:0] ret_valid,
    output wire [            LINKS-1:0] ret_ready,
    input  wire [LINKS*`GSF_SLOT_W-1:0] ret_slot,
    input  wire                         rsq_free_valid,
    output wire                         rsq_free_ready,
    input  wire [      `GSF_SLOT_W-1:0] rsq_free_slot,
    input  wire                         pc_free_valid,
    output wire                         pc_free_ready,
    input  wire [      `GSF_SLOT_W-1:0] pc_free_slot,
    input  wire                         out_free_valid,
    output wire                         out_free_ready,
    input  wire [      `GSF_SLOT_W-1:0] out_free_slot,
    input  wire                         disc_free_valid,
    output wire                         disc_free_ready,
    input  wire [      `GSF_SLOT_W-1:0] disc_free_slot,

    // Free data slots, and an entry dropped as unreadable
    output wire [`GSF_SLOT_W:0] free_count,
    output wire                 free_lost,

    // Errors
    output wire ecc_corr,
    output wire ecc_uncorr,
    output wire ecc_repair
);

  localparam SW = `GSF_SLOT_W;
  localparam ADDR_W = $clog2(EBUF_CELLS);
  localparam CTRL = `GSF_CTRL_SLOTS;
  localparam CTRL_W = $clog2(CTRL);
  localparam DATA_SLOTS = EBUF_CELLS - CTRL;
  localparam SOURCES = LINKS + 4;
  localparam SOURCE_IW = $clog2(SOURCES);
  localparam LINK_IW = LINKS > 1 ? $clog2(LINKS) : 1;
  localparam integer STAGE = LINKS;
  localparam STAGE_CW = $clog2(STAGE + 1);
  localparam STAGE_IW = STAGE > 1 ? $clog2(STAGE) : 1;
  localparam [STAGE_CW:0] STAGE_FULL = STAGE[STAGE_CW:0];

  // Slots 0 to 31 form the control pool, the rest are data slots
  localparam [SW-1:0] CTRL_END = CTRL;
  localparam integer DATA_COUNT = DATA_SLOTS;
  localparam integer LAST_INDEX = EBUF_CELLS - 1;

  // ----------------------------------------------------------------------------
  // Returns from other units
  // ----------------------------------------------------------------------------
  // A return from outside the unit that is not pushed in its own cycle waits
  // in a holding register, and the source's ready is that register's empty
  // flag. No ready then depends on another source's request through the push
  // arbiter.
  localparam OUTSIDE = LINKS + 2;

  wire [OUTSIDE-1:0] outside_valid = {pc_free_valid, rsq_free_valid, ret_valid};
  wire [OUTSIDE*SW-1:0] outside_slot = {pc_free_slot, rsq_free_slot, ret_slot};
  reg [OUTSIDE-1:0] hold_valid_reg;
  reg [OUTSIDE*SW-1:0] hold_slot_reg;
  wire [OUTSIDE-1:0] outside_ready = ~hold_valid_reg;
  wire [OUTSIDE-1:0] offer_valid = hold_valid_reg | outside_valid;
  wire [OUTSIDE*SW-1:0] offer_slot;

  // ----------------------------------------------------------------------------
  // Return sources {discard, output, peer controller, resequencer, receivers}
  // ----------------------------------------------------------------------------
  wire [SOURCES-1:0] source_valid = {disc_free_valid, out_free_valid, offer_valid};
  wire [SOURCES*SW-1:0] source_slot = {disc_free_slot, out_free_slot, offer_slot};
  wire [SOURCES-1:0] source_ctrl;
  wire [SOURCES-1:0] source_ready;
  reg [CTRL-1:0] ctrl_returned;

  genvar source;
  generate
    for (source = 0; source < SOURCES; source = source + 1) begin : g_source
      assign source_ctrl[source] = source_slot[source*SW+:SW] < CTRL_END;
    end
  endgenerate

  // Control slots go straight back to the pool bitmap
  integer index;
  always @(*) begin
    ctrl_returned = {CTRL{1'b0}};
    for (index = 0; index < SOURCES; index = index + 1) begin
      if (source_valid[index] && source_ctrl[index]) begin
        ctrl_returned = ctrl_returned |
                        ({{(CTRL - 1) {1'b0}}, 1'b1} << source_slot[index*SW+:CTRL_W]);
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Data pushes, one a cycle
  // ----------------------------------------------------------------------------
  reg init_done_reg;
  reg [ADDR_W-1:0] init_index_reg;
  reg [ADDR_W-1:0] wr_ptr_reg;
  reg [ADDR_W-1:0] rd_ptr_reg;
  reg [ADDR_W:0] free_total_reg;
  reg fetch_reg;
  reg turn_reg;
  reg [STAGE*SW-1:0] stage_slot_reg;
  reg [STAGE_CW-1:0] stage_count_reg;
  reg [STAGE_CW-1:0] taken;

  wire [SOURCES-1:0] push_req = source_valid & ~source_ctrl;
  wire [SOURCES-1:0] push_grant;
  wire [SOURCE_IW-1:0] push_index;
  wire [STAGE_CW:0] stage_booked = {1'b0, stage_count_reg} + {{STAGE_CW{1'b0}}, fetch_reg};
  wire fifo_filled = (free_total_reg != {{(ADDR_W - STAGE_CW) {1'b0}}, stage_booked});
  wire fetch_want = init_done_reg && (stage_booked < STAGE_FULL) && fifo_filled;
  wire push_want = init_done_reg && (|push_req);

  // Pushes and refills take turns when both wait
  wire push_go = push_want && (!fetch_want || turn_reg);
  wire fetch_go = fetch_want && !push_go;

  gsf_rr_arb #(
      .N(SOURCES)
  ) u_push_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (push_req),
      .grant    (push_grant),
      .grant_idx(push_index),
      .accept   (push_go)
  );

  assign source_ready    = source_ctrl | (push_grant & {SOURCES{push_go}});
  assign ret_ready       = outside_ready[LINKS-1:0];
  assign rsq_free_ready  = outside_ready[LINKS];
  assign pc_free_ready   = outside_ready[LINKS+1];
  assign out_free_ready  = source_ready[LINKS+2];
  assign disc_free_ready = source_ready[LINKS+3];

  // Holding registers
  genvar outside;
  generate
    for (outside = 0; outside < OUTSIDE; outside = outside + 1) begin : g_hold
      wire held = hold_valid_reg[outside];
      wire left = offer_valid[outside] && !source_ready[outside];

      assign offer_slot[outside*SW+:SW] = held ? hold_slot_reg[outside*SW+:SW] :
          outside_slot[outside*SW+:SW];

      always @(posedge clk) begin
        if (!rst_n) begin
          hold_valid_reg[outside] <= 1'b0;
        end else begin
          hold_valid_reg[outside] <= left;
        end
      end

      always @(posedge clk) begin
        if (!held && left) begin
          hold_slot_reg[outside*SW+:SW] <= outside_slot[outside*SW+:SW];
        end
      end
    end
  endgenerate

  // ----------------------------------------------------------------------------
  // Free FIFO RAM, entries held twice
  // ----------------------------------------------------------------------------
  wire ram_req = !init_done_reg || push_go || fetch_go;
  wire ram_we = !init_done_reg || push_go;
  wire [ADDR_W-1:0] ram_addr = !init_done_reg ? init_index_reg : push_go ? wr_ptr_reg : rd_ptr_reg;
  wire [    SW-1:0] ram_wdata = !init_done_reg ?
                                {{(SW - ADDR_W) {1'b0}}, init_index_reg} + CTRL_END :
                                source_slot[push_index*SW+:SW];
  wire ram_rvalid;
  wire [SW-1:0] ram_rdata;
  /* verilator lint_off UNUSEDSIGNAL */
  wire ram_rd_corr;
  /* verilator lint_on UNUSEDSIGNAL */
  wire ram_rd_uncorr;

  gsf_ram_mirror_1p #(
      .DEPTH (EBUF_CELLS),
      .DATA_W(SW)
  ) u_free_ram (
      .clk          (clk),
      .rst_n        (rst_n),
      .req          (ram_req),
      .we           (ram_we),
      .addr         (ram_addr),
      .wdata        (ram_wdata),
      .rvalid       (ram_rvalid),
      .rdata        (ram_rdata),
      .rd_err_corr  (ram_rd_corr),
      .rd_err_uncorr(ram_rd_uncorr),
      .scrub_en     (scrub_en),
      .err_corr     (ecc_corr),
      .err_uncorr   (ecc_uncorr),
      .err_repair   (ecc_repair)
  );

  // An entry that is uncorrectable in both copies names no known slot. It is
  // dropped and the slot it held leaks until reset. The free total loses it
  // as the read answers, and free_lost takes it out of the scheduler's
  // unreserved space a cycle later, from a flop.
  wire entry_lost = ram_rvalid && ram_rd_uncorr;
  wire fill = ram_rvalid && !entry_lost;

  // ----------------------------------------------------------------------------
  // Pointers and initial fill
  // ----------------------------------------------------------------------------
  wire [ADDR_W:0] inflow = {{ADDR_W{1'b0}}, push_go} + {{ADDR_W{1'b0}}, fill};
  wire [ADDR_W:0] outflow = {{(ADDR_W + 1 - STAGE_CW) {1'b0}}, taken} + {{ADDR_W{1'b0}}, fetch_reg};

  // Every entry is written, not only the data slots, so the scrub never reads
  // a word without valid check bits. The entries past the data slots are
  // overwritten by pushes before any fetch reaches them.
  always @(posedge clk) begin
    if (!rst_n) begin
      init_done_reg  <= 1'b0;
      init_index_reg <= {ADDR_W{1'b0}};
      wr_ptr_reg     <= {ADDR_W{1'b0}};
      rd_ptr_reg     <= {ADDR_W{1'b0}};
      free_total_reg <= {(ADDR_W + 1) {1'b0}};
      fetch_reg      <= 1'b0;
      turn_reg       <= 1'b0;
    end else if (!init_done_reg) begin
      init_index_reg <= init_index_reg + 1'b1;
      if (init_index_reg == LAST_INDEX[ADDR_W-1:0]) begin
        init_done_reg  <= 1'b1;
        wr_ptr_reg     <= DATA_SLOTS[ADDR_W-1:0];
        free_total_reg <= DATA_COUNT[ADDR_W:0];
      end
    end else begin
      fetch_reg <= fetch_go;
      if (push_want && fetch_want) begin
        turn_reg <= !turn_reg;
      end
      if (push_go) begin
        wr_ptr_reg <= wr_ptr_reg + 1'b1;
      end
      if (fetch_go) begin
        rd_ptr_reg <= rd_ptr_reg + 1'b1;
      end
      free_total_reg <= free_total_reg + inflow - outflow;
    end
  end

  // ----------------------------------------------------------------------------
  // Staged data slots
  // ----------------------------------------------------------------------------
  // The staged slots are shared, so a slot is never stranded in an idle
  // receiver while another receiver starts a granted cell. Requesting
  // receivers get the oldest staged slots in link order, one each. The
  // answer is registered and leaves the stage with it, because a receiver
  // always takes the slot it asked for.
  reg [LINKS-1:0] offer;
  reg [LINKS*STAGE_IW-1:0] offer_rank;
  reg [STAGE_CW-1:0] ahead;
  integer link_index;

  always @(*) begin
    ahead = {STAGE_CW{1'b0}};
    taken = {STAGE_CW{1'b0}};
    for (link_index = 0; link_index < LINKS; link_index = link_index + 1) begin
      offer[link_index] = dslot_req[link_index] && (ahead < stage_count_reg);
      offer_rank[link_index*STAGE_IW+:STAGE_IW] = ahead[STAGE_IW-1:0];
      ahead = ahead + {{(STAGE_CW - 1) {1'b0}}, dslot_req[link_index]};
      taken = taken + {{(STAGE_CW - 1) {1'b0}}, offer[link_index]};
    end
  end

  reg [LINKS-1:0] answer_valid_reg;
  reg [LINKS*SW-1:0] answer_slot_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      answer_valid_reg <= {LINKS{1'b0}};
    end else begin
      answer_valid_reg <= offer;
    end
  end

  genvar link;
  generate
    for (link = 0; link < LINKS; link = link + 1) begin : g_dslot
      wire [STAGE_IW-1:0] rank = offer_rank[link*STAGE_IW+:STAGE_IW];

      always @(posedge clk) begin
        if (offer[link]) begin
          answer_slot_reg[link*SW+:SW] <= stage_slot_reg[rank*SW+:SW];
        end
      end
    end
  endgenerate

  assign dslot_valid = answer_valid_reg;
  assign dslot = answer_slot_reg;

  wire [STAGE_CW-1:0] stage_kept = stage_count_reg - taken;
  wire [STAGE*SW-1:0] stage_shifted = stage_slot_reg >> (taken * SW);

  reg [STAGE*SW-1:0] stage_slot_next;
  integer entry;

  always @(*) begin
    stage_slot_next = stage_shifted;
    for (entry = 0; entry < STAGE; entry = entry + 1) begin
      if (fill && (stage_kept == entry[STAGE_CW-1:0])) begin
        stage_slot_next[entry*SW+:SW] = ram_rdata;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      stage_count_reg <= {STAGE_CW{1'b0}};
    end else begin
      stage_count_reg <= stage_kept + {{(STAGE_CW - 1) {1'b0}}, fill};
    end
  end

  always @(posedge clk) begin
    stage_slot_reg <= stage_slot_next;
  end

  // ----------------------------------------------------------------------------
  // Control pool
  // ----------------------------------------------------------------------------
  reg     [        CTRL-1:0] ctrl_free_reg;
  reg     [       LINKS-1:0] cslot_valid_reg;
  reg     [LINKS*CTRL_W-1:0] cslot_index_reg;

  // One allocation a cycle, lowest free slot to the lowest empty link
  reg     [      CTRL_W-1:0] alloc_index;
  reg     [     LINK_IW-1:0] alloc_link;
  integer                    bit_index;
  always @(*) begin
    alloc_index = {CTRL_W{1'b0}};
    alloc_link  = {LINK_IW{1'b0}};
    for (bit_index = CTRL - 1; bit_index >= 0; bit_index = bit_index - 1) begin
      if (ctrl_free_reg[bit_index]) begin
        alloc_index = bit_index[CTRL_W-1:0];
      end
    end
    for (bit_index = LINKS - 1; bit_index >= 0; bit_index = bit_index - 1) begin
      if (!cslot_valid_reg[bit_index]) begin
        alloc_link = bit_index[LINK_IW-1:0];
      end
    end
  end

  wire alloc = init_done_reg && (|ctrl_free_reg) && !(&cslot_valid_reg);
  wire [CTRL-1:0] alloc_mask = alloc ? ({{(CTRL - 1) {1'b0}}, 1'b1} << alloc_index) : {CTRL{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      ctrl_free_reg <= {CTRL{1'b1}};
    end else begin
      ctrl_free_reg <= (ctrl_free_reg & ~alloc_mask) | ctrl_returned;
    end
  end

  generate
    for (link = 0; link < LINKS; link = link + 1) begin : g_cslot
      wire give = alloc && (alloc_link == link);

      always @(posedge clk) begin
        if (!rst_n) begin
          cslot_valid_reg[link] <= 1'b0;
        end else if (give) begin
          cslot_valid_reg[link] <= 1'b1;
        end else if (cslot_pop[link]) begin
          cslot_valid_reg[link] <= 1'b0;
        end
      end

      always @(posedge clk) begin
        if (give) begin
          cslot_index_reg[link*CTRL_W+:CTRL_W] <= alloc_index;
        end
      end

      assign cslot[link*SW+:SW] = {{(SW - CTRL_W) {1'b0}}, cslot_index_reg[link*CTRL_W+:CTRL_W]};
    end
  endgenerate

  assign cslot_valid = cslot_valid_reg;

  // ----------------------------------------------------------------------------
  // Free data slots: FIFO, staged and in flight
  // ----------------------------------------------------------------------------
  reg free_lost_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      free_lost_reg <= 1'b0;
    end else begin
      free_lost_reg <= entry_lost;
    end
  end

  assign free_count = {{(SW - ADDR_W) {1'b0}}, free_total_reg};
  assign free_lost  = free_lost_reg;
  assign init_done  = init_done_reg;

endmodule
