// ============================================================================
// scn_fault_ctr_count.sv
// Wide event counter with a registered carry
// ============================================================================

module scn_fault_ctr_count #(
    parameter int unsigned WIDTH    = 48,
    parameter int unsigned LOW_W    = 32,
    parameter int unsigned AMOUNT_W = 7
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                add_valid,
    input  logic [AMOUNT_W-1:0] add_amount,
    output logic [   WIDTH-1:0] count
);

  localparam int unsigned HighW = WIDTH - LOW_W;

  // The low half adds in one cycle and its carry enters the high half one
  // cycle later, so no stage holds more than one 32-bit add. For that cycle
  // the count reads low by 2^LOW_W, which the HI, LO, HI read sequence of
  // the counter registers catches.

  logic [LOW_W-1:0] low_q;
  logic [HighW-1:0] high_q;
  logic             carry_q;
  logic [  LOW_W:0] low_sum;

  assign low_sum = {1'b0, low_q} + (LOW_W + 1)'(add_amount);

  // ----------------------------------------------------------------------------
  // Low half
  // ----------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_q <= '0;
    end else if (add_valid) begin
      low_q <= low_sum[LOW_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carry_q <= 1'b0;
    end else if (add_valid || carry_q) begin
      carry_q <= add_valid && low_sum[LOW_W];
    end
  end

  // ----------------------------------------------------------------------------
  // High half
  // ----------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      high_q <= '0;
    end else if (carry_q) begin
      high_q <= high_q + HighW'(1);
    end
  end

  assign count = {high_q, low_q};

endmodule
