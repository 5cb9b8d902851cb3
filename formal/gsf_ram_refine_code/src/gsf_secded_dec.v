// ============================================================================
// gsf_secded_dec.v
// Extended Hamming SECDED decoder
// ============================================================================

`include "gsf_defs.vh"

// Same layout as gsf_secded_enc. A syndrome that points past the last
// Hamming position can only come from three or more flips and is reported
// as uncorrectable.
module gsf_secded_dec #(
    parameter DATA_W = 32
) (
    input  wire [`GSF_ECC_W(DATA_W)-1:0] code,
    output wire [            DATA_W-1:0] data,
    output wire [`GSF_ECC_W(DATA_W)-1:0] code_fixed,
    output wire                          err_single,
    output wire                          err_double
);

  localparam CODE_W = `GSF_ECC_W(DATA_W);
  localparam CHECK_W = CODE_W - DATA_W - 1;
  localparam integer HAMMING_N = DATA_W + CHECK_W;

  // ----------------------------------------------------------------------------
  // Position tables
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

  function [CHECK_W-1:0] data_position;
    input integer data_index;
    integer position;
    integer count;
    begin
      data_position = {CHECK_W{1'b0}};
      count = 0;
      for (position = 3; count <= data_index; position = position + 1) begin
        if ((position & (position - 1)) != 0) begin
          if (count == data_index) begin
            data_position = position[CHECK_W-1:0];
          end
          count = count + 1;
        end
      end
    end
  endfunction

  // ----------------------------------------------------------------------------
  // Syndrome and parity
  // ----------------------------------------------------------------------------
  wire [ DATA_W-1:0] data_in = code[DATA_W-1:0];
  wire [CHECK_W-1:0] check_in = code[HAMMING_N-1:DATA_W];
  wire [CHECK_W-1:0] syndrome;
  wire               parity = ^code;

  genvar j;
  generate
    for (j = 0; j < CHECK_W; j = j + 1) begin : gen_syndrome
      localparam [DATA_W-1:0] MASK = check_mask(j);
      assign syndrome[j] = (^(data_in & MASK)) ^ check_in[j];
    end
  endgenerate

  // ----------------------------------------------------------------------------
  // Correction
  // ----------------------------------------------------------------------------
  genvar i;
  generate
    for (i = 0; i < DATA_W; i = i + 1) begin : gen_correct
      localparam [CHECK_W-1:0] POSITION = data_position(i);
      assign data[i] = data_in[i] ^ (parity && (syndrome == POSITION));
    end
  endgenerate

  // Code word with the one flipped bit put back, check and parity bits
  // included, so a corrected word can be written back without encoding
  genvar k;
  generate
    for (k = 0; k < CHECK_W; k = k + 1) begin : gen_check_fix
      localparam [CHECK_W-1:0] POSITION = 1 << k;
      assign code_fixed[DATA_W+k] = check_in[k] ^ (parity && (syndrome == POSITION));
    end
  endgenerate

  assign code_fixed[DATA_W-1:0] = data;
  assign code_fixed[CODE_W-1]   = code[CODE_W-1] ^ (parity && (syndrome == {CHECK_W{1'b0}}));

  // A full-length code has no syndrome past its last position
  wire syndrome_valid;

  generate
    if (HAMMING_N == (1 << CHECK_W) - 1) begin : gen_full_length
      assign syndrome_valid = 1'b1;
    end else begin : gen_shortened
      assign syndrome_valid = (syndrome <= HAMMING_N[CHECK_W-1:0]);
    end
  endgenerate

  assign err_single = parity && syndrome_valid;
  assign err_double = (syndrome != {CHECK_W{1'b0}}) && !(parity && syndrome_valid);

endmodule
