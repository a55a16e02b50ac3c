// ============================================================================
// scn_spad_arb.sv
// Lane ready and bank grants by pairwise priority
// ============================================================================

module scn_spad_arb
  import scn_pkg::*;
#(
    parameter  int unsigned NUM_LANES  = 36,
    parameter  int unsigned NUM_BANKS  = SpadBanks,
    parameter  int unsigned AGE_LIMIT  = 8,
    localparam int unsigned BANK_WIDTH = $clog2(NUM_BANKS),
    localparam int unsigned NUM_REQ    = NUM_LANES + 1
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 run_arb_enable,
    input  logic [NUM_LANES-1:0]                 lane_arb_valid_s0,
    input  logic [NUM_LANES-1:0]                 lane_arb_high_s0,
    input  logic [NUM_LANES-1:0][BANK_WIDTH-1:0] lane_arb_bank_s0,
    input  logic [NUM_BANKS-1:0]                 bank_arb_scrub_pending,
    input  logic [NUM_BANKS-1:0]                 bank_arb_scrub_aged,
    output logic [NUM_LANES-1:0]                 arb_lane_ready_s0,
    output logic [NUM_BANKS-1:0][   NUM_REQ-1:0] arb_bank_grant_s0
);

  localparam int unsigned ScrubReq = NUM_LANES;
  localparam int unsigned AgeW = $clog2(AGE_LIMIT + 1);

  // Bit i is set when any bit at or below i is set
  function automatic logic [NUM_REQ-1:0] prefix_or(input logic [NUM_REQ-1:0] value);
    logic [NUM_REQ-1:0] result;
    result = value;
    for (int shift = 1; shift < int'(NUM_REQ); shift = shift * 2) begin
      result = result | (result << shift);
    end
    return result;
  endfunction

  // ----------------------------------------------------------------------------
  // Registered order state
  // ----------------------------------------------------------------------------

  // Ages and rotation positions come from registers, so only the request
  // bits of this cycle and the high-priority flags reach the ready through
  // logic. An aged request has been held for AGE_LIMIT cycles, so its bank
  // and its rotation position in that bank are known one cycle ahead.
  logic [NUM_LANES-1:0][     AgeW-1:0] lane_wait_q;
  logic [NUM_LANES-1:0]                lane_aged_q;
  logic [NUM_LANES-1:0]                lane_rot_q;
  logic [NUM_BANKS-1:0][  NUM_REQ-1:0] rotate_mask_q;
  logic [NUM_BANKS-1:0][  NUM_REQ-1:0] rotate_mask_d;

  // ----------------------------------------------------------------------------
  // Pairwise order
  // ----------------------------------------------------------------------------

  // beats[i][j] is set when request j goes ahead of request i in a bank
  // that both use
  logic [NUM_LANES-1:0][NUM_LANES-1:0] aged_beats;
  logic [NUM_LANES-1:0][NUM_LANES-1:0] fresh_pair;
  logic [NUM_LANES-1:0][NUM_LANES-1:0] beats_s0;
  logic [NUM_LANES-1:0][NUM_LANES-1:0] same_bank_s0;

  always_comb begin
    for (int i = 0; i < int'(NUM_LANES); i++) begin
      for (int j = 0; j < int'(NUM_LANES); j++) begin
        logic rot_ahead;
        rot_ahead = (j < i) ? (lane_rot_q[j] | ~lane_rot_q[i]) : (lane_rot_q[j] & ~lane_rot_q[i]);
        aged_beats[i][j] = (i != j) && lane_aged_q[j] && (!lane_aged_q[i] || rot_ahead);
        fresh_pair[i][j] = (i != j) && !lane_aged_q[j] && !lane_aged_q[i];
      end
    end
  end

  always_comb begin
    for (int i = 0; i < int'(NUM_LANES); i++) begin
      for (int j = 0; j < int'(NUM_LANES); j++) begin
        logic high_ahead;
        high_ahead = (j < i) ? (lane_arb_high_s0[j] | ~lane_arb_high_s0[i])
                             : (lane_arb_high_s0[j] & ~lane_arb_high_s0[i]);
        beats_s0[i][j] = aged_beats[i][j] | (fresh_pair[i][j] & high_ahead);
      end
    end
  end

  always_comb begin
    for (int i = 0; i < int'(NUM_LANES); i++) begin
      same_bank_s0[i][i] = 1'b1;
      for (int j = 0; j < i; j++) begin
        same_bank_s0[i][j] = lane_arb_bank_s0[i] == lane_arb_bank_s0[j];
        same_bank_s0[j][i] = same_bank_s0[i][j];
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Scrub order
  // ----------------------------------------------------------------------------

  // The scrub is the last requester of its bank and goes ahead of a lane
  // only once it has aged
  logic [NUM_LANES-1:0][NUM_BANKS-1:0] scrub_beats;
  logic [NUM_LANES-1:0][NUM_BANKS-1:0] lane_bank_onehot_s0;
  logic [NUM_LANES-1:0]                scrub_block_s0;

  always_comb begin
    for (int i = 0; i < int'(NUM_LANES); i++) begin
      for (int b = 0; b < int'(NUM_BANKS); b++) begin
        scrub_beats[i][b] = bank_arb_scrub_pending[b] && bank_arb_scrub_aged[b]
            && (!lane_aged_q[i] || (rotate_mask_q[b][ScrubReq] && !lane_rot_q[i]));
        lane_bank_onehot_s0[i][b] = lane_arb_bank_s0[i] == BANK_WIDTH'(b);
      end
      scrub_block_s0[i] = |(lane_bank_onehot_s0[i] & scrub_beats[i]);
    end
  end

  // ----------------------------------------------------------------------------
  // Lane ready
  // ----------------------------------------------------------------------------

  logic [NUM_LANES-1:0] blocked_s0;

  always_comb begin
    for (int i = 0; i < int'(NUM_LANES); i++) begin
      blocked_s0[i] = scrub_block_s0[i] | (|(lane_arb_valid_s0 & same_bank_s0[i] & beats_s0[i]));
    end
  end

  assign arb_lane_ready_s0 = {NUM_LANES{run_arb_enable}} & lane_arb_valid_s0 & ~blocked_s0;

  // ----------------------------------------------------------------------------
  // Bank grants
  // ----------------------------------------------------------------------------

  logic [NUM_BANKS-1:0] aged_any_s0;

  always_comb begin
    for (int b = 0; b < int'(NUM_BANKS); b++) begin
      logic lane_granted;
      lane_granted   = 1'b0;
      aged_any_s0[b] = bank_arb_scrub_pending[b] & bank_arb_scrub_aged[b];
      for (int i = 0; i < int'(NUM_LANES); i++) begin
        arb_bank_grant_s0[b][i] = arb_lane_ready_s0[i] & lane_bank_onehot_s0[i][b];
        lane_granted = lane_granted | arb_bank_grant_s0[b][i];
        aged_any_s0[b] = aged_any_s0[b]
            | (run_arb_enable & lane_arb_valid_s0[i] & lane_aged_q[i] & lane_bank_onehot_s0[i][b]);
      end
      arb_bank_grant_s0[b][ScrubReq] = bank_arb_scrub_pending[b] & ~lane_granted;
    end
  end

  // ----------------------------------------------------------------------------
  // Rotation among aged requests
  // ----------------------------------------------------------------------------

  always_comb begin
    for (int b = 0; b < int'(NUM_BANKS); b++) begin
      rotate_mask_d[b] = aged_any_s0[b] ? (prefix_or(arb_bank_grant_s0[b]) << 1) : rotate_mask_q[b];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rotate_mask_q <= '1;
    end else begin
      rotate_mask_q <= rotate_mask_d;
    end
  end

  // ----------------------------------------------------------------------------
  // Request age
  // ----------------------------------------------------------------------------

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_age
    logic [AgeW-1:0] wait_d;
    logic            waiting;

    assign waiting = run_arb_enable & lane_arb_valid_s0[lane] & ~arb_lane_ready_s0[lane];

    always_comb begin
      wait_d = '0;
      if (waiting) begin
        wait_d = (lane_wait_q[lane] == AgeW'(AGE_LIMIT)) ?
            lane_wait_q[lane] : lane_wait_q[lane] + AgeW'(1);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        lane_wait_q[lane] <= '0;
        lane_aged_q[lane] <= 1'b0;
        lane_rot_q[lane]  <= 1'b0;
      end else begin
        lane_wait_q[lane] <= wait_d;
        lane_aged_q[lane] <= (wait_d == AgeW'(AGE_LIMIT));
        lane_rot_q[lane]  <= rotate_mask_d[lane_arb_bank_s0[lane]][lane];
      end
    end
  end

endmodule
