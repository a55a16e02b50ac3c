// ============================================================================
// tb_vector_lanes16.sv
// Vector unit testbench at sixteen lanes
// ============================================================================

// Four read lanes, the least count at which no scale run shares a read lane.
module tb_vector_lanes16;

  tb_vector_sized #(
      .Lanes   (16),
      .TestName("vector_lanes16")
  ) u_sized ();

endmodule
