// ============================================================================
// gsf_tb_axis_sink.sv
// AXI4-Stream packet sink with payload check
// ============================================================================

module gsf_tb_axis_sink #(
    parameter int          MAX_BYTES = 16384,
    parameter logic [31:0] SEED      = 32'h0000_0001
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic [31:0] payload_seed,
    input  logic [15:0] stall_permille,
    input  logic        m_axis_tvalid,
    output logic        m_axis_tready,
    input  logic [63:0] m_axis_tdata,
    input  logic [ 7:0] m_axis_tkeep,
    input  logic        m_axis_tlast,
    input  logic [ 5:0] m_axis_tid,
    input  logic [ 2:0] m_axis_tuser,
    output logic        packet_valid,
    output logic [31:0] packet_id,
    output logic [31:0] packet_length,
    output logic [ 5:0] packet_tid,
    output logic [ 2:0] packet_tuser,
    output logic        packet_ok,
    output logic [31:0] packet_errors,
    output logic [31:0] packet_bit_errors,
    output logic [63:0] bytes_out
);

  import gsf_tb_pkg::*;

  logic [ 7:0] data        [MAX_BYTES];
  int          length;
  int          beats;
  logic [ 5:0] first_tid;
  logic [ 2:0] first_tuser;
  logic        framing_ok;
  logic [31:0] rng;

  initial begin
    length = 0;
    beats = 0;
    framing_ok = 1'b1;
    rng = SEED;
    m_axis_tready = 1'b0;
    packet_valid = 1'b0;
    packet_id = 32'd0;
    packet_length = 32'd0;
    packet_tid = 6'd0;
    packet_tuser = 3'd0;
    packet_ok = 1'b0;
    packet_errors = 32'd0;
    packet_bit_errors = 32'd0;
    bytes_out = 64'd0;
  end

  function automatic logic keep_legal(input logic [7:0] keep, input logic last);
    if (!last) return keep == 8'hFF;
    return keep != 8'd0 && ((keep + 8'd1) & keep) == 8'd0;
  endfunction

  task automatic finish_packet();
    int          id;
    int          stated;
    int          bit_errors;
    logic        ok;
    logic [31:0] errors;
    ok = framing_ok;
    id = 0;
    stated = 0;
    bit_errors = 0;
    errors = packet_errors;
    if (length >= 6) begin
      id = {data[3], data[2], data[1], data[0]};
      stated = {data[5], data[4]};
    end
    if (stated != length) ok = 1'b0;

    // Payload bits in error, or all ones when the framing or length is wrong
    for (int index = 6; index < length && index < MAX_BYTES; index++)
      bit_errors += $countones(data[index] ^ payload_byte(id, length, index, payload_seed));
    if (bit_errors != 0) ok = 1'b0;
    if (!framing_ok || stated != length) bit_errors = -1;
    if (!ok) errors++;
    packet_valid <= 1'b1;
    packet_id <= 32'(id);
    packet_length <= 32'(length);
    packet_tid <= first_tid;
    packet_tuser <= first_tuser;
    packet_ok <= ok;
    packet_errors <= errors;
    packet_bit_errors <= 32'(bit_errors);
    length = 0;
    beats = 0;
    framing_ok = 1'b1;
  endtask

  always @(posedge clk) begin
    packet_valid <= 1'b0;
    if (!rst_n) begin
      length = 0;
      beats = 0;
      framing_ok = 1'b1;
      m_axis_tready <= 1'b0;
    end else begin
      if (m_axis_tvalid && m_axis_tready) begin
        if (beats == 0) begin
          first_tid   = m_axis_tid;
          first_tuser = m_axis_tuser;
        end else if (m_axis_tid != first_tid || m_axis_tuser != first_tuser) begin
          framing_ok = 1'b0;
        end
        if (!keep_legal(m_axis_tkeep, m_axis_tlast)) framing_ok = 1'b0;
        for (int lane = 0; lane < 8; lane++) begin
          if (m_axis_tkeep[lane]) begin
            if (length < MAX_BYTES) data[length] = m_axis_tdata[8*lane+:8];
            length++;
          end
        end
        bytes_out <= bytes_out + 64'($countones(m_axis_tkeep));
        beats++;
        if (m_axis_tlast) finish_packet();
      end
      rng = rand_next(rng);
      m_axis_tready <= stall_permille == 0 || (rng % 1000) >= stall_permille;
    end
  end

endmodule
