// ============================================================================
// scn_vector_chk.sv
// Vector epilogue assertions
// ============================================================================

module scn_vector_chk
  import scn_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic                             vec_quant_row_valid,
    input logic                             vec_quant_row_ready,
    input scn_acc_row_t                     vec_quant_row,
    input logic          [  VecRdLanes-1:0] vec_spad_req_valid,
    input scn_spad_req_t [  VecRdLanes-1:0] vec_spad_req,
    input logic          [  VecRdLanes-1:0] spad_vec_req_ready,
    input logic          [  VecRdLanes-1:0] spad_vec_rdata_valid,
    input logic          [  VecRdLanes-1:0] return_valid,
    input logic                             launch,
    input logic                             fetch_idle,
    input logic                             cmd_vec_job_valid,
    input logic                             cmd_vec_job_ready,
    input scn_vec_cmd_t                     cmd_vec_job,
    input logic                             job_row_valid,
    input logic                             job_row_ready,
    input scn_acc_row_t                     job_row,
    input logic          [  VecRdLanes-1:0] job_req_valid,
    input scn_spad_req_t [  VecRdLanes-1:0] job_req,
    input logic          [  VecRdLanes-1:0] job_req_ready,
    input logic          [  VecRdLanes-1:0] fetch_req_ready,
    input logic                             select_job_q,
    input logic                             source_in_block_q,
    input logic                             func_row_valid,
    input logic                             func_row_ready,
    input logic                             func_in_gelu,
    input logic                             func_lanes_empty,
    input logic                             arr_vec_row_valid,
    input logic                             arr_vec_row_ready,
    input scn_acc_row_t                     arr_vec_row,
    input logic          [  VecRdLanes-1:0] attn_req_ready,
    input logic          [  VecRdLanes-1:0] attn_return_valid,
    input logic                             select_attn_q,
    input logic                             out_in_block_q,
    input logic                             merge_valid,
    input logic                             merge_ready,
    input logic                             merge_last_row,
    input logic          [SpadWordBits-1:0] vec_quant_values
);

  // ----------------------------------------------------------------------------
  // Array rows and the attention merge
  // ----------------------------------------------------------------------------

  a_arr_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      arr_vec_row_valid && !arr_vec_row_ready |=> arr_vec_row_valid && $stable(
      arr_vec_row
  ))
  else $error("%m: array row changed before it was taken");

  // The source may change with the take of a block's last row
  a_merge_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_in_block_q && !(merge_valid && merge_ready && merge_last_row)
      |=> $stable(
      select_attn_q
  ))
  else $error("%m: output source switched inside a block");

  a_values_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      vec_quant_row_valid && !vec_quant_row_ready |=> $stable(
      vec_quant_values
  ))
  else $error("%m: row values changed before the row was taken");

  // ----------------------------------------------------------------------------
  // VECTOR tiles
  // ----------------------------------------------------------------------------

  a_job_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_vec_job_valid && !cmd_vec_job_ready |=> cmd_vec_job_valid && $stable(
      cmd_vec_job
  ))
  else $error("%m: VECTOR tile changed before it was taken");

  // Every VECTOR tile names a known operation
  a_job_supported :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_vec_job_valid |-> cmd_vec_job.op inside {VOP_ELEMENTWISE, VOP_SOFTMAX, VOP_LAYERNORM, VOP_DWCONV})
  else $error("%m: VECTOR operation %0d is unknown", cmd_vec_job.op);

  a_tile_row_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_row_valid && !job_row_ready |=> job_row_valid && $stable(
      job_row
  ))
  else $error("%m: tile row changed before it was taken");

  // Tile rows leave in order, row 0 first
  logic [4:0] next_tile_row_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_tile_row_q <= '0;
    end else if (job_row_valid && job_row_ready) begin
      next_tile_row_q <= job_row.last_row ? 5'd0 : job_row.row + 5'd1;
    end
  end

  a_tile_row_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_row_valid |-> job_row.row == next_tile_row_q)
  else $error("%m: tile row %0d out of order", job_row.row);

  a_source_held :
  assert property (@(posedge clk) disable iff (!rst_n) source_in_block_q |=> $stable(select_job_q))
  else $error("%m: input source switched inside a block");

  a_tile_row_in_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_row_valid && job_row_ready |-> select_job_q)
  else $error("%m: tile row taken while the array owns the input");

  // ----------------------------------------------------------------------------
  // GELU stage
  // ----------------------------------------------------------------------------

  // A row without GELU passes only behind an empty GELU stage
  a_func_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      func_row_valid && func_row_ready && !func_in_gelu |-> func_lanes_empty)
  else $error("%m: row overtook a GELU row");

  a_output_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      vec_quant_row_valid && !vec_quant_row_ready
      |=> vec_quant_row_valid && $stable(
      vec_quant_row
  ))
  else $error("%m: output row changed before it was taken");

  a_launch_idle :
  assert property (@(posedge clk) disable iff (!rst_n) launch |-> fetch_idle)
  else $error("%m: prefetch launched while the last one is issuing");

  for (genvar lane = 0; lane < VecRdLanes; lane++) begin : g_lane
    a_read_only :
    assert property (@(posedge clk) disable iff (!rst_n)
        vec_spad_req_valid[lane] |-> !vec_spad_req[lane].write)
    else $error("%m: vector lane issued a write");

    a_hold_until_grant :
    assert property (@(posedge clk) disable iff (!rst_n)
        vec_spad_req_valid[lane] && !spad_vec_req_ready[lane]
        |=> vec_spad_req_valid[lane] && $stable(
        vec_spad_req[lane]
    ))
    else $error("%m: read request dropped before its grant");

    a_lane_one_owner :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
        {job_req_ready[lane], fetch_req_ready[lane], attn_req_ready[lane]}
    ))
    else $error("%m: one grant went to two lane users");

    a_attn_data_on_time :
    assert property (@(posedge clk) disable iff (!rst_n)
        attn_return_valid[lane] |-> spad_vec_rdata_valid[lane])
    else $error("%m: attention read data missing at the fixed latency");

    a_job_hold_until_grant :
    assert property (@(posedge clk) disable iff (!rst_n)
        job_req_valid[lane] && !job_req_ready[lane] |=> job_req_valid[lane] && $stable(
        job_req[lane]
    ))
    else $error("%m: tile read dropped before its grant");

    a_data_on_time :
    assert property (@(posedge clk) disable iff (!rst_n)
        return_valid[lane] |-> spad_vec_rdata_valid[lane])
    else $error("%m: read data missing at the fixed latency");
  end

