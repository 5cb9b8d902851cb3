// ============================================================================
// gsf_secded_fv.sv
// SECDED decode of a clean code word
// ============================================================================
`include "gsf_defs.vh"

module gsf_secded_fv (
    input wire        clk,
    input wire [85:0] env_word
);

  // Data widths of the resequencer RAMs (end, ready, timer and window, flow)
  localparam integer WIDTHS = 4;
  localparam [WIDTHS*8-1:0] WIDTH_LIST = {8'd86, 8'd19, 8'd14, 8'd11};

  wire [WIDTHS-1:0] clean;

  genvar index;
  generate
    for (index = 0; index < WIDTHS; index = index + 1) begin : gen_width
      localparam integer DATA_W = WIDTH_LIST[index*8+:8];

      wire [            DATA_W-1:0] word = env_word[DATA_W-1:0];
      wire [`GSF_ECC_W(DATA_W)-1:0] code;
      wire [            DATA_W-1:0] data;
      wire                          single;
      wire                          double;

      gsf_secded_enc #(
          .DATA_W(DATA_W)
      ) u_enc (
          .data(word),
          .code(code)
      );

      gsf_secded_dec #(
          .DATA_W(DATA_W)
      ) u_dec (
          .code      (code),
          .data      (data),
          .err_single(single),
          .err_double(double)
      );

      assign clean[index] = (data == word) && !single && !double;
    end
  endgenerate

  always @(*) begin
    assert (&clean);
  end

endmodule
