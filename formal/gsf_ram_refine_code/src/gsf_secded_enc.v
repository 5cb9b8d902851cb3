// ============================================================================
// gsf_secded_enc.v
// Extended Hamming SECDED encoder
// ============================================================================

`include "gsf_defs.vh"

// Code word layout: data in [DATA_W-1:0], Hamming check bits above it, and
// the overall parity bit in the top bit. Check bit j covers every Hamming
// position with bit j set, with data bits filling the non-power-of-two
// positions from 3 upwards.
module gsf_secded_enc #(
    parameter DATA_W = 32
) (
    input wire [DATA_W-1:0] data,
    output wire [`GSF_ECC_W(DATA_W)-1:0] code
);

  localparam CODE_W = `GSF_ECC_W(DATA_W);
  localparam CHECK_W = CODE_W - DATA_W - 1;

  // ----------------------------------------------------------------------------
  // Check bit coverage
  // ----------------------------------------------------------------------------
  function [DATA_W-1:0] check_mask;
    input integer check_index;
    integer position;
    integer data_index;
    begin
      check_mask = {DATA_W{1'b0}};
      data_index = 0;
      for (position = 3; data_index < DATA_W; position = position + 1) begin
        if ((position & (position - 1)) != 0) begin
          if ((position & (1 << check_index)) != 0) begin
            check_mask[data_index] = 1'b1;
          end
          data_index = data_index + 1;
        end
      end
    end
  endfunction

  wire [CHECK_W-1:0] check;

  genvar j;
  generate
    for (j = 0; j < CHECK_W; j = j + 1) begin : gen_check
      localparam [DATA_W-1:0] MASK = check_mask(j);
      assign check[j] = ^(data & MASK);
    end
  endgenerate

  assign code = {^{check, data}, check, data};

endmodule
