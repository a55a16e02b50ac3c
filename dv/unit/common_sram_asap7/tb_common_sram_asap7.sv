// ============================================================================
// tb_common_sram_asap7.sv
// scn_sram_sp test on the ASAP7 macro mapping
// ============================================================================

module tb_common_sram_asap7;

  tb_common_sram #(.TEST_NAME("common_sram_asap7")) u_test ();

endmodule
