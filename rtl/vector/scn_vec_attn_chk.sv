// ============================================================================
// scn_vec_attn_chk.sv
// Attention epilogue assertions
// ============================================================================

module scn_vec_attn_chk
  import scn_pkg::*;
(
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   arr_attn_row_valid,
    input logic                                   attn_arr_row_ready,
    input scn_acc_row_t                           arr_attn_row,
    input logic                                   attn_vec_row_valid,
    input logic                                   vec_attn_row_ready,
    input scn_acc_row_t                           attn_vec_row,
    input logic          [SpadWordBits-1:0]       attn_vec_values,
    input logic          [  VecRdLanes-1:0]       attn_spad_req_valid,
    input scn_spad_req_t [  VecRdLanes-1:0]       attn_spad_req,
    input logic          [  VecRdLanes-1:0]       spad_attn_req_ready,
    input logic                                   advance,
    input logic                                   start,
    input logic                                   start_score,
    input logic                                   load_pop,
    input logic                                   load_head,
    input logic          [             1:0]       load_complete,
    input logic          [             4:0]       start_row,
    input logic                                   row_done,
    input logic          [             4:0]       done_row,
    input logic                                   done_score,
    input logic          [             5:0]       score_flight_limit,
    input logic                                   tile_max_valid,
    input logic                                   tile_max_expected,
    input logic                                   sum_valid,
    input logic                                   sum_expected,
    input logic                                   serial_valid,
    input logic                                   serial_last,
    input logic          [             3:0][31:0] serial_data,
    input logic          [             3:0][31:0] serial_output,
    input logic          [            31:0]       serial_scale,
    input logic                                   serial_score,
    input logic          [             3:0][31:0] scale_a,
    input logic          [            31:0]       scale_b,
    input logic          [             3:0][31:0] pv
);

  // ----------------------------------------------------------------------------
  // Handshakes
  // ----------------------------------------------------------------------------

  a_in_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      arr_attn_row_valid && !attn_arr_row_ready |=> arr_attn_row_valid && $stable(
      arr_attn_row
  ))
  else $error("%m: attention row changed before it was taken");

  a_in_attention :
  assert property (@(posedge clk) disable iff (!rst_n)
      arr_attn_row_valid |-> arr_attn_row.info.attn.op != EPI_GEMM && !arr_attn_row.info.save)
  else $error("%m: a block without an attention epilogue was steered here");

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      attn_vec_row_valid && !vec_attn_row_ready
      |=> attn_vec_row_valid && $stable(
      attn_vec_row
  ) && $stable(
      attn_vec_values
  ))
  else $error("%m: attention output changed before it was taken");

  a_values_only_score :
  assert property (@(posedge clk) disable iff (!rst_n)
      attn_vec_row_valid && attn_vec_values != '0 |-> attn_vec_row.info.attn.op == EPI_ATTN_S)
  else $error("%m: row values sent with a PV row");

  for (genvar lane = 0; lane < VecRdLanes; lane++) begin : g_lane
    a_hold_until_grant :
    assert property (@(posedge clk) disable iff (!rst_n)
        attn_spad_req_valid[lane] && !spad_attn_req_ready[lane]
        |=> attn_spad_req_valid[lane] && $stable(
        attn_spad_req[lane]
    ))
    else $error("%m: attention read dropped before its grant");

    a_read_only :
    assert property (@(posedge clk) disable iff (!rst_n)
        attn_spad_req_valid[lane] |-> !attn_spad_req[lane].write)
    else $error("%m: attention lane issued a write");
  end

  // ----------------------------------------------------------------------------
  // Sequencing
  // ----------------------------------------------------------------------------

  a_pop_complete :
  assert property (@(posedge clk) disable iff (!rst_n) load_pop |-> load_complete[load_head])
  else $error("%m: entry left before its reads returned");

  // The release and the lane operands are registered a cycle ahead, and
  // must match the chunk that the serializer presents
  a_pop_in_step :
  assert property (@(posedge clk) disable iff (!rst_n) load_pop == (advance && serial_last))
  else $error("%m: entry release out of step with the last chunk");

  a_operands_in_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      serial_valid |-> pv == serial_data && scale_b == serial_scale
      && scale_a == (serial_score ? serial_data : serial_output))
  else $error("%m: lane operands out of step with the serializer");

  // Rows in flight, in the order they started
  localparam int unsigned OrderDepth = 16;
  localparam int unsigned OrderW = $clog2(OrderDepth);

  typedef struct packed {
    logic [4:0] row;
    logic       score;
  } order_t;

  order_t [OrderDepth-1:0] order_q;
  logic   [    OrderW-1:0] order_head_q;
  logic   [    OrderW-1:0] order_tail_q;
  logic   [      OrderW:0] order_count_q;
  logic   [           5:0] score_flight_q;
  logic                    row_leave;

  assign row_leave = advance && row_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_head_q   <= '0;
      order_tail_q   <= '0;
      order_count_q  <= '0;
      score_flight_q <= '0;
    end else begin
      if (start) begin
        order_q[order_tail_q] <= '{row: start_row, score: start_score};
        order_tail_q          <= order_tail_q + OrderW'(1);
      end
      if (row_leave) begin
        order_head_q <= order_head_q + OrderW'(1);
      end
      order_count_q  <= order_count_q + (OrderW + 1)'(start) - (OrderW + 1)'(row_leave);
      score_flight_q <= score_flight_q + 6'(start && start_score) - 6'(row_leave && done_score);
    end
  end

  a_order_room :
  assert property (@(posedge clk) disable iff (!rst_n) order_count_q < (OrderW + 1)'(OrderDepth))
  else $error("%m: %0d rows in flight", order_count_q);

  // Every row leaves at the output stage of the S path, so none overtakes
  // the row ahead of it
  a_leave_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_leave |-> order_count_q != '0 && order_q[order_head_q].row == done_row
      && order_q[order_head_q].score == done_score)
  else $error("%m: row %0d left out of the order it started in", done_row);

  // Rows start at least eight cycles apart, which bounds the S rows that
  // hold a side entry
  a_side_room :
  assert property (@(posedge clk) disable iff (!rst_n) score_flight_q <= score_flight_limit)
  else $error("%m: %0d S rows in flight", score_flight_q);

  // ----------------------------------------------------------------------------
  // Stage alignment
  // ----------------------------------------------------------------------------

  a_tile_max_stage :
  assert property (@(posedge clk) disable iff (!rst_n)
      advance |-> tile_max_valid == tile_max_expected)
  else $error("%m: tile maximum out of step with its row");

  a_sum_stage :
  assert property (@(posedge clk) disable iff (!rst_n) advance |-> sum_valid == sum_expected)
  else $error("%m: tile sum out of step with its row");

