// ============================================================================
// gsf_peer_route.v
// Epoch filter and routing of received items
// ============================================================================
`include "gsf_defs.vh"

// Grants and DONE records go to the ingress credit table, requests, returns
// and STATE records to the egress scheduler. A credit entry whose relation
// has a wrong epoch, or is in a resync, is dropped as stale. A header item
// is taken at once unless it is a new FREEZE, which is handed to the credit
// table. STATE records count only in the first state cell of a resync, and
// each one starts a mark job.
module gsf_peer_route (
    input  wire                    item_header,
    input  wire [             2:0] item_opcode,
    input  wire [ `GSF_NODE_W-1:0] item_src,
    input  wire [            31:0] item_word,
    input  wire [`GSF_EPOCH_W-1:0] fwd_epoch,
    input  wire [`GSF_EPOCH_W-1:0] rev_epoch,
    input  wire                    cell_fwd_ok,
    input  wire                    cell_rev_ok,
    input  wire                    cell_done_ok,
    input  wire                    cell_state_ok,
    input  wire                    cell_held,
    input  wire                    freeze_new,
    input  wire                    class_ok,
    input  wire                    frozen,
    input  wire                    owner_idle,
    input  wire                    ice_free,
    input  wire                    ece_free,
    input  wire                    arm_free,
    output reg                     ready,
    output reg                     to_ice,
    output reg                     to_ece,
    output reg                     stale,
    output reg                     arm,
    output reg  [             1:0] arm_kind,
    output reg  [ `GSF_CENT_W-1:0] entry
);

  localparam [1:0] JOB_REQUEST = 2'd0;
  localparam [1:0] JOB_STATE = 2'd1;
  localparam UNUSED_W = `GSF_ENT_UNUSED_W;

  wire [             2:0] item_type = item_word[`GSF_ENT_TYPE];
  wire [`GSF_CLASS_W-1:0] item_class = item_word[`GSF_ENT_CLASS];
  wire [`GSF_COUNT_W-1:0] item_count = item_word[`GSF_ENT_COUNT];
  wire [ `GSF_FSEQ_W-1:0] item_seq = item_word[`GSF_ENT_SEQ];
  wire [`GSF_EPOCH_W-1:0] header_rev = item_word[`GSF_CC_EPOCH_REV];
  wire [    UNUSED_W-1:0] state_unused = item_word[`GSF_ENT_UNUSED];

  always @(*) begin
    ready    = 1'b0;
    to_ice   = 1'b0;
    to_ece   = 1'b0;
    stale    = 1'b0;
    arm      = 1'b0;
    arm_kind = JOB_REQUEST;
    entry    = {item_type, rev_epoch, item_seq, item_count, item_class, item_src};
    if (item_header) begin
      if ((item_opcode == `GSF_OP_FREEZE) && freeze_new) begin
        entry = {
          `GSF_ET_FREEZE,
          header_rev,
          {(`GSF_FSEQ_W - `GSF_CE_STAMP_W) {1'b0}},
          `GSF_EPOCH_STAMP(header_rev),
          {`GSF_COUNT_W{1'b0}},
          {`GSF_CLASS_W{1'b0}},
          item_src
        };
        to_ice = 1'b1;
        ready = ice_free;
      end else begin
        ready = 1'b1;
      end
    end else begin
      case (item_type)
        `GSF_ET_GRANT: begin
          if (cell_rev_ok && !frozen && class_ok) begin
            to_ice = 1'b1;
            ready  = ice_free;
          end else begin
            stale = 1'b1;
            ready = 1'b1;
          end
        end
        `GSF_ET_REQUEST, `GSF_ET_RETURN: begin
          entry = {item_type, fwd_epoch, item_seq, item_count, item_class, item_src};
          if (cell_fwd_ok && owner_idle && class_ok) begin
            to_ece = 1'b1;
            arm    = (item_type == `GSF_ET_REQUEST);
            ready  = ece_free && (!arm || arm_free);
          end else begin
            stale = 1'b1;
            ready = 1'b1;
          end
        end
        // The scheduler takes the held flag and the demand not yet used
        `GSF_ET_STATE: begin
          entry = {
            `GSF_ET_STATE,
            fwd_epoch,
            item_seq,
            cell_held,
            {(`GSF_COUNT_W - 1 - UNUSED_W) {1'b0}},
            state_unused,
            item_class,
            item_src
          };
          arm_kind = JOB_STATE;
          if (cell_state_ok && class_ok) begin
            to_ece = 1'b1;
            arm    = 1'b1;
            ready  = ece_free && arm_free;
          end else begin
            ready = 1'b1;
          end
        end
        `GSF_ET_DONE: begin
          entry = {`GSF_ET_DONE, rev_epoch, item_seq, {`GSF_COUNT_W{1'b0}}, item_class, item_src};
          if (cell_done_ok && class_ok) begin
            to_ice = 1'b1;
            ready  = ice_free;
          end else begin
            stale = 1'b1;
            ready = 1'b1;
          end
        end
        default: begin
          ready = 1'b1;
        end
      endcase
    end
  end

endmodule
