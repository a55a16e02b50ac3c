// ============================================================================
// tb_vector_dwconv_lanes16.sv
// DWCONV testbench at sixteen lanes
// ============================================================================

// Four read lanes, the least count at which no scale run shares a read lane.
module tb_vector_dwconv_lanes16;

  tb_vector_dwconv_sized #(
      .Lanes   (16),
      .TestName("vector_dwconv_lanes16")
  ) u_sized ();

endmodule
