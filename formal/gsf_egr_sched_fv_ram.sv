// ============================================================================
// gsf_egr_sched_fv_ram.sv
// Two-port RAM core for a constrained start
// ============================================================================

// Stands in for gsf_ram_2p_core in the egress scheduler proofs that start
// after initialization. The harness constrains every word in the first
// step, so there is no unwritten word to check reads against. Port timing
// and the arbitrary data of a read that meets a write are those of
// gsf_ram_2p_core_fv.
module gsf_ram_2p_core #(
    parameter DEPTH  = 64,
    parameter DATA_W = 32,
    parameter MIRROR = 0
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     rd_req,
    input  wire [$clog2(DEPTH)-1:0] rd_addr,
    output wire                     rvalid,
    output wire [       DATA_W-1:0] rdata,
    output wire                     rd_err_corr,
    output wire                     rd_err_uncorr,
    input  wire                     wr_req,
    input  wire [$clog2(DEPTH)-1:0] wr_addr,
    input  wire [       DATA_W-1:0] wr_data,
    input  wire                     scrub_en,
    output reg                      err_corr,
    output reg                      err_uncorr,
    output reg                      err_repair
);

  reg  [DATA_W-1:0] mem           [0:DEPTH-1];
  reg  [DATA_W-1:0] read_data_reg;
  reg               port_read_reg;
  reg               conflict_reg;
  wire [DATA_W-1:0] loose_data;

  always @(posedge clk) begin
    if (wr_req) begin
      mem[wr_addr] <= wr_data;
    end
    if (rd_req) begin
      read_data_reg <= mem[rd_addr];
      conflict_reg  <= wr_req && (wr_addr == rd_addr);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      port_read_reg <= 1'b0;
    end else begin
      port_read_reg <= rd_req;
    end
  end

  assign rvalid        = port_read_reg;
  assign rdata         = (port_read_reg && !conflict_reg) ? read_data_reg : loose_data;
  assign rd_err_corr   = 1'b0;
  assign rd_err_uncorr = 1'b0;

  always @(*) begin
    err_corr   = 1'b0;
    err_uncorr = 1'b0;
    err_repair = 1'b0;
  end

endmodule
