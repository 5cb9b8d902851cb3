// ============================================================================
// gsf_esched_pick.v
// Weighted class visits, then source round robin
// ============================================================================
`include "gsf_defs.vh"

// Flow bit index is {source, class}. The classes with a candidate are
// visited round-robin, and a visit lasts up to the class weight in charged
// units (picks or credits, as the caller charges them). Zero weight counts
// as one. Within a class the sources are taken round-robin.
module gsf_esched_pick #(
    parameter NODES   = 16,
    parameter CLASSES = 4,
    parameter FLOWS   = NODES * CLASSES,
    parameter FLOW_W  = $clog2(NODES * CLASSES)
) (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire [    FLOWS-1:0] cand,
    input  wire [CLASSES*8-1:0] weight,
    input  wire                 enable,
    output wire                 pick_valid,
    output wire [   FLOW_W-1:0] pick_flow,
    output wire [          7:0] credits,
    input  wire                 charge_valid,
    input  wire [          7:0] charge_units
);

  localparam NODE_IW = (NODES > 1) ? $clog2(NODES) : 1;
  localparam CLASS_IW = (CLASSES > 1) ? $clog2(CLASSES) : 1;
  localparam integer LAST_CLASS = CLASSES - 1;

  reg     [ CLASSES-1:0] class_has;
  reg     [   NODES-1:0] class_vec;
  reg     [CLASS_IW-1:0] cur_reg;
  reg     [         7:0] credits_reg;
  reg     [ NODE_IW-1:0] ptr_reg     [0:CLASSES-1];
  integer                s_has;
  integer                c_has;
  integer                s_vec;
  integer                s_rr;
  integer                c_seq;

  // ----------------------------------------------------------------------------
  // Candidates per class
  // ----------------------------------------------------------------------------
  always @(*) begin
    class_has = {CLASSES{1'b0}};
    for (s_has = 0; s_has < NODES; s_has = s_has + 1) begin
      for (c_has = 0; c_has < CLASSES; c_has = c_has + 1) begin
        if (cand[s_has*CLASSES+c_has]) begin
          class_has[c_has] = 1'b1;
        end
      end
    end
  end

  always @(*) begin
    for (s_vec = 0; s_vec < NODES; s_vec = s_vec + 1) begin
      class_vec[s_vec] = cand[s_vec*CLASSES+{{(32-CLASS_IW) {1'b0}}, cur_reg}];
    end
  end

  // ----------------------------------------------------------------------------
  // Source round robin in the current class
  // ----------------------------------------------------------------------------
  reg [NODE_IW-1:0] source_idx;
  reg               source_any;

  always @(*) begin
    source_idx = {NODE_IW{1'b0}};
    source_any = 1'b0;
    for (s_rr = NODES - 1; s_rr >= 0; s_rr = s_rr - 1) begin
      if (class_vec[s_rr]) begin
        source_idx = s_rr[NODE_IW-1:0];
        source_any = 1'b1;
      end
    end
    for (s_rr = NODES - 1; s_rr >= 0; s_rr = s_rr - 1) begin
      if (class_vec[s_rr] && (s_rr[NODE_IW-1:0] >= ptr_reg[cur_reg])) begin
        source_idx = s_rr[NODE_IW-1:0];
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Class visits
  // ----------------------------------------------------------------------------
  wire                   serve_cur = class_has[cur_reg] && (credits_reg != 8'd0);
  reg     [CLASS_IW-1:0] next_class;
  reg                    next_any;
  integer                step;
  reg     [  CLASS_IW:0] probe;

  always @(*) begin
    next_class = cur_reg;
    next_any   = 1'b0;
    for (step = CLASSES; step >= 1; step = step - 1) begin
      probe = {1'b0, cur_reg} + step[CLASS_IW:0];
      if (probe > LAST_CLASS[CLASS_IW:0]) begin
        probe = probe - CLASSES[CLASS_IW:0];
      end
      if (class_has[probe[CLASS_IW-1:0]]) begin
        next_class = probe[CLASS_IW-1:0];
        next_any   = 1'b1;
      end
    end
  end

  wire       advance = enable && !serve_cur && next_any;
  wire [7:0] next_weight = weight[next_class*8+:8];

  assign pick_valid = enable && serve_cur && source_any;
  assign pick_flow  = {source_idx, cur_reg};
  assign credits    = credits_reg;

  // ----------------------------------------------------------------------------
  // State update
  // ----------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      cur_reg     <= {CLASS_IW{1'b0}};
      credits_reg <= 8'd0;
      for (c_seq = 0; c_seq < CLASSES; c_seq = c_seq + 1) begin
        ptr_reg[c_seq] <= {NODE_IW{1'b0}};
      end
    end else begin
      if (advance) begin
        cur_reg     <= next_class;
        credits_reg <= (next_weight == 8'd0) ? 8'd1 : next_weight;
      end else if (charge_valid) begin
        credits_reg <= (charge_units >= credits_reg) ? 8'd0 : credits_reg - charge_units;
      end
      if (pick_valid) begin
        ptr_reg[cur_reg] <= source_idx + 1'b1;
      end
    end
  end

endmodule
