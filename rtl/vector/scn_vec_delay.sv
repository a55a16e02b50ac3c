// ============================================================================
// scn_vec_delay.sv
// Enabled shift register of fixed depth
// ============================================================================

module scn_vec_delay #(
    parameter bit AHEAD = 1'b0,
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 1
) (
    input  logic             clk,
    // Only the enable copy of AHEAD is reset
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic             rst_n,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic             delay_enable,
    input  logic [WIDTH-1:0] delay_in,
    output logic [WIDTH-1:0] delay_out
);

  // With AHEAD the enable comes a cycle early, and this module keeps its
  // own copy
  logic stage_enable;

  if (AHEAD) begin : g_ahead
    logic enable_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        enable_q <= 1'b1;
      end else begin
        enable_q <= delay_enable;
      end
    end

    assign stage_enable = enable_q;
  end else begin : g_now
    assign stage_enable = delay_enable;
  end

  if (DEPTH < 1) begin : g_depth_check
    $error("scn_vec_delay: DEPTH must be at least 1");
  end

  // Longer lines go behind the RAM wrapper (scn_vec_delay_ram)
  if (WIDTH * DEPTH > 4096) begin : g_size_check
    $error("scn_vec_delay: more than 4,096 bits in flops");
  end

  // Packed, so that synthesis keeps it in flops rather than inferring a RAM
  logic [DEPTH-1:0][WIDTH-1:0] stage_q;

  always_ff @(posedge clk) begin
    if (stage_enable) begin
      stage_q[0] <= delay_in;
      for (int stage = 1; stage < DEPTH; stage++) begin
        stage_q[stage] <= stage_q[stage-1];
      end
    end
  end

  assign delay_out = stage_q[DEPTH-1];

endmodule
