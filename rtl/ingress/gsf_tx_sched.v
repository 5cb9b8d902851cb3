// ============================================================================
// gsf_tx_sched.v
// Transmit scheduler: strict priority, DWRR, round-robin
// ============================================================================
`include "gsf_defs.vh"

module gsf_tx_sched #(
    parameter NODES      = 16,
    parameter CLASSES    = 4,
    parameter VOQ_W      = $clog2(NODES * CLASSES)
) (
    input  wire                        clk,
    input  wire                        rst_n,

    // Configuration
    input  wire                        cfg_enable,
    input  wire [`GSF_CLASS_W-1:0]     cfg_strict_level,
    input  wire [CLASSES*8-1:0]        cfg_quantum,

    // Eligibility events
    input  wire                        ne_valid,
    input  wire [VOQ_W-1:0]            ne_voq,
    input  wire                        bal_valid,
    input  wire [VOQ_W-1:0]            bal_voq,
    input  wire [NODES-1:0]            dest_blocked,

    // Dequeue to the VOQ manager
    output wire                        deq_valid,
    output wire [VOQ_W-1:0]            deq_voq,
    input  wire                        deq_cnt_valid,
    input  wire [VOQ_W-1:0]            deq_cnt_voq,
    input  wire                        deq_cnt_more,
    input  wire                        deq_rsp_valid,
    input  wire [`GSF_SLOT_W-1:0]      deq_rsp_slot,
    input  wire [`GSF_POS_W-1:0]       deq_rsp_pos,
    input  wire [`GSF_BCNT_W-1:0]      deq_rsp_bcnt,
    input  wire [`GSF_CRC16_W-1:0]     deq_rsp_crc,

    // Dequeue to the credit table
    output wire                        cdq_valid,
    output wire [VOQ_W-1:0]            cdq_voq,
    input  wire                        cdq_rsp_valid,
    input  wire [VOQ_W-1:0]            cdq_rsp_voq,
    input  wire [`GSF_FSEQ_W-1:0]      cdq_rsp_fseq,
    input  wire                        cdq_rsp_more,

    // Cell descriptors to the spray unit
    output wire                        m_desc_valid,
    input  wire                        m_desc_ready,
    output wire [`GSF_IDESC_W-1:0]     m_desc
);

  assign deq_valid = 1'b0;
  assign deq_voq = {(VOQ_W-1 + 1){1'b0}};
  assign cdq_valid = 1'b0;
  assign cdq_voq = {(VOQ_W-1 + 1){1'b0}};
  assign m_desc_valid = 1'b0;
  assign m_desc = {(`GSF_IDESC_W-1 + 1){1'b0}};

endmodule
