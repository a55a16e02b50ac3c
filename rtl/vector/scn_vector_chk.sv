// ============================================================================
// scn_vector_chk.sv
// Vector epilogue assertions
// ============================================================================

module scn_vector_chk
  import scn_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           vec_quant_row_valid,
    input logic                           vec_quant_row_ready,
    input scn_acc_row_t                   vec_quant_row,
    input logic          [VecRdLanes-1:0] vec_spad_req_valid,
    input scn_spad_req_t [VecRdLanes-1:0] vec_spad_req,
    input logic          [VecRdLanes-1:0] spad_vec_req_ready,
    input logic          [VecRdLanes-1:0] spad_vec_rdata_valid,
    input logic          [VecRdLanes-1:0] return_valid,
    input logic                           launch,
    input logic                           fetch_idle
);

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
    .fetch_idle          (fetch_idle)
);
