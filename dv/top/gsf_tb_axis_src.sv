// ============================================================================
// gsf_tb_axis_src.sv
// AXI4-Stream packet source for one node
// ============================================================================

module gsf_tb_axis_src #(
    parameter int          DEPTH = 8192,
    parameter logic [31:0] SEED  = 32'h0000_0001
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic [31:0] payload_seed,
    input  logic [15:0] gap_permille,
    input  logic        push,
    input  logic [31:0] push_id,
    input  logic [15:0] push_length,
    input  logic [ 5:0] push_dest,
    input  logic [ 2:0] push_class,
    output logic        s_axis_tvalid,
    input  logic        s_axis_tready,
    output logic [63:0] s_axis_tdata,
    output logic [ 7:0] s_axis_tkeep,
    output logic        s_axis_tlast,
    output logic [ 5:0] s_axis_tdest,
    output logic [ 2:0] s_axis_tuser,
    output logic        done_valid,
    output logic [31:0] done_id,
    output logic        abort_valid,
    output logic [31:0] abort_id,
    output logic        start_valid,
    output logic [31:0] queued
);

  import gsf_tb_pkg::*;

  logic [31:0] queue_id    [DEPTH];
  logic [15:0] queue_length[DEPTH];
  logic [ 5:0] queue_dest  [DEPTH];
  logic [ 2:0] queue_class [DEPTH];
  int          head;
  int          fill;
  logic        active;
  logic        hold;
  int          offset;
  logic [31:0] rng;
  logic        valid_reg;

  initial begin
    head = 0;
    fill = 0;
    active = 1'b0;
    offset = 0;
    rng = SEED;
    valid_reg = 1'b0;
    s_axis_tdata = 64'd0;
    s_axis_tkeep = 8'd0;
    s_axis_tlast = 1'b0;
    s_axis_tdest = 6'd0;
    s_axis_tuser = 3'd0;
    done_valid = 1'b0;
    done_id = 32'd0;
    abort_valid = 1'b0;
    abort_id = 32'd0;
    start_valid = 1'b0;
    queued = 32'd0;
  end

  // The beat is offered in the cycle in which rst_n rises, so that a transfer
  // can be attempted in the first cycle after reset.
  assign s_axis_tvalid = valid_reg && rst_n;

  task automatic present_beat();
    int          length;
    logic [63:0] data;
    logic [ 7:0] keep;
    length = queue_length[head];
    data   = 64'd0;
    keep   = 8'd0;
    for (int lane = 0; lane < 8; lane++) begin
      if (offset + lane < length) begin
        data[8*lane+:8] = payload_byte(queue_id[head], length, offset + lane, payload_seed);
        keep[lane] = 1'b1;
      end
    end
    s_axis_tdata <= data;
    s_axis_tkeep <= keep;
    s_axis_tlast <= offset + 8 >= length;
    // Destination and class count only on the first beat, so later beats carry noise
    rng = rand_next(rng);
    s_axis_tdest <= offset == 0 ? queue_dest[head] : rng[5:0];
    s_axis_tuser <= offset == 0 ? queue_class[head] : rng[8:6];
    valid_reg <= 1'b1;
  endtask

  always @(posedge clk) begin
    done_valid  <= 1'b0;
    abort_valid <= 1'b0;
    start_valid <= 1'b0;

    if (push) begin
      if (fill < DEPTH) begin
        queue_id[(head+fill)%DEPTH] = push_id;
        queue_length[(head+fill)%DEPTH] = push_length;
        queue_dest[(head+fill)%DEPTH] = push_dest;
        queue_class[(head+fill)%DEPTH] = push_class;
        fill++;
      end else begin
        $display("gsf_tb_axis_src: queue overflow, packet %0d lost", push_id);
      end
    end

    if (!rst_n) begin
      if (active && offset > 0) begin
        abort_valid <= 1'b1;
        abort_id <= queue_id[head];
        head = (head + 1) % DEPTH;
        fill--;
        active = 1'b0;
        offset = 0;
      end
      if (fill > 0) begin
        active = 1'b1;
        present_beat();
      end else begin
        valid_reg <= 1'b0;
      end
    end else begin
      if (s_axis_tvalid && s_axis_tready) begin
        if (offset == 0) start_valid <= 1'b1;
        offset += 8;
        if (offset >= queue_length[head]) begin
          done_valid <= 1'b1;
          done_id <= queue_id[head];
          head = (head + 1) % DEPTH;
          fill--;
          active = 1'b0;
          offset = 0;
        end
      end

      hold = s_axis_tvalid && !s_axis_tready;
      if (!hold) begin
        rng = rand_next(rng);
        if (fill > 0 && (gap_permille == 0 || (rng % 1000) >= gap_permille)) begin
          active = 1'b1;
          present_beat();
        end else begin
          valid_reg <= 1'b0;
        end
      end
    end
    queued <= 32'(fill);
  end

endmodule
