// ============================================================================
// tb_regs_large.sv
// Register file unit test at the large build's sizes
// ============================================================================

module tb_regs_large;

  tb_regs #(
      .NODES     (64),
      .CLASSES   (8),
      .LINKS     (6),
      .IBUF_CELLS(2048),
      .EBUF_CELLS(2048)
  ) u_tb ();

endmodule
