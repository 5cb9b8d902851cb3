// ============================================================================
// gsf_esched_pick_fv.sv
// Round-robin turn proof harness of the scheduler picker
// ============================================================================
`include "gsf_defs.vh"

module gsf_esched_pick_fv #(
    parameter NODES   = 4,
    parameter CLASSES = 2,
    parameter FLOWS   = NODES * CLASSES,
    parameter FLOW_W  = $clog2(NODES * CLASSES)
) (
    input wire clk,
    input wire rst_n,

    // Free choices of the environment
    input wire [    FLOWS-1:0] env_cand,
    input wire [CLASSES*8-1:0] env_weight,
    input wire                 env_enable,
    input wire                 env_charge,
    input wire [          7:0] env_charge_units
);

  localparam NODE_IW = $clog2(NODES);
  localparam CLASS_IW = $clog2(CLASSES);

  // ----------------------------------------------------------------------------
  // Device under test
  // ----------------------------------------------------------------------------
  wire              pick_valid;
  wire [FLOW_W-1:0] pick_flow;
  wire [       7:0] credits;

  gsf_esched_pick #(
      .NODES  (NODES),
      .CLASSES(CLASSES),
      .FLOWS  (FLOWS),
      .FLOW_W (FLOW_W)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .cand        (env_cand),
      .weight      (env_weight),
      .enable      (env_enable),
      .pick_valid  (pick_valid),
      .pick_flow   (pick_flow),
      .credits     (credits),
      .charge_valid(env_charge),
      .charge_units(env_charge_units)
  );

  // ----------------------------------------------------------------------------
  // Turn order
  // ----------------------------------------------------------------------------
  // Per flow, the sources of its class picked once since its own last pick,
  // while it stayed a candidate and at all
  wire [NODE_IW-1:0] pick_source = pick_flow[FLOW_W-1:CLASS_IW];
  wire [CLASS_IW-1:0] pick_class = pick_flow[CLASS_IW-1:0];

  reg     [NODES-1:0] passed_reg[0:FLOWS-1];
  reg     [NODES-1:0] skip_passed_reg[0:FLOWS-1];
  reg                 prop_turn;
  reg                 prop_pick_cand;
  reg                 goal_skip;
  reg     [FLOW_W-1:0] other;
  integer             source;
  integer             flow;

  always @(*) begin
    prop_turn      = 1'b1;
    prop_pick_cand = !pick_valid || env_cand[pick_flow];
    goal_skip      = 1'b0;
    for (source = 0; source < NODES; source = source + 1) begin
      other = {source[NODE_IW-1:0], pick_class};
      if (pick_valid && (source[NODE_IW-1:0] != pick_source) && env_cand[other]) begin
        if (passed_reg[other][pick_source]) begin
          prop_turn = 1'b0;
        end
        if (skip_passed_reg[other][pick_source]) begin
          goal_skip = 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (flow = 0; flow < FLOWS; flow = flow + 1) begin
      if (!rst_n || !env_cand[flow] || (pick_valid && (pick_flow == flow[FLOW_W-1:0]))) begin
        passed_reg[flow] <= {NODES{1'b0}};
      end else if (pick_valid && (flow[CLASS_IW-1:0] == pick_class)) begin
        passed_reg[flow][pick_source] <= 1'b1;
      end
      if (!rst_n || (pick_valid && (pick_flow == flow[FLOW_W-1:0]))) begin
        skip_passed_reg[flow] <= {NODES{1'b0}};
      end else if (pick_valid && (flow[CLASS_IW-1:0] == pick_class) &&
                   (flow[FLOW_W-1:CLASS_IW] != pick_source)) begin
        skip_passed_reg[flow][pick_source] <= 1'b1;
      end
    end
  end

`ifdef FORMAL

  // ----------------------------------------------------------------------------
  // Formal environment and assertions
  // ----------------------------------------------------------------------------
  reg started_reg = 1'b0;
  reg [CLASSES*8-1:0] weight_last_reg;

  always @(posedge clk) begin
    started_reg     <= 1'b1;
    weight_last_reg <= env_weight;
  end

  always @(*) begin
    assume (rst_n == started_reg);
    if (started_reg) begin
      assume (env_weight == weight_last_reg);
    end
  end

`ifdef FV_REACH

  always @(*) begin
    if (rst_n) begin
      assert (!goal_skip);
    end
  end

`else

  always @(*) begin
    if (rst_n) begin
      assert (prop_turn);
      assert (prop_pick_cand);
    end
  end

`endif

`endif

endmodule
