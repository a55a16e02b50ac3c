// ============================================================================
// tb_vector_dwconv_lanes24.sv
// DWCONV testbench at 24 lanes
// ============================================================================

// Six read lanes, between the layout and shipped counts.
module tb_vector_dwconv_lanes24;

  tb_vector_dwconv_sized #(
      .Lanes   (24),
      .TestName("vector_dwconv_lanes24")
  ) u_sized ();

endmodule
