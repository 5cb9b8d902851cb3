// ============================================================================
// gsf_crc16.v
// Parallel CRC-16 update, polynomial 0x1021
// ============================================================================

// Reflected CRC, data bit 0 first. Init and final XOR are left to the caller.
module gsf_crc16 #(
    parameter DATA_W = 32
) (
    input  wire [    16-1:0] crc_in,
    input  wire [DATA_W-1:0] data,
    output wire [    16-1:0] crc_out
);

  localparam CRC_W = 16;
  localparam TERM_W = CRC_W + DATA_W;
  localparam [CRC_W-1:0] POLY_REFLECTED = 16'h8408;

  // ----------------------------------------------------------------------------
  // Term masks
  // ----------------------------------------------------------------------------
  // The serial update is run once at elaboration on masks instead of bits.
  // Row r of the result lists the terms of {data, crc_in} whose XOR is
  // output bit r, so the netlist holds one XOR tree per bit and no chain.
  function [CRC_W*TERM_W-1:0] term_masks;
    input [CRC_W-1:0] poly;
    reg     [CRC_W*TERM_W-1:0] rows;
    reg     [      TERM_W-1:0] feedback;
    integer                    step;
    integer                    row;
    begin
      for (row = 0; row < CRC_W; row = row + 1) begin
        rows[row*TERM_W+:TERM_W] = {TERM_W{1'b0}};
        rows[row*TERM_W+row] = 1'b1;
      end

      for (step = 0; step < DATA_W; step = step + 1) begin
        feedback = rows[TERM_W-1:0];
        feedback[CRC_W+step] = !feedback[CRC_W+step];
        rows = rows >> TERM_W;
        for (row = 0; row < CRC_W; row = row + 1) begin
          if (poly[row]) begin
            rows[row*TERM_W+:TERM_W] = rows[row*TERM_W+:TERM_W] ^ feedback;
          end
        end
      end
      term_masks = rows;
    end
  endfunction

  localparam [CRC_W*TERM_W-1:0] MASKS = term_masks(POLY_REFLECTED);

  // ----------------------------------------------------------------------------
  // XOR trees
  // ----------------------------------------------------------------------------
  wire [TERM_W-1:0] terms;

  assign terms = {data, crc_in};

  genvar row;
  generate
    for (row = 0; row < CRC_W; row = row + 1) begin : gen_row
      assign crc_out[row] = ^(terms & MASKS[row*TERM_W+:TERM_W]);
    end
  endgenerate

endmodule
