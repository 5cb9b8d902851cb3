// ============================================================================
// gsf_crc32.v
// Parallel CRC-32 update, Ethernet polynomial
// ============================================================================

// Reflected CRC, data bit 0 first. Init and final XOR are left to the caller.
module gsf_crc32 #(
    parameter DATA_W = 32
) (
    input wire [32-1:0] crc_in,
    input wire [DATA_W-1:0] data,
    output reg [32-1:0] crc_out
);

  localparam CRC_W = 32;
  localparam [CRC_W-1:0] POLY_REFLECTED = 32'hEDB88320;

  integer index;
  reg     feedback;

  always @(*) begin
    crc_out = crc_in;
    for (index = 0; index < DATA_W; index = index + 1) begin
      feedback = crc_out[0] ^ data[index];
      crc_out  = crc_out >> 1;
      if (feedback) begin
        crc_out = crc_out ^ POLY_REFLECTED;
      end
    end
  end

endmodule
