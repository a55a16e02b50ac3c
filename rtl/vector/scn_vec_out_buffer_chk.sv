// ============================================================================
// scn_vec_out_buffer_chk.sv
// Output buffer assertions
// ============================================================================

module scn_vec_out_buffer_chk #(
    parameter int unsigned WIDTH = 32
) (
    input logic             clk,
    input logic             rst_n,
    input logic             buffer_push,
    input logic             buffer_out_valid,
    input logic             buffer_out_ready,
    input logic [WIDTH-1:0] buffer_out_data,
    input logic [      1:0] count_q,
    input logic [      1:0] count_after_pop
);

  // The pipeline enable reserves a row for every push
  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) buffer_push |-> count_after_pop < 2'd2)
  else $error("%m: row pushed into a full buffer");

  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count_q <= 2'd2)
  else $error("%m: buffer count %0d", count_q);

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      buffer_out_valid && !buffer_out_ready |=> buffer_out_valid && $stable(
      buffer_out_data
  ))
  else $error("%m: output row changed before it was taken");

endmodule

bind scn_vec_out_buffer scn_vec_out_buffer_chk #(
    .WIDTH(WIDTH)
) u_scn_vec_out_buffer_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .buffer_push     (buffer_push),
    .buffer_out_valid(buffer_out_valid),
    .buffer_out_ready(buffer_out_ready),
    .buffer_out_data (buffer_out_data),
    .count_q         (count_q),
    .count_after_pop (count_after_pop)
);
