// ============================================================================
// gsf_rr_arb_tb.sv
// Testbench for gsf_rr_arb against a reference pointer
// ============================================================================

module gsf_rr_arb_tb;

  localparam N = 6;
  localparam IDX_W = $clog2(N);
  localparam CYCLES = 50000;

  reg              clk;
  reg              rst_n;
  reg  [    N-1:0] req;
  wire [    N-1:0] grant;
  wire [IDX_W-1:0] grant_idx;
  reg              accept;

  gsf_rr_arb #(
      .N(N)
  ) u_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (req),
      .grant    (grant),
      .grant_idx(grant_idx),
      .accept   (accept)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ----------------------------------------------------------------------------
  // Reference
  // ----------------------------------------------------------------------------
  integer pointer;
  integer expected;
  integer step;
  integer candidate;
  integer failures;
  integer cycle;
  integer density;
  integer wins      [0:N-1];
  integer index;

  task fail;
    input [8*40-1:0] message;
    begin
      failures = failures + 1;
      if (failures <= 10) begin
        $display("ERROR cycle %0d: %0s req %b grant %b", cycle, message, req, grant);
      end
    end
  endtask

  initial begin
    failures = 0;
    pointer  = 0;
    rst_n    = 1'b0;
    req      = {N{1'b0}};
    accept   = 1'b0;
    for (index = 0; index < N; index = index + 1) begin
      wins[index] = 0;
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (cycle = 0; cycle < CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      if (cycle % 2000 == 0) begin
        density = $urandom % 100;
      end
      for (index = 0; index < N; index = index + 1) begin
        req[index] = ($urandom % 100) < density;
      end
      if (cycle >= CYCLES / 2) begin
        req = {N{1'b1}};
      end
      accept = ($urandom % 4) != 0;
      #1;

      // First requester at or after the pointer
      expected = -1;
      for (step = N - 1; step >= 0; step = step - 1) begin
        candidate = (pointer + step) % N;
        if (req[candidate]) begin
          expected = candidate;
        end
      end

      if (expected < 0) begin
        if (grant !== {N{1'b0}}) fail("grant without request");
      end else begin
        if (grant !== ({{(N - 1) {1'b0}}, 1'b1} << expected)) fail("grant");
        if (grant_idx !== expected) fail("grant_idx");
        if (accept) begin
          pointer = (expected + 1) % N;
          if (cycle >= CYCLES / 2) begin
            wins[expected] = wins[expected] + 1;
          end
        end
      end
    end

    // Saturated requests must share evenly
    for (index = 1; index < N; index = index + 1) begin
      if (wins[index] > wins[0] + 1 || wins[index] < wins[0] - 1) fail("unfair share");
    end

    if (failures == 0) begin
      $display("TEST PASS gsf_rr_arb_tb");
    end else begin
      $display("TEST FAIL gsf_rr_arb_tb: %0d check(s) failed", failures);
    end
    $finish;
  end

  initial begin
    #(20 * CYCLES + 1000);
    $display("TEST FAIL gsf_rr_arb_tb: watchdog");
    $finish;
  end

endmodule
