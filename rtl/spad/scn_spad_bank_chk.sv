// ============================================================================
// scn_spad_bank_chk.sv
// Assertions for one scratchpad bank arbiter
// ============================================================================

module scn_spad_bank_chk
  import scn_pkg::*;
#(
    parameter  int unsigned NUM_LANES = 36,
    localparam int unsigned NumReq    = NUM_LANES + 1
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [     NumReq-1:0] req_s0,
    input logic [     NumReq-1:0] high_s0,
    input logic [     NumReq-1:0] aged_s0,
    input logic [     NumReq-1:0] grant_s0,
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

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (grant_s0 & ~req_s0) == '0)
  else $error("%m: grant without a request");

  a_work_conserving :
  assert property (@(posedge clk) disable iff (!rst_n) (|req_s0) |-> (|grant_s0))
  else $error("%m: bank idle with a request waiting");

  // ----------------------------------------------------------------------------
  // Priority classes
  // ----------------------------------------------------------------------------

  a_aged_first :
  assert property (@(posedge clk) disable iff (!rst_n) (|aged_s0) |-> (grant_s0 & aged_s0) != '0)
  else $error("%m: aged request passed over");

  a_high_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      (aged_s0 == '0) && (|high_s0) |-> (grant_s0 & high_s0) != '0)
  else $error("%m: high-priority request passed over");

  a_lane_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      (aged_s0 == '0) && (high_s0 == '0) |-> (req_s0 & (grant_s0 - NumReq'(1))) == '0)
  else $error("%m: a lower lane was passed over");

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

  c_aged_grant :
  cover property (@(posedge clk) disable iff (!rst_n) (|aged_s0) && (|high_s0));

endmodule

bind scn_spad_bank scn_spad_bank_chk #(
    .NUM_LANES(NUM_LANES)
) u_scn_spad_bank_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .req_s0         (req_s0),
    .high_s0        (high_s0),
    .aged_s0        (aged_s0),
    .grant_s0       (grant_s0),
    .scrub_pending_q(scrub_pending_q),
    .scrub_granule_q(scrub_granule_q),
    .scrub_bank_mask(scrub_bank_mask),
    .ram_access_s1_q(ram_access_s1_q),
    .ram_write_s1_q (ram_write_s1_q)
);
