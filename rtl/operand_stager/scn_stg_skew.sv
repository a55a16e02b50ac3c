// ============================================================================
// scn_stg_skew.sv
// Triangular input skew for the array edge
// ============================================================================

module scn_stg_skew #(
    parameter int unsigned LANES = 32,
    parameter int unsigned WIDTH = 32
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic [LANES-1:0][WIDTH-1:0] lane_in,
    output logic [LANES-1:0][WIDTH-1:0] lane_out
);

  // Lane 0 passes straight through, lane i through i registers
  assign lane_out[0] = lane_in[0];

  for (genvar i = 1; i < LANES; i++) begin : g_lane
    logic [WIDTH-1:0] stage_q[i];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stage_q[0] <= '0;
      end else begin
        stage_q[0] <= lane_in[i];
      end
    end

    for (genvar s = 1; s < i; s++) begin : g_stage
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          stage_q[s] <= '0;
        end else begin
          stage_q[s] <= stage_q[s-1];
        end
      end
    end

    assign lane_out[i] = stage_q[i-1];
  end

endmodule
