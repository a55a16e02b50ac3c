// ============================================================================
// scn_spad_bank_chk.sv
// Assertions for one scratchpad bank
// ============================================================================

module scn_spad_bank_chk
  import scn_pkg::*;
#(
    parameter  int unsigned NUM_LANES = 36,
    localparam int unsigned NumReq    = NUM_LANES + 1
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [     NumReq-1:0] grant_s0,
    input logic [     NumReq-1:0] perform_s0,
    input logic                   scrub_pending_q,
    input logic [   GranuleW-1:0] scrub_granule_q,
    input logic [NumGranules-1:0] scrub_bank_mask,
    input logic                   ram_access_s1_q,
    input logic                   ram_write_s1_q
);

  // ----------------------------------------------------------------------------
  // Grant shape
  // ----------------------------------------------------------------------------

  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant_s0))
  else $error("%m: more than one grant in a bank");

  a_perform_granted :
  assert property (@(posedge clk) disable iff (!rst_n) (perform_s0 & ~grant_s0) == '0)
  else $error("%m: RAM access without a grant");

  a_access_performed :
  assert property (@(posedge clk) disable iff (!rst_n) (|perform_s0) |=> ram_access_s1_q)
  else $error("%m: performed request left no RAM access");

  // ----------------------------------------------------------------------------
  // Scrub and RAM
  // ----------------------------------------------------------------------------

  a_scrub_in_mask :
  assert property (@(posedge clk) disable iff (!rst_n)
      scrub_pending_q |-> scrub_bank_mask[scrub_granule_q])
  else $error("%m: scrub cursor outside its mask");

  a_ram_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {ram_access_s1_q, ram_write_s1_q}
  ))
  else $error("%m: RAM control unknown");

  c_failing_grant :
  cover property (@(posedge clk) disable iff (!rst_n) (grant_s0 & ~perform_s0) != '0);

endmodule

bind scn_spad_bank scn_spad_bank_chk #(
    .NUM_LANES(NUM_LANES)
) u_scn_spad_bank_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .grant_s0       (grant_s0),
    .perform_s0     (perform_s0),
    .scrub_pending_q(scrub_pending_q),
    .scrub_granule_q(scrub_granule_q),
    .scrub_bank_mask(scrub_bank_mask),
    .ram_access_s1_q(ram_access_s1_q),
    .ram_write_s1_q (ram_write_s1_q)
);
