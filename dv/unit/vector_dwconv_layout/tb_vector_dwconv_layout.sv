// ============================================================================
// tb_vector_dwconv_layout.sv
// DWCONV testbench at the layout lane count
// ============================================================================

// The lane count of the scn_vector entry of scripts/flow.sh, which must give
// the scn_vec_job, scn_vec_dwconv_mac and scn_vec_dwconv_read entries.
module tb_vector_dwconv_layout;

  tb_vector_dwconv_sized #(
      .Lanes   (8),
      .TestName("vector_dwconv_layout")
  ) u_sized ();

endmodule
