// ============================================================================
// scn_prio_rr_arb.sv
// Two-class round-robin arbiter, high class first
// ============================================================================

module scn_prio_rr_arb #(
    parameter int unsigned N = 4,
    localparam int unsigned INDEX_WIDTH = (N > 1) ? $clog2(N) : 1
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic [          N-1:0] req,
    input  logic [          N-1:0] req_high,
    input  logic                   grant_accept,
    output logic [          N-1:0] grant,
    output logic [INDEX_WIDTH-1:0] grant_index,
    output logic                   grant_valid
);

  logic [          N-1:0] high_req;
  logic [          N-1:0] low_req;
  logic [          N-1:0] high_grant;
  logic [          N-1:0] low_grant;
  logic [INDEX_WIDTH-1:0] high_grant_index;
  logic [INDEX_WIDTH-1:0] low_grant_index;
  logic                   high_grant_valid;
  logic                   low_grant_valid;
  logic                   high_accept;
  logic                   low_accept;

  // ----------------------------------------------------------------------------
  // Class split
  // ----------------------------------------------------------------------------

  assign high_req    = req & req_high;
  assign low_req     = req & ~req_high;

  assign high_accept = grant_accept & high_grant_valid;
  assign low_accept  = grant_accept & ~high_grant_valid;

  scn_rr_arb #(
      .N(N)
  ) u_high_arb (
      .clk         (clk),
      .rst_n       (rst_n),
      .req         (high_req),
      .grant_accept(high_accept),
      .grant       (high_grant),
      .grant_index (high_grant_index),
      .grant_valid (high_grant_valid)
  );

  scn_rr_arb #(
      .N(N)
  ) u_low_arb (
      .clk         (clk),
      .rst_n       (rst_n),
      .req         (low_req),
      .grant_accept(low_accept),
      .grant       (low_grant),
      .grant_index (low_grant_index),
      .grant_valid (low_grant_valid)
  );

  // ----------------------------------------------------------------------------
  // Outputs
  // ----------------------------------------------------------------------------

  assign grant       = high_grant_valid ? high_grant : low_grant;
  assign grant_index = high_grant_valid ? high_grant_index : low_grant_index;
  assign grant_valid = high_grant_valid | low_grant_valid;

endmodule
