// ============================================================================
// scn_mac_drain_chk.sv
// Assertions for scn_mac_drain
// ============================================================================

module scn_mac_drain_chk
  import scn_pkg::*;
#(
    parameter  int unsigned ROWS   = ArrayRows,
    localparam int unsigned CountW = $clog2(ROWS + 1),
    localparam int unsigned RowW   = $clog2(ROWS)
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      stg_arr_boundary,
    input logic                      arr_stg_chain_ready,
    input logic                      stg_arr_restore_valid,
    input logic                      arr_stg_restore_ready,
    input logic         [  ROWS-1:0] drain_pe_shift,
    input logic         [CountW-1:0] used_q,
    input logic                      buffer_push,
    input logic                      buffer_pop,
    input logic                      arr_vec_row_valid,
    input logic                      arr_vec_row_ready,
    input scn_acc_row_t              arr_vec_row,
    input logic                      arr_quant_save_valid,
    input logic                      arr_quant_save_ready,
    input scn_acc_row_t              arr_quant_save,
    input logic         [  RowW-1:0] write_ptr_q,
    input logic         [  RowW-1:0] read_ptr_q,
    input logic         [       1:0] slot_held_q
);

  // ----------------------------------------------------------------------------
  // Stager contract
  // ----------------------------------------------------------------------------

  a_boundary_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) stg_arr_boundary |-> arr_stg_chain_ready)
  else $error("%m: boundary sent while the shadow chain is busy");

  a_restore_ready_is_shift :
  assert property (@(posedge clk) disable iff (!rst_n) arr_stg_restore_ready == drain_pe_shift[0])
  else $error("%m: restore ready outside a shift cycle");

  a_ready_not_in_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      arr_stg_restore_ready |-> !arr_stg_chain_ready)
  else $error("%m: chain ready during a pass");

  a_restore_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(stg_arr_restore_valid))
  else $error("%m: restore valid unknown");

  // ----------------------------------------------------------------------------
  // Shadow chain passes
  // ----------------------------------------------------------------------------

  a_shift_rows_agree :
  assert property (@(posedge clk) disable iff (!rst_n)
      (drain_pe_shift == '0) || (drain_pe_shift == '1))
  else $error("%m: shift enables of the rows differ");

  a_pass_length :
  assert property (@(posedge clk) disable iff (!rst_n) drain_pe_shift[0] && !$past(
      drain_pe_shift[0]
  ) |-> drain_pe_shift[0] [* ROWS] ##1 !drain_pe_shift[0])
  else $error("%m: pass not exactly %0d shifts", ROWS);

  // ----------------------------------------------------------------------------
  // Drain buffer
  // ----------------------------------------------------------------------------

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      buffer_push |-> (used_q < CountW'(ROWS)) || buffer_pop)
  else $error("%m: drain buffer overflow");

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) buffer_pop |-> (used_q != '0))
  else $error("%m: drain buffer underflow");

  a_used_bound :
  assert property (@(posedge clk) disable iff (!rst_n) used_q <= CountW'(ROWS))
  else $error("%m: drain buffer count out of range");

  // ----------------------------------------------------------------------------
  // Output streams
  // ----------------------------------------------------------------------------

  a_one_output :
  assert property (@(posedge clk) disable iff (!rst_n) !(arr_vec_row_valid && arr_quant_save_valid))
  else $error("%m: row offered on both outputs");

  a_vec_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      arr_vec_row_valid && !arr_vec_row_ready |=> arr_vec_row_valid && $stable(
      arr_vec_row
  ))
  else $error("%m: epilogue row dropped or changed before ready");

  a_save_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      arr_quant_save_valid && !arr_quant_save_ready |=>
      arr_quant_save_valid && $stable(
      arr_quant_save
  ))
  else $error("%m: save row dropped or changed before ready");

  a_vec_route :
  assert property (@(posedge clk) disable iff (!rst_n) arr_vec_row_valid |-> !arr_vec_row.info.save)
  else $error("%m: partial block on the epilogue path");

  a_save_route :
  assert property (@(posedge clk) disable iff (!rst_n)
      arr_quant_save_valid |-> arr_quant_save.info.save)
  else $error("%m: complete block on the save path");

  // ----------------------------------------------------------------------------
  // Cover
  // ----------------------------------------------------------------------------

  c_restore_in_drain :
  cover property (@(posedge clk) disable iff (!rst_n)
      stg_arr_restore_valid && arr_stg_restore_ready && buffer_push);

  c_restore_only :
  cover property (@(posedge clk) disable iff (!rst_n)
      stg_arr_restore_valid && arr_stg_restore_ready && !buffer_push);

  c_output_stall :
  cover property (@(posedge clk) disable iff (!rst_n) arr_vec_row_valid && !arr_vec_row_ready);

  // ----------------------------------------------------------------------------
  // Row store
  // ----------------------------------------------------------------------------

  // A row outside the slots can only be the even row of the pair that the
  // chain completes in this cycle
  a_row_staged :
  assert property (@(posedge clk) disable iff (!rst_n)
      buffer_pop && !slot_held_q[read_ptr_q[1]] |->
      !read_ptr_q[0] && buffer_push && (write_ptr_q == read_ptr_q + RowW'(1)))
  else $error("%m: drain row read from neither a slot nor the staging register");

endmodule

bind scn_mac_drain scn_mac_drain_chk #(
    .ROWS(ROWS)
) u_scn_mac_drain_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .stg_arr_boundary     (stg_arr_boundary),
    .arr_stg_chain_ready  (arr_stg_chain_ready),
    .stg_arr_restore_valid(stg_arr_restore_valid),
    .arr_stg_restore_ready(arr_stg_restore_ready),
    .drain_pe_shift       (drain_pe_shift),
    .used_q               (used_q),
    .buffer_push          (buffer_push),
    .buffer_pop           (buffer_pop),
    .arr_vec_row_valid    (arr_vec_row_valid),
    .arr_vec_row_ready    (arr_vec_row_ready),
    .arr_vec_row          (arr_vec_row),
    .arr_quant_save_valid (arr_quant_save_valid),
    .arr_quant_save_ready (arr_quant_save_ready),
    .arr_quant_save       (arr_quant_save),
    .write_ptr_q          (write_ptr_q),
    .read_ptr_q           (read_ptr_q),
    .slot_held_q          (slot_held_q)
);
