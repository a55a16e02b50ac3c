// ============================================================================
// scn_vec_norm_chk.sv
// SOFTMAX and LAYERNORM row assertions
// ============================================================================

module scn_vec_norm_chk
  import scn_pkg::*;
  import scn_vec_stage_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic               job_norm_row_valid,
    input logic               norm_job_row_ready,
    input scn_acc_row_t       job_norm_row,
    input logic               norm_vec_row_valid,
    input logic               vec_norm_row_ready,
    input scn_acc_row_t       norm_vec_row,
    input logic               advance,
    input logic               row_done,
    input logic         [5:0] flight_q,
    input logic               info_head_used,
    input logic               softmax_out_valid,
    input logic               norm_out_valid,
    input logic               softmax_max_valid,
    input logic               softmax_max_expected,
    input logic               softmax_sum_valid,
    input logic               softmax_sum_expected,
    input logic               norm_sum_valid,
    input logic               norm_sum_expected,
    input logic               norm_square_valid,
    input logic               norm_square_expected,
    input logic               serial_valid_q,
    input logic         [2:0] serial_chunk_q,
    input logic               row_start
);

  // ----------------------------------------------------------------------------
  // Handshakes
  // ----------------------------------------------------------------------------

  a_in_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_norm_row_valid && !norm_job_row_ready |=> job_norm_row_valid && $stable(
      job_norm_row
  ))
  else $error("%m: tile row changed before it was taken");

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      norm_vec_row_valid && !vec_norm_row_ready |=> norm_vec_row_valid && $stable(
      norm_vec_row
  ))
  else $error("%m: output row changed before it was taken");

  // ----------------------------------------------------------------------------
  // Rows in flight
  // ----------------------------------------------------------------------------

  a_one_pipeline :
  assert property (@(posedge clk) disable iff (!rst_n) !(softmax_out_valid && norm_out_valid))
  else $error("%m: both pipelines returned a chunk in the same cycle");

  a_flight_count :
  assert property (@(posedge clk) disable iff (!rst_n) advance && row_done |-> flight_q != '0)
  else $error("%m: a row left that was not counted in");

  // Rows start at least eight cycles apart
  a_flight_bound :
  assert property (@(posedge clk) disable iff (!rst_n) flight_q <= 6'((LayernormStages + 16) / 8))
  else $error("%m: %0d rows in flight", flight_q);

  // The row-rate units take one input per row, so a row starts only after
  // the last chunk of the row before it
  a_row_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_start |-> !serial_valid_q || serial_chunk_q == 3'd7)
  else $error("%m: row started after chunk %0d of the row before", serial_chunk_q);

  a_info_for_row :
  assert property (@(posedge clk) disable iff (!rst_n) row_done |-> info_head_used)
  else $error("%m: row left without its block description");

  // ----------------------------------------------------------------------------
  // Reduction timing
  // ----------------------------------------------------------------------------

  // The reductions are taken at a fixed stage, so each must finish exactly
  // there
  a_softmax_max_stage :
  assert property (@(posedge clk) disable iff (!rst_n) softmax_max_valid == softmax_max_expected)
  else $error("%m: softmax maximum off its stage");

  a_softmax_sum_stage :
  assert property (@(posedge clk) disable iff (!rst_n) softmax_sum_valid == softmax_sum_expected)
  else $error("%m: softmax sum off its stage");

  a_norm_sum_stage :
  assert property (@(posedge clk) disable iff (!rst_n) norm_sum_valid == norm_sum_expected)
  else $error("%m: layer normalization sum off its stage");

  a_norm_square_stage :
  assert property (@(posedge clk) disable iff (!rst_n) norm_square_valid == norm_square_expected)
  else $error("%m: layer normalization square sum off its stage");

endmodule

bind scn_vec_norm scn_vec_norm_chk u_scn_vec_norm_chk (
    .clk(clk),
    .rst_n(rst_n),
    .job_norm_row_valid(job_norm_row_valid),
    .norm_job_row_ready(norm_job_row_ready),
    .job_norm_row(job_norm_row),
    .norm_vec_row_valid(norm_vec_row_valid),
    .vec_norm_row_ready(vec_norm_row_ready),
    .norm_vec_row(norm_vec_row),
    .advance(advance),
    .row_done(row_done),
    .flight_q(flight_q),
    .info_head_used(u_desc.used_q[u_desc.head_q]),
    .softmax_out_valid(softmax_tag_out.valid),
    .norm_out_valid(norm_tag_out.valid),
    .softmax_max_valid(u_softmax.max_valid),
    .softmax_max_expected(u_softmax.valid_q[u_softmax.MaxStage]
                          && u_softmax.tag_q[u_softmax.MaxStage].chunk == 3'd0),
    .softmax_sum_valid(u_softmax.sum_valid),
    .softmax_sum_expected(u_softmax.valid_q[u_softmax.SumStage]
                          && u_softmax.tag_q[u_softmax.SumStage].chunk == 3'd0),
    .norm_sum_valid(u_layernorm.sum_valid),
    .norm_sum_expected   (u_layernorm.valid_q[u_layernorm.SumStage]
                          && u_layernorm.tag_q[u_layernorm.SumStage].chunk == 3'd0),
    .norm_square_valid(u_layernorm.square_valid),
    .norm_square_expected(u_layernorm.valid_q[u_layernorm.SquareSumStage]
                          && u_layernorm.tag_q[u_layernorm.SquareSumStage].chunk == 3'd0),
    .serial_valid_q(serial_valid_q),
    .serial_chunk_q(serial_chunk_q),
    .row_start(in_take && in_norm)
);
