// ============================================================================
// gsf_egr_sched_fv.sv
// Egress credit accounting proof harness
// ============================================================================
`include "gsf_defs.vh"

module gsf_egr_sched_fv #(
    parameter NODES      = 4,
    parameter CLASSES    = 2,
    parameter EBUF_CELLS = 48,
    parameter FLOW_W     = $clog2(NODES * CLASSES)
) (
    input wire clk,
    input wire rst_n,

    // Free choices of the environment
    input wire                    env_enable,
    input wire [            15:0] env_shaper_rate,
    input wire [            15:0] env_shaper_burst,
    input wire [   CLASSES*8-1:0] env_class_weight,
    input wire [            15:0] env_refresh_time,
    input wire                    env_request,
    input wire [             2:0] env_request_kind,
    input wire [      FLOW_W-1:0] env_request_flow,
    input wire [             7:0] env_request_ahead,
    input wire [`GSF_EPOCH_W-1:0] env_request_epoch,
    input wire                    env_state_held,
    input wire                    env_grant_ready,
    input wire [             1:0] env_acct,
    input wire [      FLOW_W-1:0] env_acct_flow,
    input wire                    env_leave,
    input wire [      FLOW_W-1:0] env_leave_flow,
    input wire [             1:0] env_space,
    input wire                    env_scrub
);

  // ----------------------------------------------------------------------------
  // Sizes
  // ----------------------------------------------------------------------------
  localparam FLOWS = NODES * CLASSES;
  localparam NODE_IW = $clog2(NODES);
  localparam CLASS_IW = $clog2(CLASSES);
  localparam CW = `GSF_COUNT_W;
  localparam XW = `GSF_FSEQ_W;
  localparam EPOCH_W = `GSF_EPOCH_W;
  localparam SUM_W = CW + 4;
  localparam integer DATA_CELLS = EBUF_CELLS - `GSF_CTRL_SLOTS;
  localparam [CW-1:0] DEMAND_CAP = `GSF_DEMAND_CAP;
  localparam [CW-1:0] WINDOW = `GSF_WINDOW;
  localparam [CW-1:0] CREDIT = `GSF_CREDIT_CELLS;
  localparam UNUSED_W = `GSF_ENT_UNUSED_W;
  localparam BUCKET_W = 33;

  // Accounting choices: nothing, an arrival, or a declared loss
  localparam [1:0] ACCT_NONE = 2'd0;
  localparam [1:0] ACCT_ARRIVE = 2'd1;
  localparam [1:0] ACCT_LOST = 2'd2;

  // Credit entry choices
  localparam [2:0] KIND_REQUEST = 3'd0;
  localparam [2:0] KIND_RETURN = 3'd1;
  localparam [2:0] KIND_FREEZE = 3'd2;
  localparam [2:0] KIND_STATE = 3'd3;
  localparam [2:0] KIND_DONE = 3'd4;

  // Scheduler ops seen in S2, as coded in gsf_egr_sched
  localparam [3:0] OP_RETURN = 4'd3;
  localparam [3:0] OP_RESERVE = 4'd4;
  localparam [3:0] OP_GRANT = 4'd5;
  localparam [3:0] OP_REFRESH = 4'd6;
  localparam [3:0] OP_DONE = 4'd9;

  // Grant RAM word fields, as written by gsf_esched_update
  localparam WORD_W = 6 * CW + XW + EPOCH_W + 2;
  localparam W_DEMAND = 0;
  localparam W_RESERVED = W_DEMAND + CW;
  localparam W_GRANTED = W_RESERVED + CW;
  localparam W_ACCOUNTED = W_GRANTED + CW;
  localparam W_LEFT = W_ACCOUNTED + CW;
  localparam W_POINT = W_LEFT + CW;
  localparam W_GIVEN = W_POINT + CW;
  localparam W_EPOCH = W_GIVEN + XW;
  localparam W_FROZEN = W_EPOCH + EPOCH_W;
  localparam W_NO_STATE = W_FROZEN + 1;

  // ----------------------------------------------------------------------------
  // Device under test
  // ----------------------------------------------------------------------------
  wire                   init_done;
  wire                   ce_in_valid;
  wire                   ce_in_ready;
  wire [`GSF_CENT_W-1:0] ce_in;
  wire                   ce_out_valid;
  wire [`GSF_CENT_W-1:0] ce_out;
  wire                   acct_valid;
  wire [     FLOW_W-1:0] acct_flow;
  wire                   acct_lost;
  wire                   leave_valid;
  wire [     FLOW_W-1:0] leave_flow;
  wire                   leave_ready;
  wire [            1:0] space_cells;
  wire                   mark_valid;
  wire [     FLOW_W-1:0] mark_flow;
  wire [    `GSF_FSEQ_W-1:0] mark_cells;
  wire [  `GSF_SLOT_W:0] unreserved;
  wire                   ev_reserve_wait;
  wire                   ecc_corr;
  wire                   ecc_uncorr;
  wire                   ecc_repair;

  gsf_egr_sched #(
      .NODES     (NODES),
      .CLASSES   (CLASSES),
      .EBUF_CELLS(EBUF_CELLS)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .init_done       (init_done),
      .scrub_en        (env_scrub),
      .cfg_enable      (env_enable),
      .cfg_shaper_rate (env_shaper_rate),
      .cfg_shaper_burst(env_shaper_burst),
      .cfg_class_weight(env_class_weight),
      .cfg_refresh_time(env_refresh_time),
      .ce_in_valid     (ce_in_valid),
      .ce_in_ready     (ce_in_ready),
      .ce_in           (ce_in),
      .ce_out_valid    (ce_out_valid),
      .ce_out_ready    (env_grant_ready),
      .ce_out          (ce_out),
      .acct_valid      (acct_valid),
      .acct_flow       (acct_flow),
      .acct_lost       (acct_lost),
      .leave_valid     (leave_valid),
      .leave_flow      (leave_flow),
      .leave_ready     (leave_ready),
      .space_cells     (space_cells),
      .space_lost      (1'b0),
      .mark_valid      (mark_valid),
      .mark_flow       (mark_flow),
      .mark_cells      (mark_cells),
      .unreserved      (unreserved),
      .ev_reserve_wait (ev_reserve_wait),
      .ecc_corr        (ecc_corr),
      .ecc_uncorr      (ecc_uncorr),
      .ecc_repair      (ecc_repair)
  );

  // ----------------------------------------------------------------------------
  // Harness counts
  // ----------------------------------------------------------------------------
  // Per flow, the source side: grants taken, demand sent, cells given up by
  // returns sent, and the resync state. Per flow, the egress side: cells
  // arrived, lost and left, and the returns as the scheduler applied them.
  // Occupied slots and slots that may be freed are totals.
  reg [CW-1:0] seen_granted_reg[0:FLOWS-1];
  reg [CW-1:0] sent_demand_reg[0:FLOWS-1];
  reg [CW-1:0] given_sent_reg[0:FLOWS-1];
  reg [EPOCH_W-1:0] epoch_reg[0:FLOWS-1];
  reg [FLOWS-1:0] frozen_reg;
  reg [FLOWS-1:0] state_sent_reg;
  reg [FLOWS-1:0] state_held_reg;
  reg [FLOWS-1:0] done_sent_reg;
  reg [UNUSED_W-1:0] state_unused_reg[0:FLOWS-1];
  reg [CW-1:0] arrived_reg[0:FLOWS-1];
  reg [CW-1:0] lost_reg[0:FLOWS-1];
  reg [CW-1:0] left_reg[0:FLOWS-1];
  reg [CW-1:0] left_cells_reg[0:FLOWS-1];
  reg [CW-1:0] given_applied_reg[0:FLOWS-1];
  reg [CW-1:0] point_applied_reg[0:FLOWS-1];
  reg [SUM_W-1:0] occupied_reg;
  reg [SUM_W-1:0] freeable_reg;

  // Grant RAM shadow, from the words written as the compute stage sees them
  reg [WORD_W-1:0] ram_word_reg[0:FLOWS-1];

  wire ram_write = u_dut.write_req;
  wire [FLOW_W-1:0] ram_write_flow = u_dut.write_flow;
  wire [WORD_W-1:0] write_word = u_dut.write_word;
  wire [CW-1:0] write_demand = write_word[W_DEMAND+:CW];
  wire [CW-1:0] write_reserved = write_word[W_RESERVED+:CW];
  wire [CW-1:0] write_granted = write_word[W_GRANTED+:CW];
  wire [CW-1:0] write_left = write_word[W_LEFT+:CW];

  // Shadow fields per flow
  reg [CW-1:0] ram_demand[0:FLOWS-1];
  reg [CW-1:0] ram_reserved[0:FLOWS-1];
  reg [CW-1:0] ram_granted[0:FLOWS-1];
  reg [CW-1:0] ram_accounted[0:FLOWS-1];
  reg [CW-1:0] ram_left[0:FLOWS-1];
  reg [FLOWS-1:0] ram_frozen;

  integer field_flow;
  always @(*) begin
    for (field_flow = 0; field_flow < FLOWS; field_flow = field_flow + 1) begin
      ram_demand[field_flow]    = ram_word_reg[field_flow][W_DEMAND+:CW];
      ram_reserved[field_flow]  = ram_word_reg[field_flow][W_RESERVED+:CW];
      ram_granted[field_flow]   = ram_word_reg[field_flow][W_GRANTED+:CW];
      ram_accounted[field_flow] = ram_word_reg[field_flow][W_ACCOUNTED+:CW];
      ram_left[field_flow]      = ram_word_reg[field_flow][W_LEFT+:CW];
      ram_frozen[field_flow]    = ram_word_reg[field_flow][W_FROZEN];
    end
  end

  // Modular order of section 4.3: a not older than b
  function automatic not_older;
    input [CW-1:0] a;
    input [CW-1:0] b;
    reg [CW-1:0] diff;
    begin
      diff = a - b;
      not_older = !diff[CW-1];
    end
  endfunction

  function automatic [CW-1:0] later;
    input [CW-1:0] a;
    input [CW-1:0] b;
    begin
      later = not_older(a, b) ? a : b;
    end
  endfunction

  function automatic [CW-1:0] ahead;
    input [CW-1:0] a;
    input [CW-1:0] b;
    begin
      ahead = not_older(a, b) ? (a - b) : {CW{1'b0}};
    end
  endfunction

  // Epochs run 1 to 255
  function automatic [EPOCH_W-1:0] epoch_after;
    input [EPOCH_W-1:0] epoch;
    begin
      epoch_after = (epoch == {EPOCH_W{1'b1}}) ? {{(EPOCH_W - 1) {1'b0}}, 1'b1} : epoch + 1'b1;
    end
  endfunction

  // ----------------------------------------------------------------------------
  // Environment
  // ----------------------------------------------------------------------------
  // Requests ask for at most 192 cells past the grants taken or the cells
  // used, whichever is later. A return gives up cells of the demand that
  // were not used, so it covers both an aging return of the balance and a
  // flush. Cells arrive or are declared lost only against balance, and a
  // frozen flow sends none, so its drain has ended when its window is
  // empty. Cells leave only after they were accounted, and slots are freed
  // only by cells that left.
  wire [FLOW_W-1:0] entry_flow = env_request_flow;
  wire [NODE_IW-1:0] entry_peer = entry_flow[FLOW_W-1:CLASS_IW];
  wire [CLASS_IW-1:0] entry_class = entry_flow[CLASS_IW-1:0];
  wire [CW-1:0] entry_amount = {{(CW - 8) {1'b0}}, env_request_ahead};

  wire [CW-1:0] entry_used = arrived_reg[entry_flow] + lost_reg[entry_flow] +
                             given_sent_reg[entry_flow];
  wire [CW-1:0] request_ahead = (env_request_ahead > DEMAND_CAP[7:0]) ? DEMAND_CAP : entry_amount;
  wire [CW-1:0] request_count = later(seen_granted_reg[entry_flow], entry_used) + request_ahead;
  wire [CW-1:0] return_room = ahead(sent_demand_reg[entry_flow], entry_used);
  wire [CW-1:0] return_cells = (entry_amount < return_room) ? entry_amount : return_room;
  wire [CW-1:0] return_count = entry_used + return_cells;
  wire [CW-1:0] return_given = given_sent_reg[entry_flow] + return_cells;

  reg [NODES-1:0] peer_frozen;
  integer peer_flow;
  always @(*) begin
    peer_frozen = {NODES{1'b0}};
    for (peer_flow = 0; peer_flow < FLOWS; peer_flow = peer_flow + 1) begin
      if (frozen_reg[peer_flow]) begin
        peer_frozen[peer_flow/CLASSES] = 1'b1;
      end
    end
  end

  wire entry_frozen = frozen_reg[entry_flow];
  wire entry_drained = (left_cells_reg[entry_flow] == arrived_reg[entry_flow]);
  wire entry_done_ok = entry_frozen && state_sent_reg[entry_flow] && !done_sent_reg[entry_flow] &&
                       entry_drained;
  wire [EPOCH_W-1:0] done_epoch = epoch_after(epoch_reg[entry_flow]);
  wire [CW-1:0] state_count = {
    env_state_held, {(CW - 1 - UNUSED_W) {1'b0}}, 1'b0, env_request_ahead
  };

  // The proof from reset keeps to requests, as its depth reaches no grant
`ifdef FV_REQUESTS
  wire [2:0] entry_kind = KIND_REQUEST;
`else
  wire [2:0] entry_kind = env_request_kind;
`endif

  reg [2:0] entry_type;
  reg entry_ok;
  reg [CW-1:0] entry_count;
  reg [XW-1:0] entry_seq;
  reg [EPOCH_W-1:0] entry_epoch;

  always @(*) begin
    entry_type  = `GSF_ET_REQUEST;
    entry_ok    = !entry_frozen;
    entry_count = request_count;
    entry_seq   = {XW{1'b0}};
    entry_epoch = env_request_epoch;
    case (entry_kind)
      KIND_RETURN: begin
        entry_type  = `GSF_ET_RETURN;
        entry_count = return_count;
        entry_seq   = return_given[XW-1:0];
      end
      KIND_FREEZE: begin
        entry_type  = `GSF_ET_FREEZE;
        entry_ok    = !peer_frozen[entry_peer];
        entry_count = {CW{1'b0}};
      end
      KIND_STATE: begin
        entry_type  = `GSF_ET_STATE;
        entry_ok    = entry_frozen && !done_sent_reg[entry_flow];
        entry_count = state_count;
      end
      KIND_DONE: begin
        entry_type  = `GSF_ET_DONE;
        entry_ok    = entry_done_ok;
        entry_count = {CW{1'b0}};
        entry_epoch = done_epoch;
      end
      default: begin
      end
    endcase
  end

  assign ce_in_valid = env_request && entry_ok && init_done;
  assign ce_in = {
    entry_type,
    entry_epoch,
    entry_seq,
    entry_count,
    {{(`GSF_CLASS_W - CLASS_IW) {1'b0}}, entry_class},
    {{(`GSF_NODE_W - NODE_IW) {1'b0}}, entry_peer}
  };
  wire entry_taken = ce_in_valid && ce_in_ready;
  wire request_taken = entry_taken && (entry_type == `GSF_ET_REQUEST);
  wire return_taken = entry_taken && (entry_type == `GSF_ET_RETURN);
  wire freeze_taken = entry_taken && (entry_type == `GSF_ET_FREEZE);
  wire state_taken = entry_taken && (entry_type == `GSF_ET_STATE);
  wire done_taken = entry_taken && (entry_type == `GSF_ET_DONE);

  wire [CW-1:0] acct_used = arrived_reg[env_acct_flow] + lost_reg[env_acct_flow] +
                            given_sent_reg[env_acct_flow];
  // A return covers the cells used when it is sent, so no cell of its flow
  // is sent in the same cycle
  wire acct_room = !frozen_reg[env_acct_flow] && !(return_taken && (entry_flow == env_acct_flow)) &&
                   (ahead(seen_granted_reg[env_acct_flow], acct_used) != {CW{1'b0}});
  wire slot_room = occupied_reg < DATA_CELLS;
  wire arrive_go = (env_acct == ACCT_ARRIVE) && acct_room && slot_room;

  // A declared loss leaves the window in the same cycle, as the
  // resequencer signals it. Both are decided a cycle ahead, while
  // leave_ready is high, and arrivals have no backpressure.
  reg leave_open_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      leave_open_reg <= 1'b1;
    end else begin
      leave_open_reg <= leave_ready;
    end
  end

  wire lost_go = (env_acct == ACCT_LOST) && acct_room && leave_open_reg;
  wire leave_go = env_leave && !lost_go && leave_open_reg &&
                  (left_cells_reg[env_leave_flow] != arrived_reg[env_leave_flow]);

  assign acct_valid = arrive_go || lost_go;
  assign acct_flow = env_acct_flow;
  assign acct_lost = lost_go;
  assign leave_valid = leave_go || lost_go;
  assign leave_flow = lost_go ? env_acct_flow : env_leave_flow;

  assign space_cells = (freeable_reg >= {{(SUM_W - 2) {1'b0}}, env_space}) ? env_space :
                       freeable_reg[1:0];

  // Grant entries leaving. A frozen source, or one that has not yet seen
  // the done entry of the grant's epoch, drops them.
  wire granted_any = ce_out_valid && env_grant_ready;
  wire [`GSF_NODE_W-1:0] out_peer = ce_out[`GSF_CE_PEER];
  wire [`GSF_CLASS_W-1:0] out_class = ce_out[`GSF_CE_CLASS];
  wire [FLOW_W-1:0] out_flow = {out_peer[NODE_IW-1:0], out_class[CLASS_IW-1:0]};
  wire [CW-1:0] out_count = ce_out[`GSF_CE_COUNT];
  wire [EPOCH_W-1:0] out_epoch = ce_out[`GSF_CE_EPOCH];
  wire granted_out = granted_any && !frozen_reg[out_flow] && (out_epoch == epoch_reg[out_flow]);

  // Ops in the compute stage: a return applied, and a done entry that opens
  // the flow's new epoch
  wire s2_valid = u_dut.s2_valid_reg;
  wire [3:0] s2_op = u_dut.s2_op_reg;
  wire [FLOW_W-1:0] s2_flow = u_dut.s2_flow_reg;
  wire [CW-1:0] s2_count = u_dut.s2_count_reg;
  wire [XW-1:0] s2_seq = u_dut.s2_seq_reg;
  wire [CW-1:0] point_old = point_applied_reg[s2_flow];
  wire [CW-1:0] given_old = given_applied_reg[s2_flow];
  wire [XW-1:0] given_step = s2_seq - given_old[XW-1:0];
  wire return_apply = s2_valid && (s2_op == OP_RETURN) && not_older(s2_count, point_old) &&
                      (s2_count != point_old);
  wire done_apply = s2_valid && (s2_op == OP_DONE);
  wire refresh_out = s2_valid && (s2_op == OP_REFRESH) && u_dut.grant_out;

  // ----------------------------------------------------------------------------
  // Harness update
  // ----------------------------------------------------------------------------
  integer index;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (index = 0; index < FLOWS; index = index + 1) begin
        seen_granted_reg[index]  <= {CW{1'b0}};
        sent_demand_reg[index]   <= {CW{1'b0}};
        given_sent_reg[index]    <= {CW{1'b0}};
        epoch_reg[index]         <= {EPOCH_W{1'b0}};
        state_unused_reg[index]  <= {UNUSED_W{1'b0}};
        arrived_reg[index]       <= {CW{1'b0}};
        lost_reg[index]          <= {CW{1'b0}};
        left_reg[index]          <= {CW{1'b0}};
        left_cells_reg[index]    <= {CW{1'b0}};
        given_applied_reg[index] <= {CW{1'b0}};
        point_applied_reg[index] <= {CW{1'b0}};
      end
      frozen_reg     <= {FLOWS{1'b0}};
      state_sent_reg <= {FLOWS{1'b0}};
      state_held_reg <= {FLOWS{1'b0}};
      done_sent_reg  <= {FLOWS{1'b0}};
      occupied_reg   <= {SUM_W{1'b0}};
      freeable_reg   <= {SUM_W{1'b0}};
    end else begin
      if (granted_out && not_older(out_count, seen_granted_reg[out_flow])) begin
        seen_granted_reg[out_flow] <= out_count;
      end
      if (request_taken && not_older(request_count, sent_demand_reg[entry_flow])) begin
        sent_demand_reg[entry_flow] <= request_count;
      end
      if (return_taken) begin
        given_sent_reg[entry_flow] <= return_given;
      end
      if (freeze_taken) begin
        for (index = 0; index < FLOWS; index = index + 1) begin
          if (index / CLASSES == entry_peer) begin
            frozen_reg[index]     <= 1'b1;
            state_sent_reg[index] <= 1'b0;
          end
        end
      end
      if (state_taken) begin
        state_sent_reg[entry_flow]   <= 1'b1;
        state_held_reg[entry_flow]   <= env_state_held;
        state_unused_reg[entry_flow] <= {1'b0, env_request_ahead};
      end
      if (done_taken) begin
        done_sent_reg[entry_flow] <= 1'b1;
      end
      if (arrive_go) begin
        arrived_reg[env_acct_flow] <= arrived_reg[env_acct_flow] + 1'b1;
      end
      if (lost_go) begin
        lost_reg[env_acct_flow] <= lost_reg[env_acct_flow] + 1'b1;
      end
      if (leave_valid) begin
        left_reg[leave_flow] <= left_reg[leave_flow] + 1'b1;
      end
      if (leave_go) begin
        left_cells_reg[env_leave_flow] <= left_cells_reg[env_leave_flow] + 1'b1;
      end
      if (return_apply) begin
        point_applied_reg[s2_flow] <= s2_count;
        given_applied_reg[s2_flow] <= given_old + {{(CW - XW) {1'b0}}, given_step};
      end

      // The new epoch starts from zero counts, and the source asks again for
      // the demand it reported as not used
      if (done_apply) begin
        seen_granted_reg[s2_flow]  <= {CW{1'b0}};
        sent_demand_reg[s2_flow]   <= state_held_reg[s2_flow] ?
            {{(CW - UNUSED_W) {1'b0}}, state_unused_reg[s2_flow]} : {CW{1'b0}};
        given_sent_reg[s2_flow]    <= {CW{1'b0}};
        epoch_reg[s2_flow]         <= u_dut.s2_epoch_reg;
        arrived_reg[s2_flow]       <= {CW{1'b0}};
        lost_reg[s2_flow]          <= {CW{1'b0}};
        left_reg[s2_flow]          <= {CW{1'b0}};
        left_cells_reg[s2_flow]    <= {CW{1'b0}};
        given_applied_reg[s2_flow] <= {CW{1'b0}};
        point_applied_reg[s2_flow] <= {CW{1'b0}};
        frozen_reg[s2_flow]        <= 1'b0;
        state_sent_reg[s2_flow]    <= 1'b0;
        done_sent_reg[s2_flow]     <= 1'b0;
      end
      occupied_reg <= occupied_reg + arrive_go - space_cells;
      freeable_reg <= freeable_reg + leave_go - space_cells;
    end
  end

  always @(posedge clk) begin
    if (ram_write) begin
      ram_word_reg[ram_write_flow] <= write_word;
    end
  end

  // ----------------------------------------------------------------------------
  // Turn order
  // ----------------------------------------------------------------------------
  // A flow can be granted while it holds reserved cells and its smallest
  // grant (one credit, or the rest of the reservation) fits the window span.
  function automatic can_grant;
    input [CW-1:0] reserved;
    input [CW-1:0] granted;
    input [CW-1:0] left;
    input frozen;
    reg [CW-1:0] avail;
    reg [CW-1:0] span;
    reg [CW-1:0] first;
    begin
      avail     = not_older(granted, reserved) ? {CW{1'b0}} : (reserved - granted);
      span      = granted - left;
      first     = (avail < CREDIT) ? avail : CREDIT;
      can_grant = !frozen && (avail != {CW{1'b0}}) &&
                  (span[CW-1] || ({1'b0, span} + {1'b0, first} <= {1'b0, WINDOW}));
    end
  endfunction

  function automatic needs_reserve;
    input [CW-1:0] demand;
    input [CW-1:0] reserved;
    input frozen;
    begin
      needs_reserve = !frozen && !not_older(reserved, demand);
    end
  endfunction

  wire write_live = ram_write && init_done;
  wire write_grant = write_live && (s2_op == OP_GRANT) &&
                     (write_granted != ram_granted[ram_write_flow]);
  wire write_reserve = write_live && (s2_op == OP_RESERVE) &&
                       (write_reserved != ram_reserved[ram_write_flow]);
  wire write_frozen = write_word[W_FROZEN];
  wire [NODE_IW-1:0] write_source = ram_write_flow[FLOW_W-1:CLASS_IW];
  wire [CLASS_IW-1:0] write_class = ram_write_flow[CLASS_IW-1:0];

  // Per flow, the sources of its class served once since it was last served
  // while it waited: granted while it could be granted, and reserved while
  // it needed a reservation
  reg [NODES-1:0] grant_passed_reg[0:FLOWS-1];
  reg [NODES-1:0] reserve_passed_reg[0:FLOWS-1];

  // With a bucket below one credit only a short last grant can pass, so a
  // flow with a whole credit left gets no cells at its turn
  wire small_bucket = (env_shaper_rate != 16'd0) && (env_shaper_burst < 16'd8);

  integer source;
  reg [FLOW_W-1:0] other;
  reg prop_grant_turn;
  reg prop_reserve_turn;

  always @(*) begin
    prop_grant_turn   = 1'b1;
    prop_reserve_turn = 1'b1;
    for (source = 0; source < NODES; source = source + 1) begin
      other = {source[NODE_IW-1:0], write_class};
      if (source[NODE_IW-1:0] != write_source) begin
        if (write_grant && can_grant(
                ram_reserved[other], ram_granted[other], ram_left[other], ram_frozen[other]
            ) && grant_passed_reg[other][write_source] && !small_bucket) begin
          prop_grant_turn = 1'b0;
        end
        if (write_reserve && needs_reserve(
                ram_demand[other], ram_reserved[other], ram_frozen[other]
            ) && reserve_passed_reg[other][write_source]) begin
          prop_reserve_turn = 1'b0;
        end
      end
    end
  end

  integer flow;
  always @(posedge clk) begin
    if (!rst_n || !init_done) begin
      for (flow = 0; flow < FLOWS; flow = flow + 1) begin
        grant_passed_reg[flow]   <= {NODES{1'b0}};
        reserve_passed_reg[flow] <= {NODES{1'b0}};
      end
    end else if (ram_write) begin
      for (flow = 0; flow < FLOWS; flow = flow + 1) begin
        if (flow[FLOW_W-1:0] == ram_write_flow) begin
          if (write_granted != ram_granted[flow] ||
              !can_grant(write_reserved, write_granted, write_left, write_frozen)) begin
            grant_passed_reg[flow] <= {NODES{1'b0}};
          end
          if (write_reserved != ram_reserved[flow] ||
              !needs_reserve(write_demand, write_reserved, write_frozen)) begin
            reserve_passed_reg[flow] <= {NODES{1'b0}};
          end
        end else if (flow[CLASS_IW-1:0] == write_class) begin
          if (write_grant && can_grant(
                  ram_reserved[flow], ram_granted[flow], ram_left[flow], ram_frozen[flow]
              )) begin
            grant_passed_reg[flow][write_source] <= 1'b1;
          end
          if (write_reserve && needs_reserve(ram_demand[flow], ram_reserved[flow], ram_frozen[flow])) begin
            reserve_passed_reg[flow][write_source] <= 1'b1;
          end
        end
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Properties
  // ----------------------------------------------------------------------------
  // Sums over flows of reserved less accounted, with the harness count of
  // accounting events (ahead of the RAM) and with the RAM's own count
  reg [SUM_W-1:0] held_seen;
  reg [SUM_W-1:0] held_ram;
  reg             prop_order;
  reg             prop_span;
  reg             prop_agree;
  reg  [  CW-1:0] span_cells;

  // Span: grants taken less the cells that left the window or were given up
  always @(*) begin
    held_seen  = {SUM_W{1'b0}};
    held_ram   = {SUM_W{1'b0}};
    prop_order = 1'b1;
    prop_span  = 1'b1;
    prop_agree = 1'b1;
    for (index = 0; index < FLOWS; index = index + 1) begin
      held_seen = held_seen + {{(SUM_W - CW) {1'b0}},
                               ram_reserved[index] - arrived_reg[index] - lost_reg[index] -
                               given_applied_reg[index]};
      held_ram = held_ram + {{(SUM_W - CW) {1'b0}},
                             ram_reserved[index] - ram_accounted[index]};
      if (!not_older(
              ram_demand[index], ram_reserved[index]
          ) || !not_older(
              ram_reserved[index], ram_granted[index]
          ) || !not_older(
              ram_granted[index], ram_accounted[index]
          )) begin
        prop_order = 1'b0;
      end
      span_cells = seen_granted_reg[index] - left_reg[index] - given_applied_reg[index];
      if (!span_cells[CW-1] && (span_cells > WINDOW)) begin
        prop_span = 1'b0;
      end
      if (!not_older(ram_granted[index], seen_granted_reg[index]) ||
          !not_older(arrived_reg[index] + lost_reg[index] + given_applied_reg[index],
                     ram_accounted[index])) begin
        prop_agree = 1'b0;
      end
    end
  end

  // Running sums of the same terms, moved by each change to one flow's
  // term. The space properties read them, because a sum over eight free
  // counts from a constrained start is far harder for the solver.
  function automatic [SUM_W-1:0] widen;
    input [CW-1:0] step;
    begin
      widen = {{(SUM_W - CW) {step[CW-1]}}, step};
    end
  endfunction

  wire [CW-1:0] write_accounted = write_word[W_ACCOUNTED+:CW];
  wire [CW-1:0] seen_step_write = ram_write ? (write_reserved - ram_reserved[ram_write_flow])
                                            : {CW{1'b0}};
  wire [CW-1:0] ram_step_write = ram_write ? ((write_reserved - write_accounted) -
                                              (ram_reserved[ram_write_flow] -
                                               ram_accounted[ram_write_flow])) : {CW{1'b0}};
  wire [CW-1:0] seen_step_acct = (arrive_go || lost_go) ? {CW{1'b1}} : {CW{1'b0}};
  wire [CW-1:0] seen_step_return = return_apply ? ({CW{1'b0}} - {{(CW - XW) {1'b0}}, given_step})
                                                : {CW{1'b0}};
  wire [CW-1:0] seen_step_done = done_apply ? (arrived_reg[s2_flow] + lost_reg[s2_flow] +
                                               given_applied_reg[s2_flow]) : {CW{1'b0}};

  reg [SUM_W-1:0] ghost_seen_reg;
  reg [SUM_W-1:0] ghost_ram_reg;

  always @(posedge clk) begin
    if (!rst_n || !init_done) begin
      ghost_seen_reg <= {SUM_W{1'b0}};
      ghost_ram_reg  <= {SUM_W{1'b0}};
    end else begin
      ghost_seen_reg <= ghost_seen_reg + widen(seen_step_write) + widen(seen_step_acct) +
                        widen(seen_step_return) + widen(seen_step_done);
      ghost_ram_reg  <= ghost_ram_reg + widen(ram_step_write);
    end
  end

  wire [SUM_W-1:0] free_slots = DATA_CELLS - occupied_reg;
  wire [SUM_W-1:0] unreserved_wide = {{(SUM_W - `GSF_SLOT_W - 1) {1'b0}}, unreserved};

  // Space freed this cycle reaches unreserved space two cycles later, space
  // freed in the cycle before and reservations released by the op in S3
  // one cycle later
  wire [SUM_W-1:0] pending_wide = {{(SUM_W - 2) {1'b0}}, u_dut.space_cells}
                                + {{(SUM_W - 2) {1'b0}}, u_dut.space_cells_reg}
                                + {{(SUM_W - CW) {1'b0}}, u_dut.last_release_reg};

  // Reserved and not accounted fits the free data slots, with unreserved
  // space on top, and no slot is lost from the count
  wire prop_reserved_fit = ghost_seen_reg <= free_slots;
  wire prop_unreserved_fit = (unreserved_wide + ghost_seen_reg) <= free_slots;
  wire prop_unreserved_whole = (unreserved_wide + pending_wide + ghost_ram_reg) >= free_slots;

  // The running sums follow the sums over flows
  wire prop_ghost = (ghost_seen_reg == held_seen) && (ghost_ram_reg == held_ram);

  // Unreserved space never goes below zero
  wire prop_no_floor = !u_dut.unreserved_floor &&
                       ((u_dut.unreserved_sum >> (`GSF_SLOT_W + 1)) == 0);

  // A grant entry never passes the demand sent
  wire prop_grant_demand = !granted_out || not_older(sent_demand_reg[out_flow], out_count);

  // A reservation is whole: reserved moves only to the demand
  // A return that gives up demand moves it along with the used count instead
  wire prop_reserve_whole = !(ram_write && init_done && !(s2_valid && (s2_op == OP_RETURN)) &&
                              (write_reserved != ram_reserved[ram_write_flow])) ||
                            (write_reserved == write_demand);

  // No accounting pulse is lost
  wire prop_no_overflow = !u_dut.queue_overflow;


  // ----------------------------------------------------------------------------
  // Start state
  // ----------------------------------------------------------------------------
  // A quiet cycle has no op in the pipeline, no event, entry or grant
  // queued and no space on its way. Flows can be in resync. The constrained start
  // of the bounded proof is any quiet state that meets the relations below,
  // and the Verilator run checks that every quiet cycle it reaches from
  // reset meets them.
  wire [FLOWS-1:0] status_reserve;
  wire [FLOWS-1:0] status_grant;

  genvar status_flow;
  generate
    for (status_flow = 0; status_flow < FLOWS; status_flow = status_flow + 1) begin : g_status
      /* verilator lint_off PINCONNECTEMPTY */
      gsf_esched_status #(
          .WORD_W(WORD_W)
      ) u_status (
          .word        (ram_word_reg[status_flow]),
          .need        (),
          .want_reserve(status_reserve[status_flow]),
          .want_grant  (status_grant[status_flow])
      );
      /* verilator lint_on PINCONNECTEMPTY */
    end
  endgenerate

  wire quiet = u_dut.init_done_reg && !u_dut.s1_valid_reg && !u_dut.s2_valid_reg &&
               !u_dut.last_valid_reg && !u_dut.prev_valid_reg &&
               !u_dut.arrive_valid_reg &&
               !u_dut.u_leave_q.acc_valid_reg && (u_dut.u_leave_q.u_fifo.count_reg == 0) &&
               (u_dut.u_ce_fifo.count_reg == 0) && (u_dut.u_out_fifo.count_reg == 0) &&
               (u_dut.space_cells_reg == 2'd0) && (u_dut.lost_owed_reg == 0) &&
               !u_dut.blocked_reg && (u_dut.expand_class_reg == 0) && !u_dut.mark_valid_reg;

  // Pipeline remains and configuration copies
  wire start_pipe = (u_dut.u_leave_q.u_fifo.wr_ptr_reg == u_dut.u_leave_q.u_fifo.rd_ptr_reg) &&
                    u_dut.u_leave_q.ready_reg && leave_open_reg &&
                    (u_dut.u_ce_fifo.wr_ptr_reg == u_dut.u_ce_fifo.rd_ptr_reg) &&
                    (u_dut.u_out_fifo.wr_ptr_reg == u_dut.u_out_fifo.rd_ptr_reg) &&
                    !u_dut.ram_rvalid && !u_dut.last_grant_reg && !u_dut.last_reserve_op_reg &&
                    !u_dut.last_block_reg && (u_dut.last_reserve_reg == 0) &&
                    (u_dut.last_taken_reg == 0) && (u_dut.last_release_reg == 0) &&
                    (u_dut.last_shaper_reg == 0) && (u_dut.last_lent_reg == 0) &&
                    (u_dut.shaper_rate_reg == env_shaper_rate) &&
                    (u_dut.shaper_burst_reg == env_shaper_burst);

  // Space: unreserved space is the free data slots less the reservations
  wire [SUM_W-1:0] unreserved_held = {{(SUM_W - `GSF_SLOT_W - 1) {1'b0}}, u_dut.unreserved_reg};
  wire start_space = ((unreserved_held + held_ram) == free_slots) &&
                     (u_dut.unreserved_out_reg == u_dut.unreserved_reg) &&
                     (occupied_reg <= DATA_CELLS) && (freeable_reg <= occupied_reg);

  // Flow wants, shaper bucket, refresh timer and picker credits
  wire [7:0] reserve_weight = env_class_weight[u_dut.u_reserve_pick.cur_reg*8+:8];
  wire [7:0] grant_weight = env_class_weight[u_dut.u_grant_pick.cur_reg*8+:8];
  wire bucket_sign = u_dut.bucket_negative;

  // The cap drops by one credit when the enable falls, so the bucket can
  // stand a credit above it for a cycle
  wire [15:0] burst_cells = (env_shaper_burst == 16'd0) ? 16'd1 : env_shaper_burst;
  wire [16:0] top_cells = {1'b0, burst_cells} + 17'd8;
  wire [BUCKET_W-1:0] bucket_top = {1'b0, top_cells[16] ? 16'hffff : top_cells[15:0],
                                          16'd0};
  wire start_control = (u_dut.want_reserve_reg == status_reserve) &&
                       (u_dut.want_grant_reg == status_grant) &&
                       (u_dut.shaper_on ? (bucket_sign ? (u_dut.small_bucket &&
                                                          (u_dut.bucket_reg >= u_dut.bucket_floor))
                                                       : (u_dut.bucket_reg <= bucket_top))
                                        : (u_dut.bucket_reg == u_dut.bucket_cap)) &&
                       ((env_refresh_time == 16'd0) ? (u_dut.refresh_timer_reg == 16'd0)
                                                    : (u_dut.refresh_timer_reg <= env_refresh_time)) &&
                       (u_dut.u_reserve_pick.credits_reg <=
                        ((reserve_weight == 8'd0) ? 8'd1 : reserve_weight)) &&
                       (u_dut.u_grant_pick.credits_reg <=
                        ((grant_weight == 8'd0) ? 8'd1 : grant_weight));

  // Per flow, the source and egress counts agree with the word
  reg start_flows;
  reg [SUM_W-1:0] window_cells;
  reg [CW-1:0] word_span;
  reg [CW-1:0] given_span;

  always @(*) begin
    start_flows  = ((state_sent_reg & ~frozen_reg) == {FLOWS{1'b0}}) &&
                   (done_sent_reg == {FLOWS{1'b0}}) && (ram_frozen == frozen_reg);
    window_cells = freeable_reg;
    for (index = 0; index < FLOWS; index = index + 1) begin
      word_span = ram_granted[index] - ram_left[index];
      given_span = ram_left[index] - left_reg[index];
      window_cells = window_cells + {{(SUM_W - CW) {1'b0}},
                                     arrived_reg[index] - left_cells_reg[index]};
      // A frozen flow holds the state entry in its return point, and grants
      // that reached it while frozen were dropped
      if (frozen_reg[index]) begin
        if ((ram_word_reg[index][W_NO_STATE] != !(state_sent_reg[index] &&
                                                   state_held_reg[index])) ||
            (ram_word_reg[index][W_POINT+:CW] != (state_sent_reg[index] ?
                 {{(CW - UNUSED_W) {1'b0}}, state_unused_reg[index]} : {CW{1'b0}}))) begin
          start_flows = 1'b0;
        end
      end else if (ram_word_reg[index][W_NO_STATE] ||
                   (ram_granted[index] != later(
                       seen_granted_reg[index], point_applied_reg[index]
                   )) || (ram_word_reg[index][W_POINT+:CW] != point_applied_reg[index])) begin
        start_flows = 1'b0;
      end
      if ((ram_word_reg[index][W_EPOCH+:EPOCH_W] != epoch_reg[index]) ||
          !not_older(sent_demand_reg[index], ram_demand[index]) ||
          (ram_accounted[index] != arrived_reg[index] + lost_reg[index] +
                                   given_applied_reg[index]) ||
          (given_sent_reg[index] != given_applied_reg[index]) ||
          (ram_word_reg[index][W_GIVEN+:XW] != given_applied_reg[index][XW-1:0]) ||
          (left_reg[index] != left_cells_reg[index] + lost_reg[index]) ||
          ((arrived_reg[index] - left_cells_reg[index]) > DATA_CELLS) ||
          (word_span > WINDOW) || given_span[CW-1] ||
          !not_older(given_applied_reg[index], given_span)) begin
        start_flows = 1'b0;
      end
    end
    if (window_cells != occupied_reg) begin
      start_flows = 1'b0;
    end
  end

  wire start_state = start_pipe && start_space && start_control && start_flows && prop_order &&
                     prop_span && prop_agree && prop_ghost;

  // Flows that passed a resync, for a reach goal
  reg [FLOWS-1:0] resynced_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      resynced_reg <= {FLOWS{1'b0}};
    end else if (done_apply) begin
      resynced_reg[s2_flow] <= 1'b1;
    end
  end

  // Turn history is not part of the start state. It starts empty, which
  // only lets the turn properties forget the passes before the start.
  reg start_turns;
  always @(*) begin
    start_turns = (resynced_reg == {FLOWS{1'b0}});
    for (index = 0; index < FLOWS; index = index + 1) begin
      if ((grant_passed_reg[index] != {NODES{1'b0}}) ||
          (reserve_passed_reg[index] != {NODES{1'b0}})) begin
        start_turns = 1'b0;
      end
    end
  end

  // Reach goals, each run as its own task that must fail

  wire [CW-1:0] out_added = out_count - seen_granted_reg[out_flow];
  wire [7:0] goal = {
    granted_out && resynced_reg[out_flow] && (out_count != {CW{1'b0}}),
    refresh_out,
    done_apply,
    return_apply && (given_step != {XW{1'b0}}),
    granted_out && !out_added[CW-1] && (out_added > CREDIT),
    lost_go,
    granted_out,
    ev_reserve_wait
  };

`ifdef FORMAL

  // ----------------------------------------------------------------------------
  // Formal environment and assertions
  // ----------------------------------------------------------------------------
  reg started_reg = 1'b0;

  always @(posedge clk) begin
    started_reg <= 1'b1;
  end

  reg [15:0] rate_last_reg;
  reg [15:0] burst_last_reg;
  reg [CLASSES*8-1:0] weight_last_reg;
  reg [15:0] refresh_last_reg;

  always @(posedge clk) begin
    rate_last_reg    <= env_shaper_rate;
    burst_last_reg   <= env_shaper_burst;
    weight_last_reg  <= env_class_weight;
    refresh_last_reg <= env_refresh_time;
  end

  always @(*) begin
    if (started_reg) begin
      assume (env_shaper_rate == rate_last_reg);
      assume (env_shaper_burst == burst_last_reg);
      assume (env_class_weight == weight_last_reg);
      assume (env_refresh_time == refresh_last_reg);
    end
  end

`ifdef FV_START

  // No reset: the first step is a quiet state after initialization, with
  // the grant RAM holding the shadow words
  reg start_ram;
  always @(*) begin
    start_ram = 1'b1;
    for (index = 0; index < FLOWS; index = index + 1) begin
      if (u_dut.u_grant_ram.u_core.mem[index] != ram_word_reg[index]) begin
        start_ram = 1'b0;
      end
    end
  end

  // Counts start below 64 cells, and the demand sent below 256
  localparam SMALL_W = 6;
  reg start_small;
  always @(*) begin
    start_small = 1'b1;
    for (index = 0; index < FLOWS; index = index + 1) begin
      if ((ram_demand[index] >> SMALL_W) != 0 || (ram_reserved[index] >> SMALL_W) != 0 ||
          (ram_granted[index] >> SMALL_W) != 0 || (ram_accounted[index] >> SMALL_W) != 0 ||
          (ram_left[index] >> SMALL_W) != 0 ||
          (ram_word_reg[index][W_POINT+:CW] >> SMALL_W) != 0 ||
          (ram_word_reg[index][W_GIVEN+:XW] >> SMALL_W) != 0 ||
          (seen_granted_reg[index] >> SMALL_W) != 0 || (sent_demand_reg[index] >> 8) != 0 ||
          (given_sent_reg[index] >> SMALL_W) != 0 || (arrived_reg[index] >> SMALL_W) != 0 ||
          (lost_reg[index] >> SMALL_W) != 0 || (left_reg[index] >> SMALL_W) != 0 ||
          (left_cells_reg[index] >> SMALL_W) != 0 ||
          (given_applied_reg[index] >> SMALL_W) != 0 ||
          (point_applied_reg[index] >> SMALL_W) != 0) begin
        start_small = 1'b0;
      end
    end
  end

  // A settled start has no flow waiting for a reservation, so returns and
  // resync entries reach the space counts before any reservation does
  reg start_settled;
  always @(*) begin
    start_settled = 1'b1;
`ifdef FV_SETTLED
    for (index = 0; index < FLOWS; index = index + 1) begin
      if (ram_demand[index] != ram_reserved[index]) begin
        start_settled = 1'b0;
      end
    end
`endif
  end

  always @(*) begin
    assume (rst_n);
    if (!started_reg) begin
      assume (quiet && start_state && start_turns && start_ram && start_small && start_settled);
    end
  end

`else

  always @(*) begin
    assume (rst_n == started_reg);
  end

`endif

`ifdef FV_REACH

  always @(*) begin
    if (rst_n && init_done) begin
      assert (!goal[`FV_REACH]);
    end
  end

`else

  // A bounded run stops at the first failing step, so the properties may be
  // taken as given in every step before it. This keeps the deeper steps
  // tractable for the solver.
  wire props_ok = prop_reserved_fit && prop_unreserved_fit && prop_unreserved_whole &&
                  prop_no_floor && prop_order && prop_span && prop_agree && prop_grant_demand &&
                  prop_reserve_whole && prop_no_overflow && prop_grant_turn &&
                  prop_reserve_turn;
  reg  held_reg = 1'b1;

  always @(posedge clk) begin
    held_reg <= held_reg && (!rst_n || !init_done || props_ok);
  end

  always @(*) begin
    assume (held_reg);
  end

  // The assertions are not clocked. A clocked assertion is checked one step
  // late, where the assumption above already covers its step and hides
  // every failure.
`ifdef FV_PROP
  // One property per task. Together they cost the solver far more than the
  // sum of their own runs.
  wire [12:0] props_vec = {
    prop_ghost,
    prop_reserve_turn,
    prop_grant_turn,
    prop_no_overflow,
    prop_reserve_whole,
    prop_grant_demand,
    prop_agree,
    prop_span,
    prop_order,
    prop_no_floor,
    prop_unreserved_whole,
    prop_unreserved_fit,
    prop_reserved_fit
  };

  // Index 13 takes every property that reads no sum over flows and index 14
  // those that do. Indices 15 and 16 split the first group for the proof
  // from reset, and index 17 checks the start relations in quiet steps.
  wire props_counts = prop_order && prop_span && prop_agree && prop_grant_demand &&
                      prop_reserve_whole && prop_no_overflow;
  wire props_turns = prop_grant_turn && prop_reserve_turn;
  wire props_flows = props_counts && props_turns;
  wire props_space = prop_reserved_fit && prop_unreserved_fit && prop_unreserved_whole &&
                     prop_no_floor && prop_ghost;
  wire [17:0] props_all = {!quiet || start_state, props_turns, props_counts, props_space,
                           props_flows, props_vec};

  always @(*) begin
    if (rst_n && init_done) begin
      assert (props_all[`FV_PROP]);
    end
  end
`else
  always @(*) begin
    if (rst_n && init_done) begin
      assert (prop_reserved_fit);
      assert (prop_unreserved_fit);
      assert (prop_unreserved_whole);
      assert (prop_no_floor);
      assert (prop_order);
      assert (prop_span);
      assert (prop_agree);
      assert (prop_grant_demand);
      assert (prop_reserve_whole);
      assert (prop_no_overflow);
      assert (prop_grant_turn);
      assert (prop_reserve_turn);
      assert (prop_ghost);
`ifdef FV_INIT
      assert (!quiet || start_state);
`endif
    end
  end
`endif

`endif

`else

  // ----------------------------------------------------------------------------
  // Concurrent assertions for simulation
  // ----------------------------------------------------------------------------
  reserved_fit :
  assert property (@(posedge clk) disable iff (!rst_n || !init_done) prop_reserved_fit)
  else $error("gsf_egr_sched_fv: reserved cells exceed free data slots");

  unreserved_fit :
  assert property (@(posedge clk) disable iff (!rst_n || !init_done) prop_unreserved_fit)
  else $error("gsf_egr_sched_fv: unreserved plus reserved exceed free data slots");

  unreserved_whole :
  assert property (@(posedge clk) disable iff (!rst_n || !init_done) prop_unreserved_whole)
  else $error("gsf_egr_sched_fv: free slots missing from the accounting");

  no_floor :
  assert property (@(posedge clk) disable iff (!rst_n || !init_done) prop_no_floor)
  else $error("gsf_egr_sched_fv: unreserved space clamped at zero");

  count_order :
  assert property (@(posedge clk) disable iff (!rst_n || !init_done) prop_order)
  else $error("gsf_egr_sched_fv: demand, reserved, granted, accounted out of order");

  span :
  assert property (@(posedge clk) disable iff (!rst_n || !init_done) prop_span)
  else $error("gsf_egr_sched_fv: grants past the 64-cell span");

  agree :
  assert property (@(posedge clk) disable iff (!rst_n || !init_done) prop_agree)
  else $error("gsf_egr_sched_fv: source and egress counts disagree");

  grant_demand :
  assert property (@(posedge clk) disable iff (!rst_n || !init_done) prop_grant_demand)
  else $error("gsf_egr_sched_fv: grant past the demand");

  reserve_whole :
  assert property (@(posedge clk) disable iff (!rst_n || !init_done) prop_reserve_whole)
  else $error("gsf_egr_sched_fv: partial reservation");

  no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !init_done) prop_no_overflow)
  else $error("gsf_egr_sched_fv: accounting pulse lost");

  grant_turn :
  assert property (@(posedge clk) disable iff (!rst_n || !init_done) prop_grant_turn)
  else $error("gsf_egr_sched_fv: a source granted twice ahead of a flow that could be granted");

  reserve_turn :
  assert property (@(posedge clk) disable iff (!rst_n || !init_done) prop_reserve_turn)
  else $error("gsf_egr_sched_fv: a source reserved twice ahead of a waiting flow");

  ghost :
  assert property (@(posedge clk) disable iff (!rst_n || !init_done) prop_ghost)
  else $error("gsf_egr_sched_fv: running sums differ from the sums over flows");

  start_reached :
  assert property (@(posedge clk) disable iff (!rst_n) quiet |-> start_state)
  else $error("gsf_egr_sched_fv: a quiet state outside the start state of the proof");

`endif

endmodule
