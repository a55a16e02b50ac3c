// ============================================================================
// scn_pe_chk.sv
// Assertions for scn_pe
// ============================================================================

module scn_pe_chk (
    input logic clk,
    input logic rst_n,
    input logic arr_pe_shift,
    input logic bacc_pe_exchange,
    input logic bacc_pe_acc_valid
);

  // ----------------------------------------------------------------------------
  // Accumulator ownership
  // ----------------------------------------------------------------------------

  a_exchange_outside_pass :
  assert property (@(posedge clk) disable iff (!rst_n) !(bacc_pe_exchange && arr_pe_shift))
  else $error("%m: exchange during a chain shift");

  a_update_outside_exchange :
  assert property (@(posedge clk) disable iff (!rst_n) !(bacc_pe_exchange && bacc_pe_acc_valid))
  else $error("%m: accumulator update in the exchange cycle");

  a_shift_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(arr_pe_shift))
  else $error("%m: shift enable unknown");

endmodule

bind scn_pe scn_pe_chk u_scn_pe_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .arr_pe_shift     (arr_pe_shift),
    .bacc_pe_exchange (bacc_pe_exchange),
    .bacc_pe_acc_valid(bacc_pe_acc_valid)
);
