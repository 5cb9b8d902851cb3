// ============================================================================
// gsf_secded_tb_unit.sv
// SECDED encoder and decoder checks at one width
// ============================================================================

`include "gsf_defs.vh"

module gsf_secded_tb_unit #(
    parameter DATA_W = 32,
    parameter WORDS  = 8,
    parameter PAIRS  = 3000
) (
    output reg     done,
    output integer errors
);

  localparam CODE_W = `GSF_ECC_W(DATA_W);

  reg  [DATA_W-1:0] data;
  wire [CODE_W-1:0] code;
  reg  [CODE_W-1:0] corrupted;
  wire [DATA_W-1:0] decoded;
  wire              err_single;
  wire              err_double;

  gsf_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data(data),
      .code(code)
  );

  gsf_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .code      (corrupted),
      .data      (decoded),
      .err_single(err_single),
      .err_double(err_double)
  );

  task report;
    input [8*40-1:0] message;
    begin
      errors = errors + 1;
      if (errors <= 5) begin
        $display("ERROR width %0d: %0s, data %h code %h", DATA_W, message, data, corrupted);
      end
    end
  endtask

  function [DATA_W-1:0] random_data;
    input integer unused;
    reg [255:0] bits;
    integer chunk;
    begin
      bits = 256'd0;
      for (chunk = 0; chunk < 8; chunk = chunk + 1) begin
        bits = {bits[223:0], $urandom};
      end
      random_data = bits[DATA_W-1:0];
    end
  endfunction

  integer word;
  integer first;
  integer second;
  integer pair;
  reg     all_pairs;

  // Every single flip, then every pair of flips where the code is short
  // and a random sample of pairs otherwise
  initial begin
    done = 1'b0;
    errors = 0;
    all_pairs = CODE_W * (CODE_W - 1) / 2 <= PAIRS;
    for (word = 0; word < WORDS; word = word + 1) begin
      case (word)
        0:       data = {DATA_W{1'b0}};
        1:       data = {DATA_W{1'b1}};
        default: data = random_data(0);
      endcase
      #1;
      corrupted = code;
      #1;
      if (err_single || err_double) report("flag on clean word");
      if (decoded !== data) report("clean word changed");
      if (code[DATA_W-1:0] !== data) report("data not in clear");

      for (first = 0; first < CODE_W; first = first + 1) begin
        corrupted = code;
        corrupted[first] = ~corrupted[first];
        #1;
        if (!err_single || err_double) report("single flip flags");
        if (decoded !== data) report("single flip not corrected");
      end

      if (all_pairs) begin
        for (first = 0; first < CODE_W; first = first + 1) begin
          for (second = first + 1; second < CODE_W; second = second + 1) begin
            corrupted = code;
            corrupted[first] = ~corrupted[first];
            corrupted[second] = ~corrupted[second];
            #1;
            if (err_single || !err_double) report("double flip flags");
          end
        end
      end else begin
        for (pair = 0; pair < PAIRS; pair = pair + 1) begin
          first = $urandom % CODE_W;
          second = (first + 1 + $urandom % (CODE_W - 1)) % CODE_W;
          corrupted = code;
          corrupted[first] = ~corrupted[first];
          corrupted[second] = ~corrupted[second];
          #1;
          if (err_single || !err_double) report("double flip flags");
        end
      end
    end
    done = 1'b1;
  end

endmodule
