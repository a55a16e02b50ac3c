// ============================================================================
// scn_fifo_chk.sv
// Assertions for scn_fifo
// ============================================================================

module scn_fifo_chk #(
    parameter  int unsigned WIDTH       = 32,
    parameter  int unsigned DEPTH       = 4,
    parameter  int unsigned AFULL_LEVEL = DEPTH,
    localparam int unsigned COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   in_valid,
    input logic                   in_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [      WIDTH-1:0] in_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                   out_valid,
    input logic                   out_ready,
    input logic [      WIDTH-1:0] out_data,
    input logic [COUNT_WIDTH-1:0] count,
    input logic                   almost_full
);

  logic                   push;
  logic                   pop;
  logic [COUNT_WIDTH-1:0] count_expected;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  always_comb begin
    count_expected = count;
    if (push && !pop) begin
      count_expected = count + COUNT_WIDTH'(1);
    end else if (pop && !push) begin
      count_expected = count - COUNT_WIDTH'(1);
    end
  end

  // Set by reset and cleared by the first clock edge after it. A reset pulse
  // that falls between two edges leaves no trace in $past, so it is caught here.
  logic reset_recent_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_recent_q <= 1'b1;
    end else begin
      reset_recent_q <= 1'b0;
    end
  end

  // ----------------------------------------------------------------------------
  // Known outputs
  // ----------------------------------------------------------------------------

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {in_ready, out_valid, count, almost_full}
  ))
  else $error("%m: unknown flag or count");

  a_push_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(in_valid))
  else $error("%m: in_valid is unknown");

  // ----------------------------------------------------------------------------
  // Count and flags
  // ----------------------------------------------------------------------------

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_WIDTH'(DEPTH))
  else $error("%m: count above DEPTH");

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) !reset_recent_q |-> count == $past(
      count_expected
  ))
  else $error("%m: count does not follow push and pop");

  a_valid_count :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (count != '0))
  else $error("%m: out_valid disagrees with count");

  a_full_not_ready :
  assert property (@(posedge clk) disable iff (!rst_n) count == COUNT_WIDTH'(DEPTH) |-> !in_ready)
  else $error("%m: in_ready while full");

  // Ready is only withheld below DEPTH in the first cycle after reset
  a_ready_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      !in_ready |-> count == COUNT_WIDTH'(DEPTH) || reset_recent_q)
  else $error("%m: in_ready low with room");

  a_almost_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      almost_full == (count >= COUNT_WIDTH'(AFULL_LEVEL)))
  else $error("%m: almost_full disagrees with count");

  // ----------------------------------------------------------------------------
  // Output handshake
  // ----------------------------------------------------------------------------

  scn_hs_chk #(
      .WIDTH(WIDTH)
  ) u_out_hs_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(out_valid),
      .ready(out_ready),
      .data (out_data)
  );

  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) count == COUNT_WIDTH'(DEPTH));

endmodule
