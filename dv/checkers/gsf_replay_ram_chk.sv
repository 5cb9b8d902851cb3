// ============================================================================
// gsf_replay_ram_chk.sv
// Bound checker for the shared replay RAM
// ============================================================================

module gsf_replay_ram_chk #(
    parameter LINKS = 4
) (
    input logic             clk,
    input logic             rst_n,
    input logic             init_busy,
    input logic [LINKS-1:0] rp_req,
    input logic [LINKS-1:0] rp_we,
    input logic [LINKS-1:0] rp_gnt,
    input logic [LINKS-1:0] rp_rvalid
);

  localparam WAIT_W = $clog2(LINKS + 2);

  // ----------------------------------------------------------------------------
  // Grants
  // ----------------------------------------------------------------------------
  grant_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({rp_gnt, rp_rvalid}))
  else $error("gsf_replay_ram_chk: grant or read valid is X");

  grant_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rp_gnt))
  else $error("gsf_replay_ram_chk: several links granted in one cycle");

  grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (rp_gnt & ~rp_req) == '0)
  else $error("gsf_replay_ram_chk: grant to a link that does not request");

  grant_not_repeated :
  assert property (@(posedge clk) disable iff (!rst_n) (rp_gnt & $past(rp_gnt)) == '0)
  else $error("gsf_replay_ram_chk: link granted in two consecutive cycles");

  read_return :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && $past(rst_n, 2) |-> rp_rvalid == $past(rp_gnt & ~rp_we, 2))
  else $error("gsf_replay_ram_chk: read data not two cycles after its grant");

  // ----------------------------------------------------------------------------
  // Grant wait
  // ----------------------------------------------------------------------------
  genvar link;
  generate
    for (link = 0; link < LINKS; link = link + 1) begin : g_link
      logic [WAIT_W-1:0] wait_reg;

      always_ff @(posedge clk) begin
        if (!rst_n || init_busy || !rp_req[link] || rp_gnt[link]) wait_reg <= '0;
        else if (wait_reg != '1) wait_reg <= wait_reg + 1'b1;
      end

      grant_wait :
      assert property (@(posedge clk) disable iff (!rst_n || init_busy)
          rp_req[link] && !rp_gnt[link] |-> wait_reg < WAIT_W'(LINKS))
      else $error("gsf_replay_ram_chk: link %0d not granted within LINKS cycles", link);
    end
  endgenerate

endmodule
