// ============================================================================
// tb_vector_layout.sv
// Vector unit testbench at the layout lane count
// ============================================================================

// The lane count of the scn_vector entry of scripts/flow.sh, which must give
// the scn_vec_job entry.
module tb_vector_layout;

  tb_vector_sized #(
      .Lanes   (8),
      .TestName("vector_layout")
  ) u_sized ();

endmodule
