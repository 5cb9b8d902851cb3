// ============================================================================
// gsf_secded_fv.sv
// SECDED decode of a clean or singly flipped code word
// ============================================================================
`include "gsf_defs.vh"

module gsf_secded_fv (
    input wire         clk,
    input wire [85:0] env_word,
    input wire [ 6:0] env_flip,
    input wire        env_flipped
);

  // Data widths of the resequencer RAMs (end, ready, timer and window, flow)
  localparam integer WIDTHS = 4;
  localparam [WIDTHS*8-1:0] WIDTH_LIST = {8'd86, 8'd19, 8'd14, 8'd11};

  wire [WIDTHS-1:0] clean;
  wire [WIDTHS-1:0] repaired;

  genvar index;
  generate
    for (index = 0; index < WIDTHS; index = index + 1) begin : gen_width
      localparam integer DATA_W = WIDTH_LIST[index*8+:8];
      localparam integer CODE_W = `GSF_ECC_W(DATA_W);

      wire [DATA_W-1:0] word = env_word[DATA_W-1:0];
      wire [CODE_W-1:0] code;
      wire [CODE_W-1:0] flip = (env_flipped && (env_flip < CODE_W)) ?
          ({{(CODE_W - 1) {1'b0}}, 1'b1} << env_flip) : {CODE_W{1'b0}};
      wire [CODE_W-1:0] stored = code ^ flip;
      wire [DATA_W-1:0] data;
      wire [CODE_W-1:0] fixed;
      wire              single;
      wire              double;

      gsf_secded_enc #(
          .DATA_W(DATA_W)
      ) u_enc (
          .data(word),
          .code(code)
      );

      gsf_secded_dec #(
          .DATA_W(DATA_W)
      ) u_dec (
          .code      (stored),
          .data      (data),
          .code_fixed(fixed),
          .err_single(single),
          .err_double(double)
      );

      // A clean word decodes without error, and one flipped bit is
      // reported as single and put back in both the data and the code word
      assign clean[index]    = (flip != {CODE_W{1'b0}}) || ((data == word) && !single && !double);
      assign repaired[index] = (fixed == code) && (data == word) && !double
                             && (single == (flip != {CODE_W{1'b0}}));
    end
  endgenerate

  always @(*) begin
    assert (&clean);
    assert (&repaired);
  end

endmodule
