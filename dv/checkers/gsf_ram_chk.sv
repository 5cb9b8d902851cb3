// ============================================================================
// gsf_ram_chk.sv
// Bound checker for the SECDED RAM wrappers
// ============================================================================

// A single-port wrapper binds req && !we as the read request and req && we
// as the write request, with the same address on both. A wrapper with a
// read register binds a latency of 2.
module gsf_ram_chk #(
    parameter ADDR_W  = 10,
    parameter LATENCY = 1
) (
    input logic              clk,
    input logic              rst_n,
    input logic              rd_req,
    input logic [ADDR_W-1:0] rd_addr,
    input logic              wr_req,
    input logic [ADDR_W-1:0] wr_addr,
    input logic              rvalid
);

  // ----------------------------------------------------------------------------
  // Requests
  // ----------------------------------------------------------------------------
  request_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({rd_req, wr_req}))
  else $error("gsf_ram_chk: request is X");

  read_addr_known :
  assert property (@(posedge clk) disable iff (!rst_n) rd_req |-> !$isunknown(rd_addr))
  else $error("gsf_ram_chk: read request with X address");

  write_addr_known :
  assert property (@(posedge clk) disable iff (!rst_n) wr_req |-> !$isunknown(wr_addr))
  else $error("gsf_ram_chk: write request with X address");

  // ----------------------------------------------------------------------------
  // Read latency
  // ----------------------------------------------------------------------------
  rvalid_after_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && $past(rst_n, LATENCY) |-> rvalid == $past(rd_req, LATENCY))
  else $error("gsf_ram_chk: rvalid not exactly LATENCY cycles after a read");

endmodule
