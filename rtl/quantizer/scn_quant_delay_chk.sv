// ============================================================================
// scn_quant_delay_chk.sv
// RAM delay line against a register model
// ============================================================================

module scn_quant_delay_chk #(
    parameter int unsigned WIDTH = 1024,
    parameter int unsigned DEPTH = 20
) (
    input logic             clk,
    input logic             rst_n,
    input logic             quant_delay_enable,
    input logic [WIDTH-1:0] quant_delay_data_s0,
    input logic [WIDTH-1:0] delay_quant_data_sn
);

  localparam int unsigned CountW = $clog2(DEPTH + 1);

  // Model delay line
  logic [ DEPTH-1:0][WIDTH-1:0] model_q;
  logic [CountW-1:0]            filled_q;

  always_ff @(posedge clk) begin
    if (quant_delay_enable) begin
      model_q <= {model_q[DEPTH-2:0], quant_delay_data_s0};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filled_q <= '0;
    end else if (quant_delay_enable && filled_q != CountW'(DEPTH)) begin
      filled_q <= filled_q + CountW'(1);
    end
  end

  // The output must also hold between advances
  a_delay_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      filled_q == CountW'(DEPTH) |-> delay_quant_data_sn == model_q[DEPTH-1])
  else $error("%m: delay line output differs from its model");

  c_full :
  cover property (@(posedge clk) disable iff (!rst_n)
      filled_q == CountW'(DEPTH) && !quant_delay_enable);

endmodule

bind scn_quant_delay scn_quant_delay_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_scn_quant_delay_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .quant_delay_enable (quant_delay_enable),
    .quant_delay_data_s0(quant_delay_data_s0),
    .delay_quant_data_sn(delay_quant_data_sn)
);
