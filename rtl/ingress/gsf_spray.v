// ============================================================================
// gsf_spray.v
// Soonest-start link choice for every cell
// ============================================================================
`include "gsf_defs.vh"

module gsf_spray #(
    parameter NODES      = 16,
    parameter LINKS      = 4
) (
    input  wire                        clk,
    input  wire                        rst_n,

    // Link admission and reachability
    input  wire [LINKS-1:0]            link_admit,
    input  wire [NODES*`GSF_MASK_W-1:0] peer_mask,

    // Data cells from the scheduler
    input  wire                        s_data_valid,
    output wire                        s_data_ready,
    input  wire [`GSF_IDESC_W-1:0]     s_data_desc,

    // Control cells from the peer controller
    input  wire                        s_ctrl_valid,
    output wire                        s_ctrl_ready,
    input  wire [`GSF_IDESC_W-1:0]     s_ctrl_desc,

    // Descriptors handed back by a failed link
    input  wire                        s_back_valid,
    output wire                        s_back_ready,
    input  wire [`GSF_IDESC_W-1:0]     s_back_desc,

    // Link transmitters
    output wire [LINKS-1:0]            m_tx_valid,
    input  wire [LINKS-1:0]            m_tx_ready,
    output wire [`GSF_IDESC_W-1:0]     m_tx_desc,
    input  wire [LINKS*5-1:0]          tx_start_wait,

    // Destinations with no usable plane
    output wire [NODES-1:0]            dest_unreachable
);

  assign s_data_ready = 1'b0;
  assign s_ctrl_ready = 1'b0;
  assign s_back_ready = 1'b0;
  assign m_tx_valid = {(LINKS-1 + 1){1'b0}};
  assign m_tx_desc = {(`GSF_IDESC_W-1 + 1){1'b0}};
  assign dest_unreachable = {(NODES-1 + 1){1'b0}};

endmodule