endmodule

bind scn_vec_attn scn_vec_attn_chk u_scn_vec_attn_chk (
    .clk(clk),
    .rst_n(rst_n),
    .arr_attn_row_valid(arr_attn_row_valid),
    .attn_arr_row_ready(attn_arr_row_ready),
    .arr_attn_row(arr_attn_row),
    .attn_vec_row_valid(attn_vec_row_valid),
    .vec_attn_row_ready(vec_attn_row_ready),
    .attn_vec_row(attn_vec_row),
    .attn_vec_values(attn_vec_values),
    .attn_spad_req_valid(attn_spad_req_valid),
    .attn_spad_req(attn_spad_req),
    .spad_attn_req_ready(spad_attn_req_ready),
    .advance(advance),
    .start(start),
    .start_score(start_score),
    .load_pop(load_pop),
    .load_head(load_head),
    .load_complete(load_complete),
    .start_row(load_row[start_entry].row),
    .row_done(row_done),
    .done_row(out_tag.row),
    .done_score(score_out),
    .score_flight_limit(6'((SOutStage + 2 * Chunks) / Chunks)),
    .tile_max_valid(tile_max_valid),
    .tile_max_expected  (valid_q[TileMaxStage] && tag_q[TileMaxStage].score
                         && tag_q[TileMaxStage].chunk == '0),
    .sum_valid(sum_valid),
    .sum_expected(valid_q[SumStage] && tag_q[SumStage].score && tag_q[SumStage].chunk == '0),
    .serial_valid(serial_valid_q),
    .serial_last(serial_last),
    .serial_data(serial_row.data[ChunkLanes*serial_chunk_q+:ChunkLanes]),
    .serial_output(load_output[serial_entry_q][serial_chunk_q]),
    .serial_scale(tag_s0.score ? serial_row.info.attn.softmax_scale : serial_values[2*Fp32W+:Fp32W]),
    .serial_score(tag_s0.score),
    .scale_a(scale_a_q),
    .scale_b(scale_b_q),
    .pv(pv_q)
);
