// ============================================================================
// gsf_spray.v
// Soonest-start link choice for every cell
// ============================================================================
`include "gsf_defs.vh"

module gsf_spray #(
    parameter NODES = 16,
    parameter LINKS = 4
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire [            LINKS-1:0] link_admit,
    input  wire [NODES*`GSF_MASK_W-1:0] peer_mask,
    input  wire                         s_data_valid,
    output wire                         s_data_ready,
    input  wire [     `GSF_IDESC_W-1:0] s_data_desc,
    input  wire                         s_ctrl_valid,
    output wire                         s_ctrl_ready,
    input  wire [     `GSF_IDESC_W-1:0] s_ctrl_desc,
    input  wire                         s_back_valid,
    output wire                         s_back_ready,
    input  wire [     `GSF_IDESC_W-1:0] s_back_desc,
    output wire [            LINKS-1:0] m_tx_valid,
    input  wire [            LINKS-1:0] m_tx_ready,
    output wire [     `GSF_IDESC_W-1:0] m_tx_desc,
    input  wire [          LINKS*5-1:0] tx_start_wait,
    output wire [            NODES-1:0] dest_unreachable
);

  localparam DW = `GSF_IDESC_W;
  localparam MW = `GSF_MASK_W;
  localparam NODE_IW = NODES > 1 ? $clog2(NODES) : 1;
  localparam LINK_IW = LINKS > 1 ? $clog2(LINKS) : 1;
  localparam [4:0] HORIZON = `GSF_SPRAY_HORIZON;
  localparam integer LAST_LINK = LINKS - 1;

  // ----------------------------------------------------------------------------
  // Output register
  // ----------------------------------------------------------------------------
  // A descriptor whose link leaves admission before taking it is withdrawn
  // and placed again, because that link may never take it.
  reg              out_valid_reg;
  reg              out_orphan_reg;
  reg  [LINKS-1:0] out_link_reg;
  reg  [   DW-1:0] out_desc_reg;

  wire [LINKS-1:0] handing = out_link_reg & {LINKS{out_valid_reg && !out_orphan_reg}};
  wire             handed = |(handing & m_tx_ready);
  wire             withdraw = |(handing & ~link_admit) && !handed;

  assign m_tx_valid = handing;
  assign m_tx_desc  = out_desc_reg;

  // ----------------------------------------------------------------------------
  // Input skid registers
  // ----------------------------------------------------------------------------
  // Every ready comes from a flop. A source is taken straight into the choice
  // while its skid register is empty, and a descriptor that is not placed in
  // the cycle it is taken waits in the skid register instead.
  reg           ctrl_skid_valid_reg;
  reg  [DW-1:0] ctrl_skid_desc_reg;
  reg           back_skid_valid_reg;
  reg  [DW-1:0] back_skid_desc_reg;
  reg           data_skid_valid_reg;
  reg  [DW-1:0] data_skid_desc_reg;

  wire          ctrl_valid = ctrl_skid_valid_reg || s_ctrl_valid;
  wire [DW-1:0] ctrl_desc = ctrl_skid_valid_reg ? ctrl_skid_desc_reg : s_ctrl_desc;
  wire          back_valid = back_skid_valid_reg || s_back_valid;
  wire [DW-1:0] back_desc = back_skid_valid_reg ? back_skid_desc_reg : s_back_desc;
  wire          data_valid = data_skid_valid_reg || s_data_valid;
  wire [DW-1:0] data_desc = data_skid_valid_reg ? data_skid_desc_reg : s_data_desc;

  assign s_ctrl_ready = !ctrl_skid_valid_reg;
  assign s_back_ready = !back_skid_valid_reg;
  assign s_data_ready = !data_skid_valid_reg;

  // ----------------------------------------------------------------------------
  // Usable links per source
  // ----------------------------------------------------------------------------
  reg [LINKS-1:0] soon;
  reg [LINKS-1:0] free_links;
  integer i;

  always @(*) begin
    for (i = 0; i < LINKS; i = i + 1) begin
      soon[i] = tx_start_wait[i*5+:5] <= HORIZON;
    end
    free_links = link_admit & m_tx_ready & soon & ~handing;
  end

  // A control cell toward a peer whose mask is still zero may take any link,
  // because that cell is how the peer learns our planes. Only the
  // destination and ctrl fields are read, and the small build uses only the
  // low destination and plane bits.
  /* verilator lint_off UNUSEDSIGNAL */
  function [LINKS-1:0] plane_mask;
    input [NODES*MW-1:0] masks;
    input [DW-1:0] desc;
    reg [`GSF_NODE_W-1:0] dest;
    reg [MW-1:0] row;
    begin
      dest = desc[`GSF_ID_DEST];
      row  = masks[dest[NODE_IW-1:0]*MW+:MW];
      if (desc[`GSF_ID_CTRL] && (row[LINKS-1:0] == {LINKS{1'b0}})) begin
        plane_mask = {LINKS{1'b1}};
      end else begin
        plane_mask = row[LINKS-1:0];
      end
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  wire [LINKS-1:0] orphan_links = free_links & plane_mask(peer_mask, out_desc_reg);
  wire [LINKS-1:0] ctrl_links = free_links & plane_mask(peer_mask, ctrl_desc);
  wire [LINKS-1:0] back_links = free_links & plane_mask(peer_mask, back_desc);
  wire [LINKS-1:0] data_links = free_links & plane_mask(peer_mask, data_desc);

  // ----------------------------------------------------------------------------
  // Source choice
  // ----------------------------------------------------------------------------
  // The output register takes a new descriptor when it is empty or hands its
  // own over this cycle. Order: withdrawn, control, handed back, data.
  wire reg_free = !out_valid_reg || handed;
  wire take_orphan = out_valid_reg && out_orphan_reg && (orphan_links != {LINKS{1'b0}});
  wire take_ctrl = reg_free && ctrl_valid && (ctrl_links != {LINKS{1'b0}});
  wire take_back = reg_free && !take_ctrl && back_valid && (back_links != {LINKS{1'b0}});
  wire take_data = reg_free && !take_ctrl && !take_back && data_valid
      && (data_links != {LINKS{1'b0}});
  wire load = take_orphan || take_ctrl || take_back || take_data;

  reg [LINKS-1:0] choice_links;
  reg [DW-1:0] choice_desc;

  always @(*) begin
    if (take_orphan) begin
      choice_links = orphan_links;
      choice_desc  = out_desc_reg;
    end else if (take_ctrl) begin
      choice_links = ctrl_links;
      choice_desc  = ctrl_desc;
    end else if (take_back) begin
      choice_links = back_links;
      choice_desc  = back_desc;
    end else begin
      choice_links = data_links;
      choice_desc  = data_desc;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ctrl_skid_valid_reg <= 1'b0;
      back_skid_valid_reg <= 1'b0;
      data_skid_valid_reg <= 1'b0;
    end else begin
      ctrl_skid_valid_reg <= ctrl_valid && !take_ctrl;
      back_skid_valid_reg <= back_valid && !take_back;
      data_skid_valid_reg <= data_valid && !take_data;
    end
  end

  always @(posedge clk) begin
    if (!ctrl_skid_valid_reg) begin
      ctrl_skid_desc_reg <= s_ctrl_desc;
    end
    if (!back_skid_valid_reg) begin
      back_skid_desc_reg <= s_back_desc;
    end
    if (!data_skid_valid_reg) begin
      data_skid_desc_reg <= s_data_desc;
    end
  end

  // ----------------------------------------------------------------------------
  // Soonest start, round-robin among ties
  // ----------------------------------------------------------------------------
  // Each usable link is keyed by its start wait and then by its distance
  // from the round-robin pointer, so the smallest key is the soonest link
  // and, among ties, the first at or after the pointer. The smallest key is
  // found by a tree of pairs, whose depth grows with log2 of the links.
  localparam PICK_N = 1 << LINK_IW;
  localparam KEY_W = 5 + LINK_IW;

  reg     [       LINK_IW-1:0] rr_ptr_reg;
  wire    [        PICK_N-1:0] leaf_valid;
  wire    [  PICK_N*KEY_W-1:0] leaf_key;
  reg     [        PICK_N-1:0] node_valid;
  reg     [  PICK_N*KEY_W-1:0] node_key;
  reg     [PICK_N*LINK_IW-1:0] node_idx;
  reg     [       LINK_IW-1:0] winner;
  reg                          take_right;
  integer                      width;
  integer                      cand;

  genvar leaf;
  generate
    for (leaf = 0; leaf < PICK_N; leaf = leaf + 1) begin : gen_leaf
      if (leaf < LINKS) begin : gen_used
        localparam [LINK_IW:0] LEAF_ID = leaf;
        wire [  LINK_IW:0] ahead = LEAF_ID - {1'b0, rr_ptr_reg};
        wire [LINK_IW-1:0] wrapped = ahead[LINK_IW-1:0] + LAST_LINK[LINK_IW-1:0] + 1'b1;
        wire [LINK_IW-1:0] distance = ahead[LINK_IW] ? wrapped : ahead[LINK_IW-1:0];
        assign leaf_valid[leaf] = choice_links[leaf];
        assign leaf_key[leaf*KEY_W+:KEY_W] = {tx_start_wait[leaf*5+:5], distance};
      end else begin : gen_empty
        assign leaf_valid[leaf] = 1'b0;
        assign leaf_key[leaf*KEY_W+:KEY_W] = {KEY_W{1'b1}};
      end
    end
  endgenerate

  always @(*) begin
    node_valid = leaf_valid;
    node_key   = leaf_key;
    for (cand = 0; cand < PICK_N; cand = cand + 1) begin
      node_idx[cand*LINK_IW+:LINK_IW] = cand[LINK_IW-1:0];
    end
    take_right = 1'b0;
    for (width = PICK_N / 2; width >= 1; width = width / 2) begin
      for (cand = 0; cand < width; cand = cand + 1) begin
        take_right = node_valid[2*cand+1] && (!node_valid[2*cand] ||
            (node_key[(2*cand+1)*KEY_W+:KEY_W] < node_key[2*cand*KEY_W+:KEY_W]));
        node_valid[cand] = node_valid[2*cand] || node_valid[2*cand+1];
        node_key[cand*KEY_W+:KEY_W] = take_right ? node_key[(2*cand+1)*KEY_W+:KEY_W] :
            node_key[2*cand*KEY_W+:KEY_W];
        node_idx[cand*LINK_IW+:LINK_IW] = take_right ?
            node_idx[(2*cand+1)*LINK_IW+:LINK_IW] : node_idx[2*cand*LINK_IW+:LINK_IW];
      end
    end
    winner = node_idx[0+:LINK_IW];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg  <= 1'b0;
      out_orphan_reg <= 1'b0;
      out_link_reg   <= {LINKS{1'b0}};
      rr_ptr_reg     <= {LINK_IW{1'b0}};
    end else begin
      if (load) begin
        out_valid_reg  <= 1'b1;
        out_orphan_reg <= 1'b0;
        out_link_reg   <= {{(LINKS - 1) {1'b0}}, 1'b1} << winner;
        rr_ptr_reg     <= (winner == LAST_LINK[LINK_IW-1:0]) ? {LINK_IW{1'b0}} : winner + 1'b1;
      end else if (handed) begin
        out_valid_reg <= 1'b0;
      end else if (withdraw) begin
        out_orphan_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (load) begin
      out_desc_reg <= choice_desc;
    end
  end

  // ----------------------------------------------------------------------------
  // Reachability
  // ----------------------------------------------------------------------------
  reg [NODES-1:0] unreachable_reg;
  reg [NODES-1:0] unreachable;
  integer n;

  always @(*) begin
    for (n = 0; n < NODES; n = n + 1) begin
      unreachable[n] = !(|(peer_mask[n*MW+:LINKS] & link_admit));
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      unreachable_reg <= {NODES{1'b0}};
    end else begin
      unreachable_reg <= unreachable;
    end
  end

  assign dest_unreachable = unreachable_reg;

endmodule
