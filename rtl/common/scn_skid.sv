// ============================================================================
// scn_skid.sv
// Two-entry skid buffer with registered ready
// ============================================================================

module scn_skid #(
    parameter int unsigned WIDTH = 32
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    output logic             in_ready,
    input  logic [WIDTH-1:0] in_data,
    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data
);

  logic             in_ready_q;
  logic             main_valid_q;
  logic             main_valid_d;
  logic [WIDTH-1:0] main_data_q;
  logic             skid_valid_q;
  logic             skid_valid_d;
  logic [WIDTH-1:0] skid_data_q;
  logic             in_fire;
  logic             main_enable;
  logic             main_data_enable;
  logic             skid_data_enable;

  // ----------------------------------------------------------------------------
  // Control
  // ----------------------------------------------------------------------------

  assign in_fire          = in_valid & in_ready_q;
  assign main_enable      = ~main_valid_q | out_ready;
  assign main_data_enable = main_enable & (skid_valid_q | in_fire);
  assign skid_data_enable = in_fire & ~main_enable;

  assign main_valid_d     = skid_valid_q | in_fire;

  always_comb begin
    skid_valid_d = skid_valid_q;
    if (main_enable) begin
      skid_valid_d = 1'b0;
    end else if (in_fire) begin
      skid_valid_d = 1'b1;
    end
  end

  // ----------------------------------------------------------------------------
  // Valid flops
  // ----------------------------------------------------------------------------

  // in_ready is held low for one cycle after reset, so nothing is accepted
  // while the buffer is in reset.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_ready_q   <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      in_ready_q   <= ~skid_valid_d;
      skid_valid_q <= skid_valid_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      main_valid_q <= 1'b0;
    end else if (main_enable) begin
      main_valid_q <= main_valid_d;
    end
  end

  // ----------------------------------------------------------------------------
  // Data flops
  // ----------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (main_data_enable) begin
      main_data_q <= skid_valid_q ? skid_data_q : in_data;
    end
  end

  always_ff @(posedge clk) begin
    if (skid_data_enable) begin
      skid_data_q <= in_data;
    end
  end

  // ----------------------------------------------------------------------------
  // Outputs
  // ----------------------------------------------------------------------------

  assign in_ready  = in_ready_q;
  assign out_valid = main_valid_q;
  assign out_data  = main_data_q;

endmodule
