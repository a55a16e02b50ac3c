// ============================================================================
// scn_skid_chk.sv
// Assertions for scn_skid
// ============================================================================

module scn_skid_chk #(
    parameter int unsigned WIDTH = 32
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic             in_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [WIDTH-1:0] in_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data
);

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
  // Occupancy
  // ----------------------------------------------------------------------------

  // Entries held, tracked from the handshakes alone
  logic [1:0] held_q;
  logic       push;
  logic       pop;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else if (push != pop) begin
      held_q <= push ? held_q + 2'd1 : held_q - 2'd1;
    end
  end

  a_in_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(in_ready))
  else $error("%m: in_ready is unknown");

  a_held_range :
  assert property (@(posedge clk) disable iff (!rst_n) held_q <= 2'd2)
  else $error("%m: more than two entries held");

  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (held_q != 2'd0))
  else $error("%m: out_valid disagrees with occupancy");

  // Ready drops only with both entries full or in the first cycle after reset
  a_ready_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_ready == (held_q != 2'd2) || reset_recent_q)
  else $error("%m: in_ready disagrees with occupancy");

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

endmodule
