// ============================================================================
// gsf_peer_done_seen.v
// DONE sequence outputs as the peer controller reads them
// ============================================================================
`include "gsf_defs.vh"

// Each output is held at zero while the qualifier that gsf_peer_ctl reads it
// with is low, so an equivalence check of this wrapper covers exactly what
// the rest of the design can observe.
module gsf_peer_done_seen #(
    parameter NODES    = 4,
    parameter CLASSES  = 2,
    parameter PEER_W   = 2,
    parameter CLASS_IW = 1
) (
    input wire clk,
    input wire rst_n,

    input  wire [       NODES-1:0] check_due,
    input  wire [       NODES-1:0] redone_due,
    input  wire [`GSF_EPOCH_W-1:0] done_epoch,
    input  wire                    done_no_state,
    input  wire                    arm_idle,
    input  wire                    done_answer,
    input  wire [ `GSF_FSEQ_W-1:0] answer_seq,
    input  wire                    answer_reached,
    input  wire                    answer_discard,
    input  wire                    ece_free,
    input  wire                    item_to_ece,
    input  wire                    freeze_any,
    input  wire [      PEER_W-1:0] freeze_peer,
    input  wire [`GSF_EPOCH_W-1:0] freeze_epoch,
    input  wire                    drop_ready,
    input  wire                    done_entry_take,
    output wire [           127:0] seen
);

  localparam SEEN_W = 1 + 2 * PEER_W + 6 + 2 * (PEER_W + CLASS_IW) + `GSF_CENT_W + 4 + 32;

  // The harness starts every run in reset, which the proof cannot assume
  // from the ports alone. The initial value is read by the formal tools only.
  reg started_reg = 1'b0;

  always @(posedge clk) begin
    started_reg <= 1'b1;
  end

  wire                       rst_seen_n = rst_n && started_reg;


  wire                       done_pick_take;
  wire [         PEER_W-1:0] done_pick;
  wire [         PEER_W-1:0] done_peer;
  wire                       done_finish;
  wire                       done_resend;
  wire                       done_abort;
  wire                       done_busy;
  wire                       done_checking;
  wire                       done_query;
  wire [PEER_W+CLASS_IW-1:0] done_query_flow;
  wire                       internal_ece;
  wire [    `GSF_CENT_W-1:0] internal_ece_entry;
  wire                       freeze_ece_sent;
  wire                       drop_valid;
  wire [PEER_W+CLASS_IW-1:0] drop_flow;
  wire                       sel_done;
  wire [               31:0] done_word;

  gsf_peer_done #(
      .NODES   (NODES),
      .CLASSES (CLASSES),
      .PEER_W  (PEER_W),
      .CLASS_IW(CLASS_IW)
  ) u_done (
      .clk               (clk),
      .rst_n             (rst_seen_n),
      .check_due         (check_due),
      .redone_due        (redone_due),
      .done_pick_take    (done_pick_take),
      .done_pick         (done_pick),
      .done_epoch        (done_epoch),
      .done_no_state     (done_no_state),
      .done_peer         (done_peer),
      .done_finish       (done_finish),
      .done_resend       (done_resend),
      .done_abort        (done_abort),
      .done_busy         (done_busy),
      .arm_idle          (arm_idle),
      .done_checking     (done_checking),
      .done_query        (done_query),
      .done_query_flow   (done_query_flow),
      .done_answer       (done_answer),
      .answer_seq        (answer_seq),
      .answer_reached    (answer_reached),
      .answer_discard    (answer_discard),
      .ece_free          (ece_free),
      .item_to_ece       (item_to_ece),
      .freeze_any        (freeze_any),
      .freeze_peer       (freeze_peer),
      .freeze_epoch      (freeze_epoch),
      .internal_ece      (internal_ece),
      .internal_ece_entry(internal_ece_entry),
      .freeze_ece_sent   (freeze_ece_sent),
      .drop_valid        (drop_valid),
      .drop_ready        (drop_ready),
      .drop_flow         (drop_flow),
      .sel_done          (sel_done),
      .done_entry_take   (done_entry_take),
      .done_word         (done_word)
  );

  // All outputs in one port, so the check has no cut point inside
  wire [SEEN_W-1:0] seen_fields = {
    done_pick_take,
    done_pick_take ? done_pick : {PEER_W{1'b0}},
    done_busy ? done_peer : {PEER_W{1'b0}},
    done_finish,
    done_finish && done_resend,
    done_abort,
    done_busy,
    done_checking,
    done_query,
    done_query ? done_query_flow : {(PEER_W + CLASS_IW) {1'b0}},
    internal_ece,
    internal_ece ? internal_ece_entry : {`GSF_CENT_W{1'b0}},
    freeze_ece_sent,
    drop_valid,
    drop_valid ? drop_flow : {(PEER_W + CLASS_IW) {1'b0}},
    sel_done,
    sel_done ? done_word : 32'd0
  };

  // The first cycle shows the state before reset, so it is not compared
  assign seen = started_reg ? {{(128 - SEEN_W) {1'b0}}, seen_fields} : 128'd0;

endmodule
