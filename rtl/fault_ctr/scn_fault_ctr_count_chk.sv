// ============================================================================
// scn_fault_ctr_count_chk.sv
// Assertions for the wide event counter
// ============================================================================

module scn_fault_ctr_count_chk #(
    parameter int unsigned WIDTH    = 48,
    parameter int unsigned LOW_W    = 32,
    parameter int unsigned AMOUNT_W = 7
) (
    input logic                clk,
    input logic                rst_n,
    input logic                add_valid,
    input logic [AMOUNT_W-1:0] add_amount,
    input logic [   WIDTH-1:0] count,
    input logic                carry_q
);

  // Count with the carry in flight folded in
  logic [WIDTH-1:0] settled;

  assign settled = count + (carry_q ? (WIDTH'(1) << LOW_W) : '0);

  // Low during reset and for the first edge after it, when $past still holds
  // inputs that the counter ignored
  logic past_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_valid_q <= 1'b0;
    end else begin
      past_valid_q <= 1'b1;
    end
  end

  a_count_adds :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid_q |-> settled == $past(
      settled
  ) + ($past(
      add_valid
  ) ? WIDTH'($past(
      add_amount
  )) : '0))
  else $error("%m: count lost or gained events");

endmodule

bind scn_fault_ctr_count scn_fault_ctr_count_chk #(
    .WIDTH   (WIDTH),
    .LOW_W   (LOW_W),
    .AMOUNT_W(AMOUNT_W)
) u_scn_fault_ctr_count_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .add_valid (add_valid),
    .add_amount(add_amount),
    .count     (count),
    .carry_q   (carry_q)
);
