// ============================================================================
// gsf_esched_evq.v
// Coalescing queue for cells leaving the windows
// ============================================================================
`include "gsf_defs.vh"

// Pulses for the flow held in the accumulator add to its counts, so a
// release run takes one pipeline slot. The accumulator moves into the FIFO
// when a pulse for another flow arrives. The head is the FIFO while it holds
// entries, else the accumulator.
module gsf_esched_evq #(
    parameter FLOW_W  = 6,
    parameter COUNT_W = 7,
    parameter DEPTH   = 4
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               ev_valid,
    input  wire [ FLOW_W-1:0] ev_flow,
    input  wire               ev_lost,
    output wire               ev_ready,
    output wire               head_valid,
    output wire [ FLOW_W-1:0] head_flow,
    output wire [COUNT_W-1:0] head_count,
    output wire [COUNT_W-1:0] head_lost,
    input  wire               take,
    output wire               overflow
);

  localparam ENTRY_W = FLOW_W + 2 * COUNT_W;
  localparam COUNT_FW = $clog2(DEPTH + 1);
  localparam [COUNT_W-1:0] COUNT_MAX = {COUNT_W{1'b1}};
  localparam integer ROOM_LIMIT = DEPTH - 3;

  reg                 acc_valid_reg;
  reg  [  FLOW_W-1:0] acc_flow_reg;
  reg  [ COUNT_W-1:0] acc_count_reg;
  reg  [ COUNT_W-1:0] acc_lost_reg;
  reg                 ready_reg;

  wire                fifo_full;
  wire                fifo_empty;
  wire [ ENTRY_W-1:0] fifo_head;
  wire [COUNT_FW-1:0] fifo_count;

  // ----------------------------------------------------------------------------
  // Head choice
  // ----------------------------------------------------------------------------
  wire                take_fifo = take && !fifo_empty;
  wire                take_acc = take && fifo_empty && acc_valid_reg;

  assign head_valid = !fifo_empty || acc_valid_reg;
  assign head_flow  = fifo_empty ? acc_flow_reg : fifo_head[ENTRY_W-1-:FLOW_W];
  assign head_count = fifo_empty ? acc_count_reg : fifo_head[COUNT_W+:COUNT_W];
  assign head_lost  = fifo_empty ? acc_lost_reg : fifo_head[COUNT_W-1:0];

  // ----------------------------------------------------------------------------
  // Accumulator
  // ----------------------------------------------------------------------------
  wire match = acc_valid_reg && !take_acc && (acc_flow_reg == ev_flow) &&
               (acc_count_reg != COUNT_MAX);
  wire spill = ev_valid && acc_valid_reg && !take_acc && !match;

  always @(posedge clk) begin
    if (!rst_n) begin
      acc_valid_reg <= 1'b0;
    end else if (ev_valid) begin
      acc_valid_reg <= 1'b1;
    end else if (take_acc) begin
      acc_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (ev_valid) begin
      acc_flow_reg  <= ev_flow;
      acc_count_reg <= match ? acc_count_reg + 1'b1 : {{(COUNT_W - 1) {1'b0}}, 1'b1};
      acc_lost_reg  <= (match ? acc_lost_reg : {COUNT_W{1'b0}}) + {{(COUNT_W - 1) {1'b0}}, ev_lost};
    end
  end

  // ----------------------------------------------------------------------------
  // Spill FIFO
  // ----------------------------------------------------------------------------
  gsf_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (spill && !fifo_full),
      .push_data({acc_flow_reg, acc_count_reg, acc_lost_reg}),
      .full     (fifo_full),
      .pop      (take_fifo),
      .pop_data (fifo_head),
      .empty    (fifo_empty),
      .count    (fifo_count)
  );

  // ----------------------------------------------------------------------------
  // Producer backpressure
  // ----------------------------------------------------------------------------
  // The producer decides a pulse while ev_ready is high and raises it one
  // cycle later. Ready comes from a register, so two pulses decided earlier
  // can still spill after the count it was taken from, and it drops while
  // fewer than three entries are free.
  always @(posedge clk) begin
    if (!rst_n) begin
      ready_reg <= 1'b1;
    end else begin
      ready_reg <= (fifo_count <= ROOM_LIMIT[COUNT_FW-1:0]);
    end
  end

  assign ev_ready = ready_reg;
  assign overflow = spill && fifo_full;

endmodule
