// ============================================================================
// scn_spad_arb_chk.sv
// Bank priority assertions for the scratchpad arbiter
// ============================================================================

module scn_spad_arb_chk
  import scn_pkg::*;
#(
    parameter  int unsigned NUM_LANES  = 36,
    parameter  int unsigned NUM_BANKS  = SpadBanks,
    localparam int unsigned BANK_WIDTH = $clog2(NUM_BANKS),
    localparam int unsigned NumReq     = NUM_LANES + 1
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 run_arb_enable,
    input logic [NUM_LANES-1:0]                 lane_arb_valid_s0,
    input logic [NUM_LANES-1:0]                 lane_arb_high_s0,
    input logic [NUM_LANES-1:0][BANK_WIDTH-1:0] lane_arb_bank_s0,
    input logic [NUM_LANES-1:0]                 lane_aged_q,
    input logic [NUM_BANKS-1:0]                 bank_arb_scrub_pending,
    input logic [NUM_BANKS-1:0]                 bank_arb_scrub_aged,
    input logic [NUM_LANES-1:0]                 arb_lane_ready_s0,
    input logic [NUM_BANKS-1:0][    NumReq-1:0] arb_bank_grant_s0
);

  // ----------------------------------------------------------------------------
  // Lane ready and bank grants agree
  // ----------------------------------------------------------------------------

  logic [NUM_LANES-1:0] granted_any;

  always_comb begin
    granted_any = '0;
    for (int b = 0; b < int'(NUM_BANKS); b++) begin
      granted_any = granted_any | arb_bank_grant_s0[b][NUM_LANES-1:0];
    end
  end

  a_ready_is_grant :
  assert property (@(posedge clk) disable iff (!rst_n) granted_any == arb_lane_ready_s0)
  else $error("%m: lane ready differs from its bank grant");

  // ----------------------------------------------------------------------------
  // Age belongs to the request on the lane
  // ----------------------------------------------------------------------------

  // Age and rotation position are registered from the request of the cycle
  // before, so they are only right while that request is still presented
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    a_aged_request_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        lane_aged_q[lane] |-> lane_arb_valid_s0[lane] && $stable(
        lane_arb_bank_s0[lane]
    ))
    else $error("%m: aged lane changed its request");
  end

  // ----------------------------------------------------------------------------
  // Per-bank order
  // ----------------------------------------------------------------------------

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    logic [NumReq-1:0] req_s0;
    logic [NumReq-1:0] high_s0;
    logic [NumReq-1:0] aged_s0;
    logic [NumReq-1:0] grant_s0;

    always_comb begin
      for (int lane = 0; lane < int'(NUM_LANES); lane++) begin
        req_s0[lane] = run_arb_enable && lane_arb_valid_s0[lane]
            && (lane_arb_bank_s0[lane] == BANK_WIDTH'(bank));
      end
      req_s0[NUM_LANES] = bank_arb_scrub_pending[bank];
    end

    assign high_s0  = {1'b0, lane_arb_high_s0} & req_s0;
    assign aged_s0  = {bank_arb_scrub_aged[bank], lane_aged_q} & req_s0;
    assign grant_s0 = arb_bank_grant_s0[bank];

    a_grant_onehot :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant_s0))
    else $error("%m: more than one grant in a bank");

    a_grant_requested :
    assert property (@(posedge clk) disable iff (!rst_n) (grant_s0 & ~req_s0) == '0)
    else $error("%m: grant without a request");

    a_work_conserving :
    assert property (@(posedge clk) disable iff (!rst_n) (|req_s0) |-> (|grant_s0))
    else $error("%m: bank idle with a request waiting");

    a_aged_first :
    assert property (@(posedge clk) disable iff (!rst_n) (|aged_s0) |-> (grant_s0 & aged_s0) != '0)
    else $error("%m: aged request passed over");

    a_high_first :
    assert property (@(posedge clk) disable iff (!rst_n)
        (aged_s0 == '0) && (|high_s0) |-> (grant_s0 & high_s0) != '0)
    else $error("%m: high-priority request passed over");

    a_high_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        (aged_s0 == '0) && (|high_s0) |-> (high_s0 & (grant_s0 - NumReq'(1))) == '0)
    else $error("%m: a lower high-priority lane was passed over");

    a_lane_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        (aged_s0 == '0) && (high_s0 == '0) |-> (req_s0 & (grant_s0 - NumReq'(1))) == '0)
    else $error("%m: a lower lane was passed over");

    c_aged_grant :
    cover property (@(posedge clk) disable iff (!rst_n) (|aged_s0) && (|high_s0));
  end

endmodule

bind scn_spad_arb scn_spad_arb_chk #(
    .NUM_LANES(NUM_LANES),
    .NUM_BANKS(NUM_BANKS)
) u_scn_spad_arb_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .run_arb_enable        (run_arb_enable),
    .lane_arb_valid_s0     (lane_arb_valid_s0),
    .lane_arb_high_s0      (lane_arb_high_s0),
    .lane_arb_bank_s0      (lane_arb_bank_s0),
    .lane_aged_q           (lane_aged_q),
    .bank_arb_scrub_pending(bank_arb_scrub_pending),
    .bank_arb_scrub_aged   (bank_arb_scrub_aged),
    .arb_lane_ready_s0     (arb_lane_ready_s0),
    .arb_bank_grant_s0     (arb_bank_grant_s0)
);
