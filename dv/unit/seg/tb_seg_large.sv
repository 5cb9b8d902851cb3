// ============================================================================
// tb_seg_large.sv
// Segmenter test at the large build size
// ============================================================================

module tb_seg_large;

  tb_seg #(
      .NODES     (64),
      .CLASSES   (8),
      .IBUF_CELLS(2048),
      .NAME      ("seg_large")
  ) u_tb ();

endmodule
