// ============================================================================
// tb_vector_dwconv_lanes12.sv
// DWCONV testbench at twelve lanes
// ============================================================================

// Three read lanes, so the scale run of an MX tile shares a read lane with
// row words.
module tb_vector_dwconv_lanes12;

  tb_vector_dwconv_sized #(
      .Lanes   (12),
      .TestName("vector_dwconv_lanes12")
  ) u_sized ();

endmodule
