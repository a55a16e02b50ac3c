// ============================================================================
// scn_quantizer_chk.sv
// Quantizer and write-back assertions
// ============================================================================

module scn_quantizer_chk
  import scn_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input logic                               vec_quant_row_valid,
    input logic                               vec_quant_row_ready,
    input scn_acc_row_t                       vec_quant_row,
    input logic                               arr_quant_save_valid,
    input logic                               arr_quant_save_ready,
    input logic          [WbWrLanes-1:0]      wb_spad_req_valid,
    input scn_spad_req_t [WbWrLanes-1:0]      wb_spad_req,
    input logic          [WbWrLanes-1:0]      spad_wb_req_ready,
    input logic                               quant_cmd_blk_done_valid,
    input logic                               quant_stg_save_ack_valid,
    input scn_blk_info_t                      active_info,
    input logic          [          1:0]      nv_valid,
    input logic          [          1:0][7:0] nv_scale,
    input logic                               advance,
    input logic                               prescale_advance,
    input logic                               lane_advance,
    input logic                               wb_ready
);

  // Every layout part keeps its own copy of the stage enable
  a_advance_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
      prescale_advance == advance && lane_advance == advance && wb_ready == advance)
  else $error("%m: stage enable copies differ");

  // Lanes 4 and 5 carry FP32 and save rows, and otherwise only the second
  // scale run of output format 5
  a_second_run_nv_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      (wb_spad_req_valid[4] || wb_spad_req_valid[5]) && !active_info.save
      && active_info.out_fmt != OUT_FP32 |-> active_info.out_fmt == OUT_NVFP4)
  else $error("%m: second scale run written for output format %0d", active_info.out_fmt);

  // E4M3 scale codes are never negative, and 0x7F only marks a NaN half
  for (genvar half = 0; half < 2; half++) begin : g_half
    a_nv_scale_positive :
    assert property (@(posedge clk) disable iff (!rst_n) nv_valid[half] |-> !nv_scale[half][7])
    else $error("%m: negative E4M3 scale code %h", nv_scale[half]);
  end

  a_one_input :
  assert property (@(posedge clk) disable iff (!rst_n) !(vec_quant_row_ready && arr_quant_save_ready))
  else $error("%m: both inputs ready in one cycle");

  a_input_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      vec_quant_row_valid && !vec_quant_row_ready |=> vec_quant_row_valid && $stable(
      vec_quant_row
  ))
  else $error("%m: epilogue row changed before it was taken");

  a_one_completion :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(quant_cmd_blk_done_valid && quant_stg_save_ack_valid))
  else $error("%m: block completion and save acknowledge together");

  for (genvar lane = 0; lane < WbWrLanes; lane++) begin : g_lane
    a_write_only :
    assert property (@(posedge clk) disable iff (!rst_n)
        wb_spad_req_valid[lane] |-> wb_spad_req[lane].write)
    else $error("%m: write-back lane issued a read");

    a_hold_until_grant :
    assert property (@(posedge clk) disable iff (!rst_n)
        wb_spad_req_valid[lane] && !spad_wb_req_ready[lane] |=> wb_spad_req_valid[lane] && $stable(
        wb_spad_req[lane]
    ))
    else $error("%m: write request dropped before its grant");
  end

endmodule

bind scn_quantizer scn_quantizer_chk u_scn_quantizer_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .vec_quant_row_valid     (vec_quant_row_valid),
    .vec_quant_row_ready     (vec_quant_row_ready),
    .vec_quant_row           (vec_quant_row),
    .arr_quant_save_valid    (arr_quant_save_valid),
    .arr_quant_save_ready    (arr_quant_save_ready),
    .wb_spad_req_valid       (wb_spad_req_valid),
    .wb_spad_req             (wb_spad_req),
    .spad_wb_req_ready       (spad_wb_req_ready),
    .quant_cmd_blk_done_valid(quant_cmd_blk_done_valid),
    .quant_stg_save_ack_valid(quant_stg_save_ack_valid),
    .active_info             (u_wb.active_q.info),
    .nv_valid                ({2{valid_s21 && meta_s21.info.out_fmt == OUT_NVFP4}}),
    .nv_scale                (nv_scale_s21),
    .advance                 (advance),
    .prescale_advance        (u_prescale.prescale_enable),
    .lane_advance            (g_lane[0].u_lane.advance),
    .wb_ready                (u_wb.ready_s27)
);
