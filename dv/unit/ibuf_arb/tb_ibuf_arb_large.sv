// ============================================================================
// tb_ibuf_arb_large.sv
// Buffer arbiter test at the large build size
// ============================================================================

module tb_ibuf_arb_large;

  tb_ibuf_arb #(
      .LINKS     (6),
      .IBUF_CELLS(2048),
      .NAME      ("ibuf_arb_large")
  ) u_tb ();

endmodule
