// ============================================================================
// gsf_tb_pcs.sv
// One direction of a PCS lane with delay
// ============================================================================

module gsf_tb_pcs #(
    parameter int          LATENCY = 4,
    parameter int          DEPTH   = 1024,
    parameter logic [31:0] SEED    = 32'h0000_0001
) (
    input  logic        clk,
    input  logic        lane_up,
    input  logic        in_valid,
    input  logic        in_ctl,
    input  logic [31:0] in_data,
    input  logic [15:0] extra_delay,
    input  logic [15:0] stall_permille,
    output logic        ready,
    output logic        out_valid,
    output logic        out_ctl,
    output logic [31:0] out_data
);

  import gsf_tb_pkg::*;

  logic   [32:0] word     [DEPTH];
  longint        due      [DEPTH];
  int            head;
  int            fill;
  longint        cycle;
  logic   [31:0] rng;
  logic          overflow;

  initial begin
    head = 0;
    fill = 0;
    cycle = 0;
    rng = SEED;
    overflow = 1'b0;
    ready = 1'b1;
    out_valid = 1'b0;
    out_ctl = 1'b0;
    out_data = 32'd0;
  end

  always @(posedge clk) begin
    cycle++;
    if (!lane_up) begin
      fill = 0;
      out_valid <= 1'b0;
      out_ctl <= 1'b0;
      out_data <= 32'd0;
      ready <= 1'b1;
    end else begin
      if (in_valid && ready) begin
        if (fill == DEPTH) overflow = 1'b1;
        else begin
          word[(head+fill)%DEPTH] = {in_ctl, in_data};
          due[(head+fill)%DEPTH]  = cycle + LATENCY + extra_delay;
          fill++;
        end
      end

      if (fill > 0 && due[head] <= cycle) begin
        out_valid <= 1'b1;
        out_ctl   <= word[head][32];
        out_data  <= word[head][31:0];
        head = (head + 1) % DEPTH;
        fill--;
      end else begin
        out_valid <= 1'b0;
      end

      if (stall_permille != 0) begin
        rng = rand_next(rng);
        ready <= (rng % 1000) >= stall_permille;
      end else begin
        ready <= 1'b1;
      end
    end
  end

endmodule
