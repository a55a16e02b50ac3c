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
    // Read address and descriptor fetch, charged in their issue cycle
    input  logic                  charge_valid,
    input  logic [BeatCountW-1:0] charge_beats,
    // Store taking a write buffer, charged later at its write address
    input  logic                  store_valid,
    input  logic [BeatCountW-1:0] store_beats,
    input  logic                  write_charge_valid,
    input  logic [BeatCountW-1:0] write_charge_beats,
    output logic                  read_ok,
    output logic                  store_ok,
    output logic                  negative,
    output logic                  unlimited
);

  localparam int unsigned FracW = 8;
  localparam int unsigned PendingW = 7;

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
  logic signed [TokenW-1:0] read_cost;
  logic signed [TokenW-1:0] write_cost;
  logic                     unlimited_q;
  logic                     hold_q;
  logic                     hold_store_q;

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
  assign read_cost = (charge_valid & ~unlimited_q) ?
                     TokenW'({charge_beats, BeatOffW'(0), FracW'(0)}) : '0;
  assign write_cost = (write_charge_valid & ~unlimited_q) ?
                      TokenW'({write_charge_beats, BeatOffW'(0), FracW'(0)}) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      depth_less_rate_q <= '0;
      delta_q           <= '0;
      full_q            <= '0;
      hold_q            <= 1'b0;
      hold_store_q      <= 1'b0;
    end else if (clear) begin
      depth_less_rate_q <= '0;
      delta_q           <= '0;
      full_q            <= '0;
      hold_q            <= 1'b0;
      hold_store_q      <= 1'b0;
    end else begin
      depth_less_rate_q <= depth_fixed - rate_fixed;
      delta_q           <= rate_fixed - read_cost - write_cost;
      full_q            <= depth_fixed - read_cost - write_cost;
      hold_q            <= charge_valid | store_valid;
      hold_store_q      <= hold_q;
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

  // --------------------------------------------------------------------------
  // Stores waiting for their write address
  // --------------------------------------------------------------------------
  // A store takes its buffer only while the bucket covers every buffered
  // store of its context, so its write address waits for tokens only after
  // TB_DEPTH is lowered. The charge leaves pending one cycle late, in the
  // cycle in which it reaches the bucket.
  logic        [  PendingW-1:0] pending_q;
  logic                         paid_valid_q;
  logic        [BeatCountW-1:0] paid_beats_q;
  logic signed [    TokenW-1:0] spare_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q    <= '0;
      paid_valid_q <= 1'b0;
      paid_beats_q <= '0;
      spare_q      <= '0;
    end else if (clear) begin
      pending_q    <= '0;
      paid_valid_q <= 1'b0;
      paid_beats_q <= '0;
      spare_q      <= '0;
    end else begin
      paid_valid_q <= write_charge_valid;
      paid_beats_q <= write_charge_beats;
      pending_q <= pending_q + (store_valid ? PendingW'(store_beats) : '0) -
                   (paid_valid_q ? PendingW'(paid_beats_q) : '0);
      spare_q <= bucket_q - TokenW'({pending_q, BeatOffW'(0), FracW'(0)});
    end
  end

  // --------------------------------------------------------------------------
  // Issue gates
  // --------------------------------------------------------------------------
  // A charge reaches the bucket two cycles later and the spare count one
  // cycle after that, so the cycles in between do not issue on stale values.
  // A read waits for the stores of its context ahead of it to be charged.
  assign read_ok   = unlimited_q | (~bucket_q[TokenW-1] & ~hold_q & (pending_q == '0));
  assign store_ok  = unlimited_q | (~spare_q[TokenW-1] & ~hold_q & ~hold_store_q);
  assign negative  = bucket_q[TokenW-1];
  assign unlimited = unlimited_q;

endmodule
