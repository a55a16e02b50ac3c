// ============================================================================
// scn_vec_delay_ram.sv
// Enabled delay line in a single-port RAM
// ============================================================================

module scn_vec_delay_ram #(
    parameter bit AHEAD = 1'b0,
    parameter int unsigned WIDTH = 128,
    parameter int unsigned DEPTH = 64
) (
    input  logic             clk,
    input  logic             rst_n,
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

  // The RAM's read register is the last stage, so DEPTH - 1 words hold the
  // rest of the line
  localparam int unsigned Words = DEPTH - 1;
  localparam int unsigned PtrW = (Words > 1) ? $clog2(Words) : 1;

  if (DEPTH < 3) begin : g_depth_check
    $error("scn_vec_delay_ram: DEPTH must be at least 3");
  end

  // Each enabled cycle writes the new value and reads the word it replaces,
  // which was written DEPTH - 1 enables earlier. A read in the cycle of a
  // write returns the old word.
  logic [PtrW-1:0] ptr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ptr_q <= '0;
    end else if (stage_enable) begin
      ptr_q <= (ptr_q == PtrW'(Words - 1)) ? '0 : ptr_q + PtrW'(1);
    end
  end

  scn_sram_sp #(
      .WORDS(Words),
      .WIDTH(WIDTH)
  ) u_line (
      .clk  (clk),
      .rst_n(rst_n),
      .ce   (stage_enable),
      .we   (1'b1),
      .addr (ptr_q),
      .wdata(delay_in),
      .rdata(delay_out)
  );

endmodule
