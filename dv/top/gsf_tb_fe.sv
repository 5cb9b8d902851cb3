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
    input  logic [                      31:0] ctrl_match,
    input  logic [                 PORTS-1:0] ctrl_discard,
    output logic [                 PORTS-1:0] ctrl_seen,
    output logic [                 PORTS-1:0] ctrl_discarded,
    output logic [gsf_tb_pkg::FC_W*PORTS-1:0] counters,
    output logic                              overflow
);

  import gsf_tb_pkg::*;

  logic [     PORTS-1:0] cell_out_valid;
  logic [ 512*PORTS-1:0] cell_out;
  logic [     PORTS-1:0] cell_in_avail;
  logic [ 512*PORTS-1:0] cell_in;
  logic [     PORTS-1:0] cell_in_pop;
  logic [FC_W*PORTS-1:0] port_counters;

  logic [         511:0] queue          [PORTS*QUEUE];
  int                    head           [      PORTS];
  int                    fill           [      PORTS];
  logic [          31:0] dropped        [      PORTS];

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

  always @(posedge clk) begin
    logic [511:0] frame;
    int           target;

    for (int port = 0; port < PORTS; port++) begin
      if (cell_in_pop[port] && fill[port] > 0) begin
        head[port] = (head[port] + 1) % QUEUE;
        fill[port]--;
      end
    end

    for (int port = 0; port < PORTS; port++) begin
      if (cell_out_valid[port]) begin
        frame  = cell_out[512*port+:512];
        target = route(frame[`GSF_HDR_DEST]);
        if (target < 0 || !link_up[target]) begin
          dropped[port] = dropped[port] + 32'd1;
        end else if (fill[target] == QUEUE) begin
          overflow <= 1'b1;
          dropped[port] = dropped[port] + 32'd1;
        end else begin
          queue[target*QUEUE+(head[target]+fill[target])%QUEUE] = frame;
          fill[target]++;
        end
      end
    end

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
