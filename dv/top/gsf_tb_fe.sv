// ============================================================================
// gsf_tb_fe.sv
// Fabric-element model for one plane
// ============================================================================
`include "gsf_defs.vh"

module gsf_tb_fe #(
    parameter int          PORTS      = 1,
    parameter logic [ 2:0] PLANE      = 3'd0,
    parameter logic [35:0] PORT_NODES = 36'd0,
    parameter int          QUEUE      = 2048,
    parameter int          HOLD       = 256,
    parameter int          INIT_OPEN  = 0,
    parameter logic [31:0] SEED       = 32'h0000_0001
) (
    input  logic                              clk,
    input  logic [                 PORTS-1:0] enable,
    input  logic [                 PORTS-1:0] rx_valid,
    input  logic [                 PORTS-1:0] rx_ctl,
    input  logic [              32*PORTS-1:0] rx_data,
    input  logic [                 PORTS-1:0] tx_ready,
    output logic [                 PORTS-1:0] tx_valid,
    output logic [                 PORTS-1:0] tx_ctl,
    output logic [              32*PORTS-1:0] tx_data,
    output logic [                 PORTS-1:0] link_up,
    input  logic [                 PORTS-1:0] corrupt_rx_pulse,
    input  logic [                 PORTS-1:0] corrupt_tx_pulse,
    input  logic [                 PORTS-1:0] corrupt_lcw_pulse,
    input  logic [              16*PORTS-1:0] corrupt_rx_permille,
    input  logic [              16*PORTS-1:0] corrupt_tx_permille,
    input  logic [                 PORTS-1:0] lose_nak_tx_pulse,
    input  logic [                 PORTS-1:0] lose_nak_rx_pulse,
    input  logic [                 PORTS-1:0] limit_hold,
    input  logic [                      63:0] hook_data,
    input  logic [                      63:0] hook_entry,
    output logic [                      63:0] hook_hits,
    output logic [                      31:0] hook_held,
    input  logic [                      31:0] ctrl_match,
    input  logic [                 PORTS-1:0] ctrl_discard,
    output logic [                 PORTS-1:0] ctrl_seen,
    output logic [                 PORTS-1:0] ctrl_discarded,
    output logic [gsf_tb_pkg::FC_W*PORTS-1:0] counters,
    output logic                              overflow
);

  import gsf_tb_pkg::*;

  logic   [     PORTS-1:0] cell_out_valid;
  logic   [ 512*PORTS-1:0] cell_out;
  logic   [     PORTS-1:0] cell_in_avail;
  logic   [ 512*PORTS-1:0] cell_in;
  logic   [     PORTS-1:0] cell_in_pop;
  logic   [FC_W*PORTS-1:0] port_counters;

  logic   [         511:0] queue          [PORTS*QUEUE];
  int                      head           [      PORTS];
  int                      fill           [      PORTS];
  logic   [          31:0] dropped        [      PORTS];

  // Cells taken aside by a delay hook, released in order
  logic   [         511:0] hold_frame     [       HOLD];
  int                      hold_target    [       HOLD];
  int                      hold_source    [       HOLD];
  longint                  hold_release   [       HOLD];
  int                      hold_head;
  int                      hold_fill;
  longint                  now;

  // Nodes played by the testbench, whose cells end at the plane
  logic   [          63:0] scripted_nodes;

  // ----------------------------------------------------------------------------
  // Ports
  // ----------------------------------------------------------------------------
  for (genvar port = 0; port < PORTS; port++) begin : g_port
    gsf_tb_fe_port #(
        .PLANE    (PLANE),
        .OWN_NODE (6'h3F),
        .INIT_OPEN(INIT_OPEN),
        .SEED     (SEED ^ (32'h0101_0101 * (port + 1)))
    ) u_port (
        .clk                (clk),
        .enable             (enable[port]),
        .rx_valid           (rx_valid[port]),
        .rx_ctl             (rx_ctl[port]),
        .rx_data            (rx_data[32*port+:32]),
        .tx_ready           (tx_ready[port]),
        .tx_valid           (tx_valid[port]),
        .tx_ctl             (tx_ctl[port]),
        .tx_data            (tx_data[32*port+:32]),
        .link_up            (link_up[port]),
        .cell_out_valid     (cell_out_valid[port]),
        .cell_out           (cell_out[512*port+:512]),
        .cell_in_avail      (cell_in_avail[port]),
        .cell_in            (cell_in[512*port+:512]),
        .cell_in_pop        (cell_in_pop[port]),
        .corrupt_rx_pulse   (corrupt_rx_pulse[port]),
        .corrupt_tx_pulse   (corrupt_tx_pulse[port]),
        .corrupt_lcw_pulse  (corrupt_lcw_pulse[port]),
        .corrupt_rx_permille(corrupt_rx_permille[16*port+:16]),
        .corrupt_tx_permille(corrupt_tx_permille[16*port+:16]),
        .lose_nak_tx_pulse  (lose_nak_tx_pulse[port]),
        .lose_nak_rx_pulse  (lose_nak_rx_pulse[port]),
        .limit_hold         (limit_hold[port]),
        .ctrl_match         (ctrl_match),
        .ctrl_discard       (ctrl_discard[port]),
        .ctrl_seen          (ctrl_seen[port]),
        .ctrl_discarded     (ctrl_discarded[port]),
        .counters           (port_counters[FC_W*port+:FC_W])
    );

    assign counters[FC_W*port+:32*FC_DROPPED] = port_counters[FC_W*port+:32*FC_DROPPED];
    assign counters[FC_W*port+32*FC_DROPPED+:32] = dropped[port];
  end

  // ----------------------------------------------------------------------------
  // Switching
  // ----------------------------------------------------------------------------
  initial begin
    overflow = 1'b0;
    scripted_nodes = 64'd0;
    hook_hits = 64'd0;
    hook_held = 32'd0;
    hold_head = 0;
    hold_fill = 0;
    now = 0;
    for (int port = 0; port < PORTS; port++) begin
      head[port] = 0;
      fill[port] = 0;
      dropped[port] = 32'd0;
    end
    cell_in_avail = '0;
    cell_in = '0;
  end

  function automatic int route(input logic [5:0] dest);
    for (int port = 0; port < PORTS; port++) begin
      if (PORT_NODES[6*port+:6] == dest) return port;
    end
    return -1;
  endfunction

  task automatic enqueue(input logic [511:0] frame, input int source, input int target);
    if (target < 0 || !link_up[target]) begin
      $display("fe: plane %0d: cycle %0d: cell from port %0d to node %0d dropped, %0s (delimiter 0x%02h, class or opcode %0d)",
               PLANE, now, source, frame[`GSF_HDR_DEST],
               target < 0 ? "no port for that node" : "its link is not up", frame[`GSF_HDR_DELIM],
               frame[`GSF_HDR_CLASS]);
      dropped[source] = dropped[source] + 32'd1;
    end else if (fill[target] == QUEUE) begin
      overflow <= 1'b1;
      dropped[source] = dropped[source] + 32'd1;
    end else begin
      queue[target*QUEUE+(head[target]+fill[target])%QUEUE] = frame;
      fill[target]++;
    end
  endtask

  task automatic hold(input logic [511:0] frame, input int source, input int target,
                      input logic [15:0] delay);
    int index;
    if (hold_fill == HOLD) begin
      overflow <= 1'b1;
      dropped[source] = dropped[source] + 32'd1;
      return;
    end
    index = (hold_head + hold_fill) % HOLD;
    hold_frame[index] = frame;
    hold_target[index] = target;
    hold_source[index] = source;
    hold_release[index] = now + longint'(delay);
    hold_fill++;
  endtask

  // ----------------------------------------------------------------------------
  // Hooks
  // ----------------------------------------------------------------------------
  function automatic logic hook_data_match(input logic [511:0] frame);
    return frame[`GSF_HDR_DELIM] == `GSF_K_DATA &&
        frame[`GSF_HDR_SRC] == hook_data[HOOK_SOURCE_LSB+:6] &&
        frame[`GSF_HDR_DEST] == hook_data[HOOK_DEST_LSB+:6] &&
        frame[`GSF_HDR_CLASS] == hook_data[HOOK_CLASS_LSB+:3] &&
        (frame[41] || !hook_data[HOOK_LAST_BIT]);
  endfunction

  function automatic logic hook_entry_match(input logic [511:0] frame, input int entry);
    logic [31:0] word;
    word = frame[64+32*entry+:32];
    return frame[`GSF_HDR_DELIM] == `GSF_K_CTRL &&
        frame[`GSF_HDR_SRC] == hook_entry[HOOK_SOURCE_LSB+:6] &&
        frame[`GSF_HDR_DEST] == hook_entry[HOOK_DEST_LSB+:6] &&
        entry <= int'(frame[`GSF_HDR_BCNT]) &&
        word[`GSF_ENT_TYPE] == hook_entry[HOOK_TYPE_LSB+:3] &&
        word[`GSF_ENT_CLASS] == hook_entry[HOOK_CLASS_LSB+:3];
  endfunction

  // Forward is cleared when the hook drops or holds the cell
  task automatic apply_hooks(inout logic [511:0] frame, input int source, input int target,
                             output logic forward);
    logic matched;
    int   mode;
    forward = 1'b1;

    mode = int'(hook_data[HOOK_MODE_LSB+:2]);
    if (mode != HOOK_OFF && hook_data_match(frame)) begin
      hook_hits[31:0] = hook_hits[31:0] + 32'd1;
      if (mode == HOOK_DROP) begin
        dropped[source] = dropped[source] + 32'd1;
        forward = 1'b0;
      end else if (mode == HOOK_DELAY) begin
        hold(frame, source, target, hook_data[HOOK_DELAY_LSB+:16]);
        forward = 1'b0;
      end
      return;
    end

    // A dropped entry becomes an empty entry, and the cell goes on
    mode = int'(hook_entry[HOOK_MODE_LSB+:2]);
    if (mode == HOOK_OFF) return;
    matched = 1'b0;
    for (int entry = 1; entry <= 13; entry++) begin
      if (hook_entry_match(frame, entry)) begin
        matched = 1'b1;
        hook_hits[63:32] = hook_hits[63:32] + 32'd1;
        if (mode == HOOK_DROP) frame[64+32*entry+:32] = 32'd0;
      end
    end
    if (matched && mode == HOOK_DELAY) begin
      hold(frame, source, target, hook_entry[HOOK_DELAY_LSB+:16]);
      forward = 1'b0;
    end
  endtask

  always @(posedge clk) begin
    logic [511:0] frame;
    int           target;
    logic         forward;

    now++;
    for (int port = 0; port < PORTS; port++) begin
      if (cell_in_pop[port] && fill[port] > 0) begin
        head[port] = (head[port] + 1) % QUEUE;
        fill[port]--;
      end
    end

    while (hold_fill > 0 && hold_release[hold_head] <= now) begin
      enqueue(hold_frame[hold_head], hold_source[hold_head], hold_target[hold_head]);
      hold_head = (hold_head + 1) % HOLD;
      hold_fill--;
    end

    for (int port = 0; port < PORTS; port++) begin
      if (cell_out_valid[port]) begin
        frame  = cell_out[512*port+:512];
        target = route(frame[`GSF_HDR_DEST]);
        apply_hooks(frame, port, target, forward);
        if (target < 0 && scripted_nodes[frame[`GSF_HDR_DEST]]) forward = 1'b0;
        if (forward) enqueue(frame, port, target);
      end
    end
    hook_held = 32'(hold_fill);

    for (int port = 0; port < PORTS; port++) begin
      if (!link_up[port] && fill[port] > 0) begin
        dropped[port] = dropped[port] + 32'(fill[port]);
        fill[port] = 0;
      end
      cell_in_avail[port] <= fill[port] > 0;
      cell_in[512*port+:512] <= queue[port*QUEUE+head[port]];
    end
  end

endmodule