endmodule

bind scn_vector scn_vector_chk u_scn_vector_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .vec_quant_row_valid (vec_quant_row_valid),
    .vec_quant_row_ready (vec_quant_row_ready),
    .vec_quant_row       (vec_quant_row),
    .vec_spad_req_valid  (vec_spad_req_valid),
    .vec_spad_req        (vec_spad_req),
    .spad_vec_req_ready  (spad_vec_req_ready),
    .spad_vec_rdata_valid(spad_vec_rdata_valid),
    .return_valid        (u_fetch.return_last_valid),
    .launch              (launch),
    .fetch_idle          (fetch_idle),
    .cmd_vec_job_valid   (cmd_vec_job_valid),
    .cmd_vec_job_ready   (cmd_vec_job_ready),
    .cmd_vec_job         (cmd_vec_job),
    .job_row_valid       (job_row_valid),
    .job_row_ready       (job_row_ready),
    .job_row             (job_row),
    .job_req_valid       (job_req_valid),
    .job_req             (job_req),
    .job_req_ready       (job_req_ready),
    .fetch_req_ready     (fetch_req_ready),
    .select_job_q        (select_job_q),
    .source_in_block_q   (source_in_block_q),
    .func_row_valid      (valid_q[Stages]),
    .func_row_ready      (func_row_ready),
    .func_in_gelu        (u_func.in_gelu),
    .func_lanes_empty    (u_func.lanes_empty),
    .arr_vec_row_valid   (arr_vec_row_valid),
    .arr_vec_row_ready   (arr_vec_row_ready),
    .arr_vec_row         (arr_vec_row),
    .attn_req_ready      (attn_req_ready),
    .attn_return_valid   (u_attn.u_load.return_valid),
    .select_attn_q       (select_attn_q),
    .out_in_block_q      (out_in_block_q),
    .merge_valid         (merge_valid),
    .merge_ready         (merge_ready),
    .merge_last_row      (merge_row.row.last_row),
    .vec_quant_values    (vec_quant_values)
);
