// ============================================================================
// gsf_peer_done.v
// Drain check and DONE sequence, one peer at a time
// ============================================================================
`include "gsf_defs.vh"

// Every class of the peer is checked at the resequencer first. When one has
// not reached its mark or still holds a cell or a timer, the drain goes on
// for another timer period. Otherwise each class gets its DONE entry to the
// egress scheduler, the discard of its open packet where due, and its done
// entry toward the peer. A resend after a lost DONE cell repeats only the
// done entries.
module gsf_peer_done #(
    parameter NODES    = 16,
    parameter CLASSES  = 4,
    parameter PEER_W   = 4,
    parameter CLASS_IW = 2
) (
    input wire clk,
    input wire rst_n,

    // Peers due
    input  wire [ NODES-1:0] check_due,
    input  wire [ NODES-1:0] redone_due,
    output wire              done_pick_take,
    output reg  [PEER_W-1:0] done_pick,

    // Relation of the peer being handled
    input  wire [`GSF_EPOCH_W-1:0] done_epoch,
    input  wire                    done_no_state,
    output wire [      PEER_W-1:0] done_peer,
    output wire                    done_finish,
    output wire                    done_resend,
    output wire                    done_abort,
    output wire                    done_busy,

    // Check jobs
    input  wire                       arm_idle,
    output wire                       done_checking,
    output reg                        done_query,
    output reg  [PEER_W+CLASS_IW-1:0] done_query_flow,
    input  wire                       done_answer,
    input  wire [    `GSF_FSEQ_W-1:0] answer_seq,
    input  wire                       answer_reached,
    input  wire                       answer_discard,

    // Entries to the egress scheduler, DONE and the owner's FREEZE
    input  wire                    ece_free,
    input  wire                    item_to_ece,
    input  wire                    freeze_any,
    input  wire [      PEER_W-1:0] freeze_peer,
    input  wire [`GSF_EPOCH_W-1:0] freeze_epoch,
    output reg                     internal_ece,
    output reg  [ `GSF_CENT_W-1:0] internal_ece_entry,
    output wire                    freeze_ece_sent,

    // Discard of an open packet at reassembly
    output wire                       drop_valid,
    input  wire                       drop_ready,
    output wire [PEER_W+CLASS_IW-1:0] drop_flow,

    // Done entry toward the peer
    output wire        sel_done,
    input  wire        done_entry_take,
    output wire [31:0] done_word
);

  localparam CENT_W = `GSF_CENT_W;
  localparam integer LAST_CLASS = CLASSES - 1;

  localparam [2:0] DS_IDLE = 3'd0;
  localparam [2:0] DS_QUERY = 3'd1;
  localparam [2:0] DS_ECE = 3'd2;
  localparam [2:0] DS_DROP = 3'd3;
  localparam [2:0] DS_ENTRY = 3'd4;

  function automatic [CENT_W-1:0] make_ce;
    input [2:0] kind;
    input [`GSF_EPOCH_W-1:0] epoch;
    input [`GSF_FSEQ_W-1:0] seq;
    input [`GSF_CLASS_W-1:0] class_id;
    input [`GSF_NODE_W-1:0] peer;
    begin
      make_ce = {kind, epoch, seq, {`GSF_COUNT_W{1'b0}}, class_id, peer};
    end
  endfunction

  reg [2:0] done_state_reg;
  reg [PEER_W-1:0] done_peer_reg;
  reg [CLASS_IW-1:0] done_class_reg;
  reg done_idle_reg;
  reg done_resend_reg;
  reg [`GSF_FSEQ_W-1:0] done_seq_reg[0:CLASSES-1];
  reg [CLASSES-1:0] discard_reg;
  integer p_pick;

  wire [NODES-1:0] due = check_due | redone_due;
  wire done_last = (done_class_reg == LAST_CLASS[CLASS_IW-1:0]);
  wire [`GSF_FSEQ_W-1:0] done_seq = done_seq_reg[done_class_reg];
  wire [`GSF_NODE_W-1:0] peer_field = {{(`GSF_NODE_W - PEER_W) {1'b0}}, done_peer_reg};
  wire [`GSF_CLASS_W-1:0] class_field = {{(`GSF_CLASS_W - CLASS_IW) {1'b0}}, done_class_reg};
  wire class_drop = done_no_state || discard_reg[done_class_reg];
  reg drop_reg;

  // ----------------------------------------------------------------------------
  // Peer choice, lowest first
  // ----------------------------------------------------------------------------
  always @(*) begin
    done_pick = {PEER_W{1'b0}};
    for (p_pick = NODES - 1; p_pick >= 0; p_pick = p_pick - 1) begin
      if (due[p_pick]) begin
        done_pick = p_pick[PEER_W-1:0];
      end
    end
  end

  assign done_pick_take = (done_state_reg == DS_IDLE) && (due != {NODES{1'b0}});

  // ----------------------------------------------------------------------------
  // Check jobs and entries to the egress scheduler
  // ----------------------------------------------------------------------------
  wire done_all_reached = done_idle_reg && answer_reached;

  always @(*) begin
    done_query         = (done_state_reg == DS_QUERY) && arm_idle;
    done_query_flow    = {done_peer_reg, done_class_reg};
    internal_ece       = 1'b0;
    internal_ece_entry = {CENT_W{1'b0}};
    if ((done_state_reg == DS_ECE) && ece_free) begin
      internal_ece       = 1'b1;
      internal_ece_entry = make_ce(`GSF_ET_DONE, done_epoch, done_seq, class_field, peer_field);
    end else if ((done_state_reg != DS_ECE) && freeze_any && ece_free && !item_to_ece) begin
      internal_ece = 1'b1;
      internal_ece_entry = make_ce(
        `GSF_ET_FREEZE,
        freeze_epoch,
        {`GSF_FSEQ_W{1'b0}},
        {`GSF_CLASS_W{1'b0}},
        {
          {(`GSF_NODE_W - PEER_W) {1'b0}}, freeze_peer
        }
      );
    end
  end

  assign freeze_ece_sent = internal_ece && (done_state_reg != DS_ECE);

  // ----------------------------------------------------------------------------
  // Sequence
  // ----------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      done_state_reg  <= DS_IDLE;
      done_peer_reg   <= {PEER_W{1'b0}};
      done_class_reg  <= {CLASS_IW{1'b0}};
      done_idle_reg   <= 1'b0;
      done_resend_reg <= 1'b0;
    end else begin
      case (done_state_reg)
        DS_IDLE: begin
          if (done_pick_take) begin
            done_state_reg  <= DS_QUERY;
            done_peer_reg   <= done_pick;
            done_class_reg  <= {CLASS_IW{1'b0}};
            done_idle_reg   <= 1'b1;
            done_resend_reg <= !check_due[done_pick];
          end
        end
        DS_QUERY: begin
          if (done_answer) begin
            done_idle_reg  <= done_all_reached;
            done_class_reg <= done_class_reg + 1'b1;
            if (done_last) begin
              done_class_reg <= {CLASS_IW{1'b0}};
              if (done_resend_reg) begin
                done_state_reg <= DS_ENTRY;
              end else begin
                done_state_reg <= done_all_reached ? DS_ECE : DS_IDLE;
              end
            end
          end
        end
        DS_ECE: begin
          if (internal_ece) begin
            done_state_reg <= DS_DROP;
          end
        end
        DS_DROP: begin
          if (!drop_reg || drop_ready) begin
            done_state_reg <= DS_ENTRY;
          end
        end
        DS_ENTRY: begin
          if (done_entry_take) begin
            if (done_last) begin
              done_state_reg <= DS_IDLE;
            end else begin
              done_state_reg <= done_resend_reg ? DS_ENTRY : DS_ECE;
              done_class_reg <= done_class_reg + 1'b1;
            end
          end
        end
        default: done_state_reg <= DS_IDLE;
      endcase
    end
  end

  // The drop decision is registered a cycle ahead, because done_no_state
  // is selected by the peer from a wide vector and drop_valid must leave
  // from a flop. DS_DROP is entered a cycle after DS_ECE at the earliest.
  always @(posedge clk) begin
    if (!rst_n) begin
      drop_reg <= 1'b0;
    end else begin
      drop_reg <= class_drop;
    end
  end

  always @(posedge clk) begin
    if ((done_state_reg == DS_QUERY) && done_answer) begin
      done_seq_reg[done_class_reg] <= answer_seq;
      discard_reg[done_class_reg]  <= answer_discard;
    end
  end

  // ----------------------------------------------------------------------------
  // Outputs
  // ----------------------------------------------------------------------------
  assign done_peer = done_peer_reg;
  assign done_finish = (done_state_reg == DS_ENTRY) && done_entry_take && done_last;
  assign done_resend = done_resend_reg;
  assign done_abort  = (done_state_reg == DS_QUERY) && done_answer && done_last
                     && !done_all_reached && !done_resend_reg;
  assign done_busy = (done_state_reg != DS_IDLE);
  assign done_checking = (done_state_reg == DS_QUERY);

  assign drop_valid = (done_state_reg == DS_DROP) && drop_reg;
  assign drop_flow = {done_peer_reg, done_class_reg};

  assign sel_done = (done_state_reg == DS_ENTRY);
  assign done_word = {`GSF_ET_DONE, class_field, {`GSF_COUNT_W{1'b0}}, done_seq};

endmodule
