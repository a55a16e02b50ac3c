// ============================================================================
// tb_vector_lanes24.sv
// Vector unit testbench at 24 lanes
// ============================================================================

// Six read lanes, between the layout and shipped counts.
module tb_vector_lanes24;

  tb_vector_sized #(
      .Lanes   (24),
      .TestName("vector_lanes24")
  ) u_sized ();

endmodule
