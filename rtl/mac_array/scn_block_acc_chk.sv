// ============================================================================
// scn_block_acc_chk.sv
// Assertions for scn_block_acc
// ============================================================================

module scn_block_acc_chk
  import scn_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    input scn_a_lane_t        pe_bacc_a_p1,
    input scn_b_lane_t        pe_bacc_b_p1,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic               beat_valid_p2,
    input logic               beat_boundary_p2,
    input logic               beat_span_start_p2,
    input logic               beat_int_p2,
    input logic        [ 5:0] span_count_q,
    input logic               launch_tag_valid_s1,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic        [11:2] span_valid_q,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        [11:2] tag_valid_q,
    input logic               bacc_pe_acc_valid,
    input logic               bacc_pe_exchange
);

  logic operands_valid;
  logic format_supported;

  assign operands_valid = pe_bacc_a_p1.valid && pe_bacc_b_p1.valid;
  assign format_supported = ((pe_bacc_a_p1.fmt == ELEM_E2M1) &&
                             (pe_bacc_a_p1.scale_mode == SCALE_E8M0_32)) ||
                            ((pe_bacc_a_p1.fmt == ELEM_INT8) &&
                             (pe_bacc_a_p1.scale_mode == SCALE_NONE));

  // ----------------------------------------------------------------------------
  // Operand lanes
  // ----------------------------------------------------------------------------

  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {pe_bacc_a_p1.valid, pe_bacc_a_p1.boundary, pe_bacc_b_p1.valid, pe_bacc_b_p1.boundary}
  ))
  else $error("%m: operand control unknown");

  a_lanes_agree :
  assert property (@(posedge clk) disable iff (!rst_n)
      pe_bacc_a_p1.boundary == pe_bacc_b_p1.boundary)
  else $error("%m: A and B lanes disagree on the boundary");

  a_format_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      operands_valid |-> (pe_bacc_a_p1.fmt == pe_bacc_b_p1.fmt) && format_supported)
  else
    $error(
        "%m: format pair %0d x %0d mode %0d not built",
        pe_bacc_a_p1.fmt,
        pe_bacc_b_p1.fmt,
        pe_bacc_a_p1.scale_mode
    );

  // ----------------------------------------------------------------------------
  // Span structure
  // ----------------------------------------------------------------------------

  a_boundary_starts_span :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid_p2 && beat_boundary_p2 && !beat_int_p2 |-> beat_span_start_p2)
  else $error("%m: block starts inside a span");

  a_span_start_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid_p2 && !beat_boundary_p2 && !beat_int_p2 |->
      (beat_span_start_p2 == (span_count_q == '0)))
  else $error("%m: span start does not match the beat count %0d", span_count_q);

  a_boundary_closes_span :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_boundary_p2 && !beat_int_p2 |-> (span_count_q == '0))
  else $error("%m: boundary inside an open span");

  // ----------------------------------------------------------------------------
  // Accumulator loop
  // ----------------------------------------------------------------------------

  a_one_span_in_loop :
  assert property (@(posedge clk) disable iff (!rst_n)
      span_valid_q[5] |-> !(|span_valid_q[11:6]) && !(|tag_valid_q[11:6]))
  else $error("%m: accumulator read while an update is in flight");

  a_one_exchange_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) launch_tag_valid_s1 |-> !(|tag_valid_q))
  else $error("%m: second boundary before the first exchange");

  a_exchange_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(bacc_pe_exchange && bacc_pe_acc_valid))
  else $error("%m: exchange and update in one cycle");

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {bacc_pe_exchange, bacc_pe_acc_valid}
  ))
  else $error("%m: output control unknown");

  // ----------------------------------------------------------------------------
  // Cover
  // ----------------------------------------------------------------------------

  c_boundary_with_data :
  cover property (@(posedge clk) disable iff (!rst_n) beat_boundary_p2 && beat_valid_p2);

  c_flush :
  cover property (@(posedge clk) disable iff (!rst_n) beat_boundary_p2 && !beat_valid_p2);

endmodule

bind scn_block_acc scn_block_acc_chk u_scn_block_acc_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .pe_bacc_a_p1       (pe_bacc_a_p1),
    .pe_bacc_b_p1       (pe_bacc_b_p1),
    .beat_valid_p2      (beat_valid_p2),
    .beat_boundary_p2   (beat_boundary_p2),
    .beat_span_start_p2 (beat_span_start_p2),
    .beat_int_p2        (beat_int_p2),
    .span_count_q       (span_count_q),
    .launch_tag_valid_s1(launch_tag_valid_s1),
    .span_valid_q       (u_add.span_valid_q),
    .tag_valid_q        (u_add.tag_valid_q),
    .bacc_pe_acc_valid  (bacc_pe_acc_valid),
    .bacc_pe_exchange   (bacc_pe_exchange)
);
