// ============================================================================
// scn_dma_tbkt.sv
// Per-context token bucket in 8.8 fixed point
// ============================================================================

module scn_dma_tbkt
  import scn_pkg::*;
  import scn_dma_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  clear,
    input  logic [          15:0] rate,
    input  logic [          23:0] depth,
    input  logic                  charge_valid,
    input  logic [BeatCountW-1:0] charge_beats,
    output logic                  ok
);

  localparam int unsigned FracW = 8;

  // --------------------------------------------------------------------------
  // Fill and charge terms
  // --------------------------------------------------------------------------
  // The charge of one cycle is folded into delta_q and full_q first, so the
  // bucket itself needs one add and one compare in parallel per cycle.
  logic signed [TokenW-1:0] bucket_q;
  logic signed [TokenW-1:0] delta_q;
  logic signed [TokenW-1:0] full_q;
  logic signed [TokenW-1:0] depth_fixed;
  logic signed [TokenW-1:0] rate_fixed;
  logic signed [TokenW-1:0] depth_less_rate_q;
  logic signed [TokenW-1:0] charge_cost;
  logic                     unlimited_q;
  logic                     hold_q;

  // A zero rate is registered, because the port would otherwise start the
  // issue arbitration through the grant half a cycle late
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unlimited_q <= 1'b1;
    end else begin
      unlimited_q <= (rate == '0);
    end
  end

  assign depth_fixed = TokenW'({depth, FracW'(0)});
  assign rate_fixed = TokenW'(rate);
  assign charge_cost = (charge_valid & ~unlimited_q) ?
                       TokenW'({charge_beats, BeatOffW'(0), FracW'(0)}) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      depth_less_rate_q <= '0;
      delta_q           <= '0;
      full_q            <= '0;
      hold_q            <= 1'b0;
    end else if (clear) begin
      depth_less_rate_q <= '0;
      delta_q           <= '0;
      full_q            <= '0;
      hold_q            <= 1'b0;
    end else begin
      depth_less_rate_q <= depth_fixed - rate_fixed;
      delta_q           <= rate_fixed - charge_cost;
      full_q            <= depth_fixed - charge_cost;
      hold_q            <= charge_valid;
    end
  end

  // --------------------------------------------------------------------------
  // Bucket
  // --------------------------------------------------------------------------
  // The bucket is held full while the context is unlimited and refilled by a
  // context reset, so a rate written later starts from a full bucket
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bucket_q <= '0;
    end else if (clear | unlimited_q) begin
      bucket_q <= depth_fixed;
    end else if (bucket_q > depth_less_rate_q) begin
      bucket_q <= full_q;
    end else begin
      bucket_q <= bucket_q + delta_q;
    end
  end

  // A charge reaches the bucket two cycles later, so the cycle in between
  // does not issue on the stale value
  assign ok = unlimited_q | (~bucket_q[TokenW-1] & ~hold_q);

endmodule
