// ============================================================================
// gsf_fifo_tb.sv
// Testbench for gsf_fifo against a queue model
// ============================================================================

module gsf_fifo_tb;

  localparam WIDTH = 12;
  localparam DEPTH = 5;
  localparam COUNT_W = $clog2(DEPTH + 1);
  localparam CYCLES = 50000;

  reg                clk;
  reg                rst_n;
  reg                push;
  reg  [  WIDTH-1:0] push_data;
  wire               full;
  reg                pop;
  wire [  WIDTH-1:0] pop_data;
  wire               empty;
  wire [COUNT_W-1:0] count;

  gsf_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push),
      .push_data(push_data),
      .full     (full),
      .pop      (pop),
      .pop_data (pop_data),
      .empty    (empty),
      .count    (count)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ----------------------------------------------------------------------------
  // Reference queue
  // ----------------------------------------------------------------------------
  reg     [WIDTH-1:0] queue        [0:DEPTH-1];
  integer             head;
  integer             size;
  integer             failures;
  integer             cycle;
  integer             push_percent;
  integer             pop_percent;

  task fail;
    input [8*40-1:0] message;
    begin
      failures = failures + 1;
      if (failures <= 10) begin
        $display("ERROR cycle %0d: %0s", cycle, message);
      end
    end
  endtask

  initial begin
    failures  = 0;
    head      = 0;
    size      = 0;
    rst_n     = 1'b0;
    push      = 1'b0;
    pop       = 1'b0;
    push_data = {WIDTH{1'b0}};
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Occupancy swings between empty and full as the rates change
    for (cycle = 0; cycle < CYCLES; cycle = cycle + 1) begin
      if (cycle % 1000 == 0) begin
        push_percent = $urandom % 100;
        pop_percent  = $urandom % 100;
      end
      @(negedge clk);
      if (count !== size) fail("count");
      if (empty !== (size == 0)) fail("empty");
      if (full !== (size == DEPTH)) fail("full");
      if (size != 0 && pop_data !== queue[head]) fail("pop_data");

      push      = !full && ($urandom % 100) < push_percent;
      pop       = !empty && ($urandom % 100) < pop_percent;
      push_data = $urandom;

      if (pop) begin
        head = (head + 1) % DEPTH;
        size = size - 1;
      end
      if (push) begin
        queue[(head+size)%DEPTH] = push_data;
        size = size + 1;
      end

      // Reset in mid-traffic now and then
      if (cycle % 9973 == 9972) begin
        rst_n = 1'b0;
        push  = 1'b0;
        pop   = 1'b0;
        @(negedge clk);
        rst_n = 1'b1;
        head  = 0;
        size  = 0;
      end
    end

    if (failures == 0) begin
      $display("TEST PASS gsf_fifo_tb");
    end else begin
      $display("TEST FAIL gsf_fifo_tb: %0d check(s) failed", failures);
    end
    $finish;
  end

  // ----------------------------------------------------------------------------
  // Watchdog
  // ----------------------------------------------------------------------------
  initial begin
    #(20 * CYCLES + 1000);
    $display("TEST FAIL gsf_fifo_tb: watchdog");
    $finish;
  end

endmodule
