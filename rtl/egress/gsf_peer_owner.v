// ============================================================================
// gsf_peer_owner.v
// Owner side of resync: epochs, freeze and drain
// ============================================================================
`include "gsf_defs.vh"

module gsf_peer_owner #(
    parameter NODES  = 16,
    parameter PEER_W = 4
) (
    input wire clk,
    input wire rst_n,

    input wire [NODES-1:0] cfg_peer_present,
    input wire [     15:0] cfg_loss_timeout,
    input wire             tick,
    input wire [NODES-1:0] owner_start,

    // Header of the received cell being handled
    input  wire                    header_take,
    input  wire [             2:0] item_opcode,
    input  wire [      PEER_W-1:0] src,
    input  wire [`GSF_EPOCH_W-1:0] item_fwd,
    input  wire                    item_held,
    input  wire [`GSF_EPOCH_W-1:0] item_held_epoch,
    output wire                    fwd_ok,
    output wire                    src_idle,
    output wire                    src_freezing,
    output wire                    src_reset,

    // A request or return with a wrong epoch
    input wire wrong_forward,

    // FREEZE toward the egress scheduler
    output wire                    start_go,
    output wire                    freeze_any,
    output reg  [      PEER_W-1:0] freeze_peer,
    output wire [`GSF_EPOCH_W-1:0] freeze_epoch,
    input  wire                    freeze_sent,

    // DONE sequence
    input  wire                    done_pick_take,
    input  wire [      PEER_W-1:0] done_pick,
    input  wire [      PEER_W-1:0] done_peer,
    input  wire                    done_finish,
    input  wire                    done_resend,
    input  wire                    done_abort,
    input  wire                    done_busy,
    output wire [`GSF_EPOCH_W-1:0] done_epoch,
    output wire                    done_no_state,
    output wire [       NODES-1:0] check_due,
    output wire [       NODES-1:0] redone_due,

    // Cells toward one peer
    input  wire                    tx_start,
    input  wire [      PEER_W-1:0] tx_peer,
    input  wire [             2:0] tx_opcode,
    output wire [`GSF_EPOCH_W-1:0] tx_own_epoch,

    output wire [NODES-1:0] freeze_cell_due,
    output wire [NODES-1:0] done_cell_due,
    output wire [NODES-1:0] busy,
    output wire [NODES-1:0] drop_source
);

  localparam EW = `GSF_EPOCH_W;

  localparam [1:0] RS_IDLE = 2'd0;
  localparam [1:0] RS_FREEZE = 2'd1;
  localparam [1:0] RS_DRAIN = 2'd2;
  localparam [1:0] RS_CHECK = 2'd3;

  // A drain has lasted at least LOSS_TIMEOUT once two loss periods have
  // started since the state cell was taken
  localparam [1:0] DRAIN_PERIODS = 2'd2;

  function automatic [EW-1:0] next_epoch;
    input [EW-1:0] epoch;
    begin
      next_epoch = (epoch == {EW{1'b1}}) ? {{(EW - 1) {1'b0}}, 1'b1} : epoch + 1'b1;
    end
  endfunction

  // ----------------------------------------------------------------------------
  // Per-peer state
  // ----------------------------------------------------------------------------
  reg     [    EW-1:0] own_epoch_reg                                      [0:NODES-1];
  reg     [       1:0] owner_state_reg                                    [0:NODES-1];
  reg     [       1:0] drain_periods_reg                                  [0:NODES-1];
  reg     [ NODES-1:0] reset_mark_reg;
  reg     [ NODES-1:0] no_state_reg;
  reg     [ NODES-1:0] start_due_reg;
  reg     [ NODES-1:0] freeze_ece_due_reg;
  reg     [ NODES-1:0] freeze_cell_due_reg;
  reg     [ NODES-1:0] done_cell_due_reg;
  reg     [ NODES-1:0] redone_due_reg;
  reg     [ NODES-1:0] idle_vec;
  reg     [PEER_W-1:0] start_peer;
  reg     [      15:0] loss_timer_reg;
  integer              p_pick;
  integer              p_seq;

  wire                 loss_period = (loss_timer_reg >= cfg_loss_timeout);

  always @(posedge clk) begin
    if (!rst_n) begin
      loss_timer_reg <= 16'd0;
    end else if (loss_period) begin
      loss_timer_reg <= 16'd0;
    end else begin
      loss_timer_reg <= loss_timer_reg + 16'd1;
    end
  end

  always @(*) begin
    for (p_pick = 0; p_pick < NODES; p_pick = p_pick + 1) begin
      idle_vec[p_pick] = (owner_state_reg[p_pick] == RS_IDLE);
    end
  end

  // ----------------------------------------------------------------------------
  // Header checks
  // ----------------------------------------------------------------------------
  wire [EW-1:0] src_epoch = own_epoch_reg[src];

  assign fwd_ok       = (item_fwd == src_epoch) && (src_epoch != {EW{1'b0}});
  assign src_idle     = idle_vec[src];
  assign src_freezing = (owner_state_reg[src] == RS_FREEZE);
  assign src_reset    = reset_mark_reg[src];

  // A STATE cell after the DONE cell, echoing the running epoch or epoch 0,
  // means the DONE cell was lost
  wire redone_ok = src_idle && (src_epoch != {EW{1'b0}})
                    && ((item_fwd == src_epoch) || (item_fwd == {EW{1'b0}}));

  wire state_header = header_take && (item_opcode == `GSF_OP_STATE);
  wire state_first = state_header && src_freezing && (item_fwd == src_epoch);

  // ----------------------------------------------------------------------------
  // Start and FREEZE picks, lowest peer first
  // ----------------------------------------------------------------------------
  // A start waits while a DONE of the relation is being resent or its cell
  // has not started, so that cell leaves under its own epoch ahead of the
  // FREEZE. No repair is taken for a relation with a start waiting.
  wire [NODES-1:0] done_onehot = {{(NODES - 1) {1'b0}}, 1'b1} << done_peer;
  wire [NODES-1:0] done_owed = redone_due_reg | done_cell_due_reg
                             | (done_onehot & {NODES{done_busy}});
  wire [NODES-1:0] start_ready = start_due_reg & ~done_owed;

  always @(*) begin
    start_peer  = {PEER_W{1'b0}};
    freeze_peer = {PEER_W{1'b0}};
    for (p_pick = NODES - 1; p_pick >= 0; p_pick = p_pick - 1) begin
      if (start_ready[p_pick]) begin
        start_peer = p_pick[PEER_W-1:0];
      end
      if (freeze_ece_due_reg[p_pick]) begin
        freeze_peer = p_pick[PEER_W-1:0];
      end
    end
  end

  assign start_go     = (start_ready != {NODES{1'b0}});
  assign freeze_any   = (freeze_ece_due_reg != {NODES{1'b0}});
  assign freeze_epoch = own_epoch_reg[freeze_peer];

  // ----------------------------------------------------------------------------
  // State update
  // ----------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      for (p_seq = 0; p_seq < NODES; p_seq = p_seq + 1) begin
        own_epoch_reg[p_seq]     <= {EW{1'b0}};
        owner_state_reg[p_seq]   <= RS_IDLE;
        drain_periods_reg[p_seq] <= 2'd0;
      end
      reset_mark_reg      <= {NODES{1'b1}};
      no_state_reg        <= {NODES{1'b0}};
      start_due_reg       <= {NODES{1'b0}};
      freeze_ece_due_reg  <= {NODES{1'b0}};
      freeze_cell_due_reg <= {NODES{1'b0}};
      done_cell_due_reg   <= {NODES{1'b0}};
      redone_due_reg      <= {NODES{1'b0}};
    end else begin
      // Triggers reach only an idle relation of a present peer
      start_due_reg <= (start_due_reg | owner_start) & idle_vec & cfg_peer_present;
      if (wrong_forward && src_idle) begin
        start_due_reg[src] <= 1'b1;
      end

      // Start, one peer per cycle. A reset owner freezes with epoch 0.
      if (start_go) begin
        start_due_reg[start_peer] <= 1'b0;
        own_epoch_reg[start_peer] <= reset_mark_reg[start_peer] ? {EW{1'b0}} : next_epoch(
            own_epoch_reg[start_peer]
        );
        owner_state_reg[start_peer] <= RS_FREEZE;
        no_state_reg[start_peer] <= 1'b0;
        freeze_cell_due_reg[start_peer] <= 1'b1;
        freeze_ece_due_reg[start_peer] <= 1'b1;
        redone_due_reg[start_peer] <= 1'b0;
      end
      if (freeze_sent) begin
        freeze_ece_due_reg[freeze_peer] <= 1'b0;
      end

      // Timer periods
      for (p_seq = 0; p_seq < NODES; p_seq = p_seq + 1) begin
        if (tick && (owner_state_reg[p_seq] == RS_FREEZE)) begin
          freeze_cell_due_reg[p_seq] <= 1'b1;
        end
        if (owner_state_reg[p_seq] == RS_DRAIN) begin
          if (loss_period && (drain_periods_reg[p_seq] != DRAIN_PERIODS)) begin
            drain_periods_reg[p_seq] <= drain_periods_reg[p_seq] + 2'd1;
          end
          if (tick && (drain_periods_reg[p_seq] == DRAIN_PERIODS)) begin
            owner_state_reg[p_seq] <= RS_CHECK;
          end
        end
      end

      // STATE cell for the freeze epoch. After a FREEZE with epoch 0 it
      // names the epoch to freeze with, else the drain starts.
      if (state_first) begin
        if (src_epoch == {EW{1'b0}}) begin
          own_epoch_reg[src]       <= item_held ? next_epoch(item_held_epoch) : 8'd1;
          freeze_cell_due_reg[src] <= 1'b1;
        end else begin
          owner_state_reg[src]   <= RS_DRAIN;
          drain_periods_reg[src] <= 2'd0;
          no_state_reg[src]      <= !item_held;
        end
      end
      if (state_header && redone_ok && !start_due_reg[src]) begin
        redone_due_reg[src] <= 1'b1;
      end

      // DONE sequence
      if (done_pick_take) begin
        redone_due_reg[done_pick] <= 1'b0;
      end
      if (done_abort) begin
        owner_state_reg[done_peer] <= RS_DRAIN;
      end
      if (done_finish) begin
        owner_state_reg[done_peer]   <= RS_IDLE;
        done_cell_due_reg[done_peer] <= 1'b1;
        if (!done_resend) begin
          reset_mark_reg[done_peer] <= 1'b0;
        end
      end

      // Cells started toward a peer
      if (tx_start && (tx_opcode == `GSF_OP_FREEZE)) begin
        freeze_cell_due_reg[tx_peer] <= 1'b0;
      end
      if (tx_start && (tx_opcode == `GSF_OP_DONE)) begin
        done_cell_due_reg[tx_peer] <= 1'b0;
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Outputs
  // ----------------------------------------------------------------------------
  genvar g;

  generate
    for (g = 0; g < NODES; g = g + 1) begin : gen_status
      assign check_due[g] = (owner_state_reg[g] == RS_CHECK);
    end
  endgenerate

  assign done_epoch      = own_epoch_reg[done_peer];
  assign done_no_state   = no_state_reg[done_peer];
  assign redone_due      = redone_due_reg;
  assign tx_own_epoch    = own_epoch_reg[tx_peer];
  assign freeze_cell_due = freeze_cell_due_reg;
  assign done_cell_due   = done_cell_due_reg;
  assign busy            = ~idle_vec;
  assign drop_source     = reset_mark_reg;

endmodule
