// ============================================================================
// gsf_peer_rx.v
// Received control cell read-out and entry stream
// ============================================================================
`include "gsf_defs.vh"

// One cell is handled at a time. The first item handed on is the header
// (first set, word 0 with the epochs), then every entry in order. Only one
// half is held, so the R half is read once the L entries are handed on.
module gsf_peer_rx #(
    parameter NODES = 16,
    parameter LINKS = 4
) (
    input wire             clk,
    input wire             rst_n,
    input wire [NODES-1:0] cfg_peer_present,

    // Descriptors from the link receivers
    input  wire [              LINKS-1:0] s_ctrl_valid,
    output wire [              LINKS-1:0] s_ctrl_ready,
    input  wire [LINKS*`GSF_ECDESC_W-1:0] s_ctrl_desc,

    // Egress buffer
    output wire                   buf_rd_valid,
    input  wire                   buf_rd_ready,
    output wire [`GSF_SLOT_W-1:0] buf_rd_slot,
    output wire                   buf_rd_half,
    input  wire                   buf_rsp_valid,
    input  wire                   buf_rsp_uncorr,
    input  wire [`GSF_HALF_W-1:0] buf_rsp_data,
    output wire                   free_valid,
    input  wire                   free_ready,
    output wire [`GSF_SLOT_W-1:0] free_slot,

    // Header and entry stream
    output wire                   item_valid,
    input  wire                   item_ready,
    output wire                   item_header,
    output wire                   item_last,
    output wire [`GSF_NODE_W-1:0] item_src,
    output wire [            2:0] item_opcode,
    output wire [`GSF_MASK_W-1:0] item_mask,
    output wire [           31:0] item_word,

    output wire ev_ctrl_rx,
    output wire ev_ctrl_drop
);

  localparam LINK_W = (LINKS > 1) ? $clog2(LINKS) : 1;
  localparam PEER_W = (NODES > 1) ? $clog2(NODES) : 1;
  localparam integer NODE_COUNT = NODES;
  localparam [`GSF_NODE_W:0] NODE_LIMIT = NODE_COUNT[`GSF_NODE_W:0];
  localparam [3:0] MAX_ENTRIES = `GSF_CTRL_ENTRIES;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_READ = 3'd1;
  localparam [2:0] ST_WAIT = 3'd2;
  localparam [2:0] ST_ITEMS = 3'd3;
  localparam [2:0] ST_FREE = 3'd4;

  reg  [            2:0] state_reg;
  reg  [`GSF_SLOT_W-1:0] slot_reg;
  reg  [`GSF_NODE_W-1:0] src_reg;
  reg  [            2:0] opcode_reg;
  reg  [`GSF_MASK_W-1:0] mask_reg;
  reg  [            3:0] entries_reg;
  reg                    half_sel_reg;
  reg  [            3:0] word_reg;
  reg  [`GSF_HALF_W-1:0] half_reg;
  reg                    drop_reg;

  // ----------------------------------------------------------------------------
  // Descriptor choice
  // ----------------------------------------------------------------------------
  // The link is picked a cycle or more ahead and registered, so s_ctrl_ready
  // comes from flops. The pick is normally made while the cell before is
  // still being read out. A picked link whose valid has dropped is let go
  // and the arbiter runs again.
  reg                    pick_valid_reg;
  reg  [      LINKS-1:0] pick_grant_reg;
  reg  [     LINK_W-1:0] pick_index_reg;

  wire [      LINKS-1:0] link_grant;
  wire [     LINK_W-1:0] link_index;
  wire                   idle = (state_reg == ST_IDLE);
  wire                   offer = idle && pick_valid_reg;
  wire                   pick_go = !pick_valid_reg && (s_ctrl_valid != {LINKS{1'b0}});
  wire                   accept = offer && ((s_ctrl_valid & pick_grant_reg) != {LINKS{1'b0}});

  gsf_rr_arb #(
      .N(LINKS)
  ) u_link_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (s_ctrl_valid),
      .grant    (link_grant),
      .grant_idx(link_index),
      .accept   (pick_go)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      pick_valid_reg <= 1'b0;
    end else if (pick_go) begin
      pick_valid_reg <= 1'b1;
    end else if (offer) begin
      pick_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (pick_go) begin
      pick_grant_reg <= link_grant;
      pick_index_reg <= link_index;
    end
  end

  assign s_ctrl_ready = offer ? pick_grant_reg : {LINKS{1'b0}};

  wire [`GSF_ECDESC_W-1:0] desc = s_ctrl_desc[pick_index_reg*`GSF_ECDESC_W+:`GSF_ECDESC_W];
  wire [`GSF_NODE_W-1:0] desc_src = desc[`GSF_EC_SRC];
  wire [3:0] desc_entries = desc[`GSF_EC_ENTRIES];
  wire [2:0] desc_opcode = desc[`GSF_EC_OP];

  // Reserved opcodes and entry counts above 13 discard the cell whole. The
  // link receiver gives a cell for another node, or with more than 15
  // entries, a count of 15.
  wire desc_sane = (desc_opcode <= `GSF_OP_MASK) && (desc_entries <= MAX_ENTRIES);
  wire [PEER_W-1:0] desc_peer = desc_src[PEER_W-1:0];
  wire desc_known = desc_sane && ({1'b0, desc_src} < NODE_LIMIT) && cfg_peer_present[desc_peer];

  // ----------------------------------------------------------------------------
  // Read-out
  // ----------------------------------------------------------------------------
  // Word w sits in half w / 7 at position w mod 7
  wire [3:0] word_offset = half_sel_reg ? (word_reg - 4'd7) : word_reg;
  wire [2:0] word_pos = word_offset[2:0];
  wire [3:0] last_word = entries_reg;
  wire items_done = (word_reg > last_word);
  wire need_right = !half_sel_reg && (word_reg == 4'd7);

  assign item_valid  = (state_reg == ST_ITEMS) && !items_done && !need_right;
  assign item_header = (word_reg == 4'd0);
  assign item_last   = (word_reg == last_word);
  assign item_src    = src_reg;
  assign item_opcode = opcode_reg;
  assign item_mask   = mask_reg;
  assign item_word   = half_reg[word_pos*32+:32];

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
    end else begin
      case (state_reg)
        ST_IDLE: begin
          if (accept) begin
            state_reg <= desc_known ? ST_READ : ST_FREE;
          end
        end
        ST_READ: begin
          if (buf_rd_ready) begin
            state_reg <= ST_WAIT;
          end
        end
        ST_WAIT: begin
          if (buf_rsp_valid) begin
            state_reg <= buf_rsp_uncorr ? ST_FREE : ST_ITEMS;
          end
        end
        ST_ITEMS: begin
          if (items_done || (item_valid && item_ready && (word_reg == last_word))) begin
            state_reg <= ST_FREE;
          end else if (need_right) begin
            state_reg <= ST_READ;
          end
        end
        ST_FREE: begin
          if (free_ready) begin
            state_reg <= ST_IDLE;
          end
        end
        default: state_reg <= ST_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      slot_reg     <= desc[`GSF_EC_SLOT];
      src_reg      <= desc_src;
      opcode_reg   <= desc_opcode;
      mask_reg     <= desc[`GSF_EC_MASK];
      entries_reg  <= desc_entries;
      half_sel_reg <= 1'b0;
      word_reg     <= 4'd0;
      drop_reg     <= !desc_known;
    end else begin
      if ((state_reg == ST_ITEMS) && need_right) begin
        half_sel_reg <= 1'b1;
      end
      if (item_valid && item_ready) begin
        word_reg <= word_reg + 4'd1;
      end
      if ((state_reg == ST_WAIT) && buf_rsp_valid && buf_rsp_uncorr) begin
        drop_reg <= 1'b1;
      end
    end
    if ((state_reg == ST_WAIT) && buf_rsp_valid) begin
      half_reg <= buf_rsp_data;
    end
  end

  assign buf_rd_valid = (state_reg == ST_READ);
  assign buf_rd_slot  = slot_reg;
  assign buf_rd_half  = half_sel_reg;
  assign free_valid   = (state_reg == ST_FREE);
  assign free_slot    = slot_reg;

  // ----------------------------------------------------------------------------
  // Events
  // ----------------------------------------------------------------------------
  reg drop_pulse_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      drop_pulse_reg <= 1'b0;
    end else begin
      drop_pulse_reg <= (state_reg == ST_FREE) && free_ready && drop_reg;
    end
  end

  reg rx_pulse_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rx_pulse_reg <= 1'b0;
    end else begin
      rx_pulse_reg <= accept;
    end
  end

  assign ev_ctrl_rx = rx_pulse_reg;

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, word_offset[3]};
  /* verilator lint_on UNUSEDSIGNAL */
  assign ev_ctrl_drop = drop_pulse_reg;

endmodule
