// ============================================================================
// tb_voq_mgr_large.sv
// VOQ manager test at the large build size
// ============================================================================

module tb_voq_mgr_large;

  tb_voq_mgr #(
      .NODES     (64),
      .CLASSES   (8),
      .LINKS     (6),
      .IBUF_CELLS(2048),
      .NAME      ("voq_mgr_large")
  ) u_tb ();

endmodule
