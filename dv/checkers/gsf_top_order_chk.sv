// ============================================================================
// gsf_top_order_chk.sv
// Per-flow release order and resequencing latency
// ============================================================================
`include "gsf_defs.vh"

module gsf_top_order_chk #(
    parameter NODES      = 16,
    parameter CLASSES    = 4,
    parameter LINKS      = 4,
    parameter HISTOGRAM  = 1024
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic [             LINKS-1:0] s_data_valid,
    input logic [             LINKS-1:0] s_data_ready,
    input logic [LINKS*`GSF_EDESC_W-1:0] s_data_desc,
    input logic                          m_rel_valid,
    input logic                          m_rel_ready,
    input logic [      `GSF_RDESC_W-1:0] m_rel_desc
);

  localparam int FLOWS = NODES * CLASSES;
  localparam int SLOTS = 1 << `GSF_SLOT_W;

  // ----------------------------------------------------------------------------
  // State per slot and per flow
  // ----------------------------------------------------------------------------
  logic                           slot_held   [    SLOTS];
  int                             slot_flow   [    SLOTS];
  logic   [     `GSF_FSEQ_W-1:0] slot_seq    [    SLOTS];
  longint                         slot_time   [    SLOTS];
  logic                           flow_known  [    FLOWS];
  logic   [     `GSF_FSEQ_W-1:0] flow_next   [    FLOWS];

  // Read by the testbench
  longint                         cycle;
  int                             released;
  int                             lost_markers;
  int                             violations;
  int                             latency_histogram[HISTOGRAM];

  initial begin
    cycle = 0;
    released = 0;
    lost_markers = 0;
    violations = 0;
    for (int index = 0; index < HISTOGRAM; index++) latency_histogram[index] = 0;
  end

  function automatic int flow_index(input logic [`GSF_NODE_W-1:0] source,
                                    input logic [`GSF_CLASS_W-1:0] class_index);
    return int'(source) * CLASSES + int'(class_index);
  endfunction

  // ----------------------------------------------------------------------------
  // Arrivals and releases
  // ----------------------------------------------------------------------------
  always @(posedge clk) begin
    logic [`GSF_EDESC_W-1:0] arrival;
    logic [ `GSF_SLOT_W-1:0] slot;
    int                      flow;
    longint                  latency;

    cycle++;
    if (!rst_n) begin
      for (int index = 0; index < SLOTS; index++) slot_held[index] = 1'b0;
      for (int index = 0; index < FLOWS; index++) flow_known[index] = 1'b0;
    end else begin

      // Hand-offs from the link receivers
      for (int link = 0; link < LINKS; link++) begin
        if (s_data_valid[link] && s_data_ready[link]) begin
          arrival = s_data_desc[link*`GSF_EDESC_W+:`GSF_EDESC_W];
          slot = arrival[`GSF_ED_SLOT];
          slot_held[slot] = 1'b1;
          slot_flow[slot] = flow_index(arrival[`GSF_ED_SRC], arrival[`GSF_ED_CLASS]);
          slot_seq[slot] = arrival[`GSF_ED_FSEQ];
          slot_time[slot] = cycle;
        end
      end

      // Releases
      if (m_rel_valid && m_rel_ready) begin
        flow = flow_index(m_rel_desc[`GSF_RD_SRC], m_rel_desc[`GSF_RD_CLASS]);
        slot = m_rel_desc[`GSF_RD_SLOT];
        if (flow >= FLOWS || m_rel_desc[`GSF_RD_CLASS] >= CLASSES) begin
          violations++;
          $error("gsf_top_order_chk: cycle %0d release for source %0d class %0d outside the build",
                 cycle, m_rel_desc[`GSF_RD_SRC], m_rel_desc[`GSF_RD_CLASS]);
        end else if (m_rel_desc[`GSF_RD_LOST]) begin
          lost_markers++;
          if (lost_markers <= 20)
            $display("gsf_top_order_chk: cycle %0d lost marker, source %0d class %0d sequence %0d",
                     cycle, m_rel_desc[`GSF_RD_SRC], m_rel_desc[`GSF_RD_CLASS], flow_next[flow]);
          if (flow_known[flow]) flow_next[flow] = flow_next[flow] + 1'b1;
        end else if (!slot_held[slot] || slot_flow[slot] != flow) begin
          violations++;
          $error("gsf_top_order_chk: cycle %0d release of slot %0d for source %0d class %0d, %0s",
                 cycle, slot, m_rel_desc[`GSF_RD_SRC], m_rel_desc[`GSF_RD_CLASS],
                 slot_held[slot] ? "which arrived for another flow" : "which holds no arrival");
        end else begin
          released++;
          if (flow_known[flow] && slot_seq[slot] != flow_next[flow]) begin
            violations++;
            $error("gsf_top_order_chk: cycle %0d source %0d class %0d released sequence %0d, expected %0d",
                   cycle, m_rel_desc[`GSF_RD_SRC], m_rel_desc[`GSF_RD_CLASS], slot_seq[slot],
                   flow_next[flow]);
          end
          flow_known[flow] = 1'b1;
          flow_next[flow]  = slot_seq[slot] + 1'b1;
          latency = cycle - slot_time[slot];
          latency_histogram[latency < HISTOGRAM ? int'(latency) : HISTOGRAM-1]++;
          slot_held[slot] = 1'b0;
        end
      end
    end
  end

endmodule
