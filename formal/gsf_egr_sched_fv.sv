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
    input wire [      FLOW_W-1:0] env_request_flow,
    input wire [             7:0] env_request_ahead,
    input wire [`GSF_EPOCH_W-1:0] env_request_epoch,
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
  localparam SUM_W = CW + 4;
  localparam integer DATA_CELLS = EBUF_CELLS - `GSF_CTRL_SLOTS;
  localparam [CW-1:0] DEMAND_CAP = `GSF_DEMAND_CAP;
  localparam [CW-1:0] WINDOW = `GSF_WINDOW;
  localparam [CW-1:0] CREDIT = `GSF_CREDIT_CELLS;
  localparam [CW-1:0] HALF = 1 << (CW - 1);

  // Accounting choices: nothing, an arrival, or a declared loss
  localparam [1:0] ACCT_NONE = 2'd0;
  localparam [1:0] ACCT_ARRIVE = 2'd1;
  localparam [1:0] ACCT_LOST = 2'd2;

  // Grant RAM word fields, as written by gsf_esched_update
  localparam W_DEMAND = 0;
  localparam W_RESERVED = W_DEMAND + CW;
  localparam W_GRANTED = W_RESERVED + CW;
  localparam W_ACCOUNTED = W_GRANTED + CW;
  localparam W_LEFT = W_ACCOUNTED + CW;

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
  wire [            1:0] space_cells;
  wire [  `GSF_SLOT_W:0] unreserved;
  wire                   ev_grant;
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
      .space_cells     (space_cells),
      .space_lost      (1'b0),
      .unreserved      (unreserved),
      .ev_grant        (ev_grant),
      .ev_reserve_wait (ev_reserve_wait),
      .ecc_corr        (ecc_corr),
      .ecc_uncorr      (ecc_uncorr),
      .ecc_repair      (ecc_repair)
  );

  // ----------------------------------------------------------------------------
  // Harness counts
  // ----------------------------------------------------------------------------
  // Per flow: grants seen at the port, demand sent, cells arrived, lost and
  // left. Occupied slots and slots that may be freed are totals.
  reg [CW-1:0] seen_granted_reg[0:FLOWS-1];
  reg [CW-1:0] sent_demand_reg[0:FLOWS-1];
  reg [CW-1:0] arrived_reg[0:FLOWS-1];
  reg [CW-1:0] lost_reg[0:FLOWS-1];
  reg [CW-1:0] left_reg[0:FLOWS-1];
  reg [CW-1:0] left_cells_reg[0:FLOWS-1];
  reg [SUM_W-1:0] occupied_reg;
  reg [SUM_W-1:0] freeable_reg;

  // Grant RAM shadow, from the words written as the compute stage sees them
  reg [CW-1:0] ram_demand_reg[0:FLOWS-1];
  reg [CW-1:0] ram_reserved_reg[0:FLOWS-1];
  reg [CW-1:0] ram_granted_reg[0:FLOWS-1];
  reg [CW-1:0] ram_accounted_reg[0:FLOWS-1];
  reg [CW-1:0] ram_left_reg[0:FLOWS-1];

  wire ram_write = u_dut.write_req;
  wire [FLOW_W-1:0] ram_write_flow = u_dut.write_flow;
  wire [CW-1:0] write_demand = u_dut.write_word[W_DEMAND+:CW];
  wire [CW-1:0] write_reserved = u_dut.write_word[W_RESERVED+:CW];
  wire [CW-1:0] write_granted = u_dut.write_word[W_GRANTED+:CW];
  wire [CW-1:0] write_accounted = u_dut.write_word[W_ACCOUNTED+:CW];
  wire [CW-1:0] write_left = u_dut.write_word[W_LEFT+:CW];

  // ----------------------------------------------------------------------------
  // Environment
  // ----------------------------------------------------------------------------
  // Requests ask for at most 192 cells past the grants seen, cells arrive or
  // are declared lost only against grants seen, cells leave only after they
  // were accounted, and slots are freed only by cells that left.
  wire [CW-1:0] request_ahead = (env_request_ahead > DEMAND_CAP[7:0]) ? DEMAND_CAP :
                                {{(CW - 8) {1'b0}}, env_request_ahead};
  wire [CW-1:0] request_count = seen_granted_reg[env_request_flow] + request_ahead;

  assign ce_in_valid = env_request && init_done;
  assign ce_in = {
    `GSF_ET_REQUEST,
    env_request_epoch,
    {`GSF_FSEQ_W{1'b0}},
    request_count,
    {{(`GSF_CLASS_W - CLASS_IW) {1'b0}}, env_request_flow[CLASS_IW-1:0]},
    {{(`GSF_NODE_W - NODE_IW) {1'b0}}, env_request_flow[FLOW_W-1:CLASS_IW]}
  };
  wire request_taken = ce_in_valid && ce_in_ready;

  wire [CW-1:0] acct_done = arrived_reg[env_acct_flow] + lost_reg[env_acct_flow];
  wire acct_room = (seen_granted_reg[env_acct_flow] - acct_done) != {CW{1'b0}};
  wire slot_room = occupied_reg < DATA_CELLS;
  wire arrive_go = (env_acct == ACCT_ARRIVE) && acct_room && slot_room;
  wire lost_go = (env_acct == ACCT_LOST) && acct_room;

  // A declared loss leaves the window in the same cycle, as the
  // resequencer signals it
  wire [CW-1:0] leave_done = left_reg[env_leave_flow];
  wire [CW-1:0] leave_limit = arrived_reg[env_leave_flow] + lost_reg[env_leave_flow];
  wire leave_go = env_leave && !lost_go && (leave_limit != leave_done) &&
                  (left_cells_reg[env_leave_flow] != arrived_reg[env_leave_flow]);

  assign acct_valid = arrive_go || lost_go;
  assign acct_flow = env_acct_flow;
  assign acct_lost = lost_go;
  assign leave_valid = leave_go || lost_go;
  assign leave_flow = lost_go ? env_acct_flow : env_leave_flow;

  assign space_cells = (freeable_reg >= {{(SUM_W - 2) {1'b0}}, env_space}) ? env_space :
                       freeable_reg[1:0];

  // Grant entries leaving
  wire granted_out = ce_out_valid && env_grant_ready;
  wire [`GSF_NODE_W-1:0] out_peer = ce_out[`GSF_CE_PEER];
  wire [`GSF_CLASS_W-1:0] out_class = ce_out[`GSF_CE_CLASS];
  wire [FLOW_W-1:0] out_flow = {out_peer[NODE_IW-1:0], out_class[CLASS_IW-1:0]};
  wire [CW-1:0] out_count = ce_out[`GSF_CE_COUNT];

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

  // ----------------------------------------------------------------------------
  // Harness update
  // ----------------------------------------------------------------------------
  integer index;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (index = 0; index < FLOWS; index = index + 1) begin
        seen_granted_reg[index] <= {CW{1'b0}};
        sent_demand_reg[index]  <= {CW{1'b0}};
        arrived_reg[index]      <= {CW{1'b0}};
        lost_reg[index]         <= {CW{1'b0}};
        left_reg[index]         <= {CW{1'b0}};
        left_cells_reg[index]   <= {CW{1'b0}};
      end
      occupied_reg <= {SUM_W{1'b0}};
      freeable_reg <= {SUM_W{1'b0}};
    end else begin
      if (granted_out && not_older(out_count, seen_granted_reg[out_flow])) begin
        seen_granted_reg[out_flow] <= out_count;
      end
      if (request_taken && not_older(request_count, sent_demand_reg[env_request_flow])) begin
        sent_demand_reg[env_request_flow] <= request_count;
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
      occupied_reg <= occupied_reg + arrive_go - space_cells;
      freeable_reg <= freeable_reg + leave_go - space_cells;
    end
  end

  always @(posedge clk) begin
    if (ram_write) begin
      ram_demand_reg[ram_write_flow]    <= write_demand;
      ram_reserved_reg[ram_write_flow]  <= write_reserved;
      ram_granted_reg[ram_write_flow]   <= write_granted;
      ram_accounted_reg[ram_write_flow] <= write_accounted;
      ram_left_reg[ram_write_flow]      <= write_left;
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
    reg [CW-1:0] avail;
    reg [CW-1:0] span;
    reg [CW-1:0] first;
    begin
      avail     = not_older(granted, reserved) ? {CW{1'b0}} : (reserved - granted);
      span      = granted - left;
      first     = (avail < CREDIT) ? avail : CREDIT;
      can_grant = (avail != {CW{1'b0}}) &&
                  (span[CW-1] || ({1'b0, span} + {1'b0, first} <= {1'b0, WINDOW}));
    end
  endfunction

  function automatic needs_reserve;
    input [CW-1:0] demand;
    input [CW-1:0] reserved;
    begin
      needs_reserve = !not_older(reserved, demand);
    end
  endfunction

  wire write_live = ram_write && init_done;
  wire write_grant = write_live && (write_granted != ram_granted_reg[ram_write_flow]);
  wire write_reserve = write_live && (write_reserved != ram_reserved_reg[ram_write_flow]);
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
                ram_reserved_reg[other], ram_granted_reg[other], ram_left_reg[other]
            ) && grant_passed_reg[other][write_source] && !small_bucket) begin
          prop_grant_turn = 1'b0;
        end
        if (write_reserve && needs_reserve(
                ram_demand_reg[other], ram_reserved_reg[other]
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
          if (write_granted != ram_granted_reg[flow] ||
              !can_grant(write_reserved, write_granted, write_left)) begin
            grant_passed_reg[flow] <= {NODES{1'b0}};
          end
          if (write_reserved != ram_reserved_reg[flow] ||
              !needs_reserve(write_demand, write_reserved)) begin
            reserve_passed_reg[flow] <= {NODES{1'b0}};
          end
        end else if (flow[CLASS_IW-1:0] == write_class) begin
          if (write_grant && can_grant(
                  ram_reserved_reg[flow], ram_granted_reg[flow], ram_left_reg[flow]
              )) begin
            grant_passed_reg[flow][write_source] <= 1'b1;
          end
          if (write_reserve && needs_reserve(ram_demand_reg[flow], ram_reserved_reg[flow])) begin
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

  always @(*) begin
    held_seen  = {SUM_W{1'b0}};
    held_ram   = {SUM_W{1'b0}};
    prop_order = 1'b1;
    prop_span  = 1'b1;
    for (index = 0; index < FLOWS; index = index + 1) begin
      held_seen = held_seen + {{(SUM_W - CW) {1'b0}},
                               ram_reserved_reg[index] - arrived_reg[index] - lost_reg[index]};
      held_ram = held_ram + {{(SUM_W - CW) {1'b0}},
                             ram_reserved_reg[index] - ram_accounted_reg[index]};
      if (!not_older(
              ram_demand_reg[index], ram_reserved_reg[index]
          ) || !not_older(
              ram_reserved_reg[index], ram_granted_reg[index]
          ) || !not_older(
              ram_granted_reg[index], ram_accounted_reg[index]
          )) begin
        prop_order = 1'b0;
      end
      if ((seen_granted_reg[index] - left_reg[index]) > WINDOW) begin
        prop_span = 1'b0;
      end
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
  wire prop_reserved_fit = held_seen <= free_slots;
  wire prop_unreserved_fit = (unreserved_wide + held_seen) <= free_slots;
  wire prop_unreserved_whole = (unreserved_wide + pending_wide + held_ram) >= free_slots;

  // Unreserved space never goes below zero
  wire prop_no_floor = !u_dut.unreserved_floor &&
                       ((u_dut.unreserved_sum >> (`GSF_SLOT_W + 1)) == 0);

  // A grant entry never passes the demand sent
  wire prop_grant_demand = !granted_out || not_older(sent_demand_reg[out_flow], out_count);

  // A reservation is whole: reserved moves only to the demand
  wire prop_reserve_whole = !(ram_write && init_done &&
                              (write_reserved != ram_reserved_reg[ram_write_flow])) ||
                            (write_reserved == write_demand);

  // No accounting pulse is lost
  wire prop_no_overflow = !u_dut.queue_overflow;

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
    assume (rst_n == started_reg);
    if (started_reg) begin
      assume (env_shaper_rate == rate_last_reg);
      assume (env_shaper_burst == burst_last_reg);
      assume (env_class_weight == weight_last_reg);
      assume (env_refresh_time == refresh_last_reg);
    end
  end

  // Reach goals, each run as its own task that must fail
  wire [3:0] goal = {
    granted_out && (out_count > 8),
    lost_go,
    granted_out,
    ev_reserve_wait
  };

`ifdef FV_REACH

  always @(posedge clk) begin
    if (rst_n && init_done) begin
      assert (!goal[`FV_REACH]);
    end
  end

`else

  // A bounded run stops at the first failing step, so the properties may be
  // taken as given in every step before it. This keeps the deeper steps
  // tractable for the solver.
  wire props_ok = prop_reserved_fit && prop_unreserved_fit && prop_unreserved_whole &&
                  prop_no_floor && prop_order && prop_span && prop_grant_demand &&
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
  always @(*) begin
    if (rst_n && init_done) begin
      assert (prop_reserved_fit);
      assert (prop_unreserved_fit);
      assert (prop_unreserved_whole);
      assert (prop_no_floor);
      assert (prop_order);
      assert (prop_span);
      assert (prop_grant_demand);
      assert (prop_reserve_whole);
      assert (prop_no_overflow);
      assert (prop_grant_turn);
      assert (prop_reserve_turn);
    end
  end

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

`endif

endmodule
