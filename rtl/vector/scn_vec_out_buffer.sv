// ============================================================================
// scn_vec_out_buffer.sv
// Two-row output buffer of a vector pipeline
// ============================================================================

module scn_vec_out_buffer #(
    parameter int unsigned WIDTH = 32
) (
    input logic clk,
    input logic rst_n,

    // A push comes only with the room that the pipeline enable reserved
    input logic             buffer_push,
    input logic [WIDTH-1:0] buffer_push_data,

    output logic             buffer_out_valid,
    input  logic             buffer_out_ready,
    output logic [WIDTH-1:0] buffer_out_data,

    // State for the next-cycle enable and the busy flags
    output logic                  buffer_pop,
    output logic [1:0]            buffer_count,
    output logic [1:0][WIDTH-1:0] buffer_entry
);

  logic [1:0]            count_q;
  logic [1:0][WIDTH-1:0] entry_q;
  logic [1:0]            count_after_pop;

  assign buffer_pop       = count_q != 2'd0 && buffer_out_ready;
  assign count_after_pop  = count_q - 2'(buffer_pop);
  assign buffer_out_valid = count_q != 2'd0;
  assign buffer_out_data  = entry_q[0];
  assign buffer_count     = count_q;
  assign buffer_entry     = entry_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else begin
      count_q <= count_after_pop + 2'(buffer_push);
    end
  end

  // The head moves up on a pop, and a push lands behind what is left
  always_ff @(posedge clk) begin
    if (buffer_pop) begin
      entry_q[0] <= entry_q[1];
    end
    if (buffer_push) begin
      entry_q[count_after_pop[0]] <= buffer_push_data;
    end
  end

endmodule
