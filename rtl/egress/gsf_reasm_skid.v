// ============================================================================
// gsf_reasm_skid.v
// Packet output skid buffer
// ============================================================================

// The output and the ready toward the beat logic both come from flops, so
// m_axis_tready reaches registers only.
module gsf_reasm_skid #(
    parameter WIDTH = 82
) (
    input wire clk,
    input wire rst_n,

    input  wire             s_valid,
    output wire             s_ready,
    output wire             s_ready_next,
    input  wire [WIDTH-1:0] s_data,

    output wire             m_valid,
    input  wire             m_ready,
    output wire [WIDTH-1:0] m_data
);

  reg              out_valid_reg;
  reg  [WIDTH-1:0] out_data_reg;
  reg              skid_valid_reg;
  reg  [WIDTH-1:0] skid_data_reg;

  wire             take = s_valid && !skid_valid_reg;
  wire             out_open = !out_valid_reg || m_ready;

  // ----------------------------------------------------------------------------
  // Valid flags
  // ----------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg  <= 1'b0;
      skid_valid_reg <= 1'b0;
    end else if (out_open) begin
      out_valid_reg  <= skid_valid_reg || take;
      skid_valid_reg <= 1'b0;
    end else if (take) begin
      skid_valid_reg <= 1'b1;
    end
  end

  // ----------------------------------------------------------------------------
  // Data
  // ----------------------------------------------------------------------------
  // The output word is reset because it carries m_axis_tlast
  always @(posedge clk) begin
    if (!rst_n) begin
      out_data_reg <= {WIDTH{1'b0}};
    end else if (out_open && (skid_valid_reg || take)) begin
      out_data_reg <= skid_valid_reg ? skid_data_reg : s_data;
    end
  end

  always @(posedge clk) begin
    if (!out_open && take) begin
      skid_data_reg <= s_data;
    end
  end

  assign s_ready = !skid_valid_reg;

  // Ready of the next cycle, for a sender that decides a cycle ahead
  assign s_ready_next = out_open || (!skid_valid_reg && !s_valid);
  assign m_valid = out_valid_reg;
  assign m_data = out_data_reg;

endmodule
