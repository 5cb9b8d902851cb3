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
    output wire                         m_free_valid,
    input  wire                         m_free_ready,
    output wire [      `GSF_SLOT_W-1:0] m_free_slot,
    output wire                         m_free_ctrl,
    input  wire [          LINKS*5-1:0] tx_start_wait,
    output wire [            NODES-1:0] dest_unreachable,
    output wire                         ctrl_held,
    output wire                         ctrl_discard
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
  // and placed again, because that link may never take it. A descriptor
  // held with no link chosen is discarded, and its slot goes back to the
  // free FIFO or the control pool.
  reg              out_valid_reg;
  reg              out_orphan_reg;
  reg              out_fresh_reg;
  reg  [LINKS-1:0] out_link_reg;
  reg  [   DW-1:0] out_desc_reg;

  wire [LINKS-1:0] handing = out_link_reg & {LINKS{out_valid_reg && !out_orphan_reg}};
  wire             handed = |(handing & m_tx_ready);
  wire             withdraw = |(handing & ~link_admit) && !handed;
  wire             discard = out_valid_reg && !out_orphan_reg && (out_link_reg == {LINKS{1'b0}});
  wire             freed = discard && m_free_ready;

  assign m_tx_valid   = handing;
  assign m_tx_desc    = out_desc_reg;
  assign m_free_valid = discard;
  assign m_free_slot  = out_desc_reg[`GSF_ID_SLOT];
  assign m_free_ctrl  = out_desc_reg[`GSF_ID_CTRL];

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

  wire [LINKS-1:0] orphan_planes = plane_mask(peer_mask, out_desc_reg);
  wire [LINKS-1:0] ctrl_planes = plane_mask(peer_mask, ctrl_desc);
  wire [LINKS-1:0] back_planes = plane_mask(peer_mask, back_desc);
  wire [LINKS-1:0] data_planes = plane_mask(peer_mask, data_desc);

  wire [LINKS-1:0] orphan_links = free_links & orphan_planes;
  wire [LINKS-1:0] ctrl_links = free_links & ctrl_planes;
  wire [LINKS-1:0] back_links = free_links & back_planes;
  wire [LINKS-1:0] data_links = free_links & data_planes;

  // A descriptor is dead when no admitted link may carry it. A control cell
  // waits instead while no link is admitted at all, so the first cells after
  // enable are not lost to training.
  function dead;
    input [LINKS-1:0] planes;
    input [LINKS-1:0] admit;
    input ctrl;
    begin
      dead = ((planes & admit) == {LINKS{1'b0}}) && (!ctrl || (admit != {LINKS{1'b0}}));
    end
  endfunction

  wire orphan_dead = dead(orphan_planes, link_admit, out_desc_reg[`GSF_ID_CTRL]);
  wire ctrl_dead = dead(ctrl_planes, link_admit, 1'b1);
  wire back_dead = dead(back_planes, link_admit, back_desc[`GSF_ID_CTRL]);
  wire data_dead = dead(data_planes, link_admit, 1'b0);

  // ----------------------------------------------------------------------------
  // Source choice
  // ----------------------------------------------------------------------------
  // The output register takes a new descriptor when it is empty or passes
  // its own on this cycle. Order: withdrawn, control, handed back, data. A
  // dead descriptor is taken with no link, so it never holds up the
  // descriptors of its source behind it.
  wire reg_free = !out_valid_reg || handed || freed;
  wire orphan_go = out_valid_reg && out_orphan_reg;
  wire take_orphan = orphan_go && (orphan_links != {LINKS{1'b0}});
  wire drop_orphan = orphan_go && !take_orphan && orphan_dead;
  wire take_ctrl = reg_free && ctrl_valid && ((ctrl_links != {LINKS{1'b0}}) || ctrl_dead);
  wire take_back = reg_free && !take_ctrl && back_valid &&
      ((back_links != {LINKS{1'b0}}) || back_dead);
  wire take_data = reg_free && !take_ctrl && !take_back && data_valid &&
      ((data_links != {LINKS{1'b0}}) || data_dead);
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
  // A link is ahead of another when it starts sooner, or as soon and comes
  // first at or after the round-robin pointer. The order of every pair is
  // formed from flops alone, so the usable links pass through two gates to
  // the choice instead of a tree of compares.
  reg     [    LINK_IW-1:0] rr_ptr_reg;
  reg     [LINKS*LINKS-1:0] ahead;
  reg     [      LINKS-1:0] winner;
  reg     [    LINK_IW-1:0] winner_index;
  integer                   row;
  integer                   col;
  integer                   link;
  integer                   other;
  integer                   index;

  always @(*) begin
    ahead = {(LINKS * LINKS) {1'b0}};
    for (row = 0; row < LINKS; row = row + 1) begin
      for (col = 0; col < LINKS; col = col + 1) begin
        if (row < col) begin
          ahead[row*LINKS+col] = (tx_start_wait[row*5+:5] < tx_start_wait[col*5+:5])
              || ((tx_start_wait[row*5+:5] == tx_start_wait[col*5+:5])
              && !((rr_ptr_reg > row[LINK_IW-1:0]) && (rr_ptr_reg <= col[LINK_IW-1:0])));
        end else if (row > col) begin
          ahead[row*LINKS+col] = !ahead[col*LINKS+row];
        end
      end
    end
  end

  always @(*) begin
    for (link = 0; link < LINKS; link = link + 1) begin
      winner[link] = choice_links[link];
      for (other = 0; other < LINKS; other = other + 1) begin
        if (other != link) begin
          winner[link] = winner[link] && (!choice_links[other] || ahead[link*LINKS+other]);
        end
      end
    end
  end

  // The pointer is formed from the winner's index by gates and an add. A
  // select of constants here is taken by Yosys for a state machine and
  // recoded one-hot, which costs flops.
  always @(*) begin
    winner_index = {LINK_IW{1'b0}};
    for (index = 0; index < LINKS; index = index + 1) begin
      winner_index = winner_index | ({LINK_IW{winner[index]}} & index[LINK_IW-1:0]);
    end
  end

  wire [LINK_IW-1:0] rr_next = (winner_index == LAST_LINK[LINK_IW-1:0]) ? {LINK_IW{1'b0}} :
      winner_index + 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg  <= 1'b0;
      out_orphan_reg <= 1'b0;
      out_fresh_reg  <= 1'b0;
      out_link_reg   <= {LINKS{1'b0}};
      rr_ptr_reg     <= {LINK_IW{1'b0}};
    end else begin
      if (load) begin
        out_valid_reg  <= 1'b1;
        out_orphan_reg <= 1'b0;
        out_fresh_reg  <= take_ctrl || (take_orphan && out_fresh_reg);
        out_link_reg   <= winner;
        if (winner != {LINKS{1'b0}}) begin
          rr_ptr_reg <= rr_next;
        end
      end else if (handed || freed) begin
        out_valid_reg <= 1'b0;
      end else if (withdraw) begin
        out_orphan_reg <= 1'b1;
      end else if (drop_orphan) begin
        out_orphan_reg <= 1'b0;
        out_link_reg   <= {LINKS{1'b0}};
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

  // ----------------------------------------------------------------------------
  // Control cell fate
  // ----------------------------------------------------------------------------
  // A control cell from the ctrl source is held from the cycle after it is
  // taken until the cycle after it is handed to a link or freed, and a
  // discard shows for at least one cycle of that. One handed back by a link
  // is not fresh, as it was counted when it was first handed on.
  assign ctrl_held    = ctrl_skid_valid_reg || (out_valid_reg && out_fresh_reg);
  assign ctrl_discard = discard && out_fresh_reg;

endmodule
