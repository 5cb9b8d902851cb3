// ============================================================================
// gsf_secded_tb.sv
// Testbench for the SECDED encoder and decoder
// ============================================================================

module gsf_secded_tb;

  localparam WIDTHS = 7;

  wire    [WIDTHS-1:0] done;
  integer              errors[0:WIDTHS-1];

  gsf_secded_tb_unit #(
      .DATA_W(1)
  ) u_w1 (
      .done  (done[0]),
      .errors(errors[0])
  );

  gsf_secded_tb_unit #(
      .DATA_W(8)
  ) u_w8 (
      .done  (done[1]),
      .errors(errors[1])
  );

  gsf_secded_tb_unit #(
      .DATA_W(11)
  ) u_w11 (
      .done  (done[2]),
      .errors(errors[2])
  );

  gsf_secded_tb_unit #(
      .DATA_W(26)
  ) u_w26 (
      .done  (done[3]),
      .errors(errors[3])
  );

  gsf_secded_tb_unit #(
      .DATA_W(57)
  ) u_w57 (
      .done  (done[4]),
      .errors(errors[4])
  );

  gsf_secded_tb_unit #(
      .DATA_W(64)
  ) u_w64 (
      .done  (done[5]),
      .errors(errors[5])
  );

  gsf_secded_tb_unit #(
      .DATA_W(224)
  ) u_w224 (
      .done  (done[6]),
      .errors(errors[6])
  );

  integer index;
  integer total;

  initial begin
    fork
      begin
        wait (&done);
      end
      begin
        #10000000;
        $display("TEST FAIL gsf_secded_tb: watchdog");
        $finish;
      end
    join_any
    total = 0;
    for (index = 0; index < WIDTHS; index = index + 1) begin
      total = total + errors[index];
    end
    if (total == 0) begin
      $display("TEST PASS gsf_secded_tb");
    end else begin
      $display("TEST FAIL gsf_secded_tb: %0d check(s) failed", total);
    end
    $finish;
  end

endmodule
