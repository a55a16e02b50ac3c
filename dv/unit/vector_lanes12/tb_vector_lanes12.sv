// ============================================================================
// tb_vector_lanes12.sv
// Vector unit testbench at twelve lanes
// ============================================================================

// Three read lanes, so the scale run of an MX tile shares a read lane with
// row words.
module tb_vector_lanes12;

  tb_vector_sized #(
      .Lanes   (12),
      .TestName("vector_lanes12")
  ) u_sized ();

endmodule
