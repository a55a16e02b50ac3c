// ============================================================================
// scn_block_acc_chk.sv
// Assertions for scn_block_acc
// ============================================================================

module scn_block_acc_chk
  import scn_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    input scn_a_lane_t       pe_bacc_a_p1,
    input scn_b_lane_t       pe_bacc_b_p1,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic              beat_valid_p2,
    input logic              beat_boundary_p2,
    input logic              beat_unit_start_p2,
    input logic              beat_span_start_p2,
    input logic        [1:0] beat_kind_p2,
    input logic              int_mode_q,
    input logic        [5:0] unit_count_q,
    input logic              half_second_q,
    input logic              part_active_q,
    input logic        [3:0] fp8_valid_q,
    input logic        [5:0] tag_delay_valid_q,
    input logic              term_valid_q,
    input logic              term_first_q,
    input logic              span_ready_q,
    input logic              int_write_p2,
    input logic              path_bacc_acc_valid,
    input logic              path_bacc_exchange,
    input logic              bacc_pe_acc_valid,
    input logic              bacc_pe_exchange
);

  localparam logic [1:0] KindInt8 = 2'd0;
  localparam logic [1:0] KindHalf = 2'd2;

  logic operands_valid;
  logic a_fp8;
  logic b_fp8;
  logic format_supported;

  assign operands_valid = pe_bacc_a_p1.valid && pe_bacc_b_p1.valid;
  assign a_fp8 = (pe_bacc_a_p1.fmt == ELEM_E4M3) || (pe_bacc_a_p1.fmt == ELEM_E5M2);
  assign b_fp8 = (pe_bacc_b_p1.fmt == ELEM_E4M3) || (pe_bacc_b_p1.fmt == ELEM_E5M2);

  always_comb begin
    unique case (pe_bacc_a_p1.scale_mode)
      SCALE_NONE:
      format_supported = (pe_bacc_a_p1.fmt == ELEM_INT8) && (pe_bacc_b_p1.fmt == ELEM_INT8);
      SCALE_E8M0_32:
      format_supported = (a_fp8 && b_fp8) ||
          ((pe_bacc_a_p1.fmt == ELEM_E2M1) && (pe_bacc_b_p1.fmt == ELEM_E2M1));
      SCALE_E4M3_16:
      format_supported = (pe_bacc_a_p1.fmt == ELEM_E2M1) && (pe_bacc_b_p1.fmt == ELEM_E2M1);
      default: format_supported = 1'b0;
    endcase
  end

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
      (pe_bacc_a_p1.boundary == pe_bacc_b_p1.boundary) &&
      (pe_bacc_a_p1.valid == pe_bacc_b_p1.valid))
  else $error("%m: A and B lanes disagree on valid or boundary");

  a_lanes_agree_on_spans :
  assert property (@(posedge clk) disable iff (!rst_n) operands_valid |->
      (pe_bacc_a_p1.span_start == pe_bacc_b_p1.span_start) &&
      (pe_bacc_a_p1.half_start == pe_bacc_b_p1.half_start) &&
      (pe_bacc_a_p1.scale_mode == pe_bacc_b_p1.scale_mode))
  else $error("%m: A and B lanes disagree on span structure");

  a_format_pair :
  assert property (@(posedge clk) disable iff (!rst_n) operands_valid |-> format_supported)
  else
    $error(
        "%m: format pair %0d x %0d mode %0d not supported",
        pe_bacc_a_p1.fmt,
        pe_bacc_b_p1.fmt,
        pe_bacc_a_p1.scale_mode
    );

  a_half_at_span_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      operands_valid && (pe_bacc_a_p1.scale_mode == SCALE_E4M3_16) && pe_bacc_a_p1.span_start
      |-> pe_bacc_a_p1.half_start)
  else $error("%m: span starts without a half start");

  // ----------------------------------------------------------------------------
  // Span structure
  // ----------------------------------------------------------------------------

  a_boundary_starts_span :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid_p2 && beat_boundary_p2 && (beat_kind_p2 != KindInt8) |->
      beat_unit_start_p2 && beat_span_start_p2)
  else $error("%m: block starts inside a span");

  a_span_start_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid_p2 && !beat_boundary_p2 && (beat_kind_p2 != KindInt8) |->
      (beat_unit_start_p2 == (unit_count_q == '0)))
  else $error("%m: span start does not match the beat count %0d", unit_count_q);

  // The stager pads every E4M3-scaled span to two halves
  a_half_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid_p2 && beat_unit_start_p2 && (beat_kind_p2 == KindHalf) && !beat_boundary_p2
      |-> (beat_span_start_p2 == half_second_q))
  else $error("%m: half span out of order");

  a_boundary_closes_span :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_boundary_p2 && !int_mode_q |-> (unit_count_q == '0))
  else $error("%m: boundary inside an open span");

  // ----------------------------------------------------------------------------
  // Terms and accumulator loop
  // ----------------------------------------------------------------------------

  a_one_term_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(part_active_q && fp8_valid_q[3]))
  else $error("%m: FP8 and E2M1 terms in one cycle");

  // The shared path takes the sum in the cycle after its last term, while
  // only the next span's first term may arrive.
  a_sum_held_for_path :
  assert property (@(posedge clk) disable iff (!rst_n)
      span_ready_q && term_valid_q |-> term_first_q)
  else $error("%m: term added to a span sum that the shared path has not taken");

  a_one_exchange_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) beat_boundary_p2 |-> !(|tag_delay_valid_q))
  else $error("%m: second boundary before the first exchange");

  a_int_write_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      int_write_p2 |-> !path_bacc_acc_valid && !path_bacc_exchange)
  else $error("%m: INT8 sum written beside an update or exchange of the path");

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

  c_fp8_span :
  cover property (@(posedge clk) disable iff (!rst_n) fp8_valid_q[3]);

  c_half_span :
  cover property (@(posedge clk) disable iff (!rst_n)
      beat_valid_p2 && (beat_kind_p2 == KindHalf) && half_second_q);

endmodule

bind scn_block_acc scn_block_acc_chk u_scn_block_acc_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .pe_bacc_a_p1       (pe_bacc_a_p1),
    .pe_bacc_b_p1       (pe_bacc_b_p1),
    .beat_valid_p2      (beat_valid_p2),
    .beat_boundary_p2   (beat_boundary_p2),
    .beat_unit_start_p2 (beat_unit_start_p2),
    .beat_span_start_p2 (beat_span_start_p2),
    .beat_kind_p2       (beat_kind_p2),
    .int_mode_q         (int_mode_q),
    .unit_count_q       (unit_count_q),
    .half_second_q      (half_second_q),
    .part_active_q      (part_active_q),
    .fp8_valid_q        (fp8_valid_q),
    .tag_delay_valid_q  (tag_valid_q),
    .term_valid_q       (term_valid_q),
    .term_first_q       (term_first_q),
    .span_ready_q       (span_ready_q),
    .int_write_p2       (int_write_p2),
    .path_bacc_acc_valid(path_bacc_acc_valid),
    .path_bacc_exchange (path_bacc_exchange),
    .bacc_pe_acc_valid  (bacc_pe_acc_valid),
    .bacc_pe_exchange   (bacc_pe_exchange)
);
