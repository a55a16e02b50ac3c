// ============================================================================
// scn_rr_arb.sv
// Round-robin arbiter with accept-gated pointer
// ============================================================================

module scn_rr_arb #(
    parameter int unsigned N = 4,
    localparam int unsigned INDEX_WIDTH = (N > 1) ? $clog2(N) : 1
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic [          N-1:0] req,
    input  logic                   grant_accept,
    output logic [          N-1:0] grant,
    output logic [INDEX_WIDTH-1:0] grant_index,
    output logic                   grant_valid
);

  if (N < 1 || N > 64) begin : g_size_check
    $error("scn_rr_arb: N must be 1 to 64");
  end

  // ----------------------------------------------------------------------------
  // Prefix OR
  // ----------------------------------------------------------------------------

  // Bit i of the result is set when any bit at or below i is set. Log-depth.
  function automatic logic [N-1:0] prefix_or(input logic [N-1:0] value);
    logic [N-1:0] result;
    result = value;
    for (int shift = 1; shift < int'(N); shift = shift * 2) begin
      result = result | (result << shift);
    end
    return result;
  endfunction

  // ----------------------------------------------------------------------------
  // Grant
  // ----------------------------------------------------------------------------

  // mask_q marks the requesters at or after the round-robin pointer
  logic [N-1:0] mask_q;
  logic [N-1:0] masked_req;
  logic [N-1:0] select_req;
  logic         pointer_enable;

  assign masked_req  = req & mask_q;
  assign select_req  = (|masked_req) ? masked_req : req;
  assign grant       = select_req & ~(prefix_or(select_req) << 1);
  assign grant_valid = |req;

  always_comb begin
    grant_index = '0;
    for (int i = 0; i < int'(N); i++) begin
      if (grant[i]) begin
        grant_index = grant_index | INDEX_WIDTH'(i);
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Pointer
  // ----------------------------------------------------------------------------

  assign pointer_enable = grant_valid & grant_accept;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_q <= '1;
    end else if (pointer_enable) begin
      mask_q <= prefix_or(grant) << 1;
    end
  end

endmodule
