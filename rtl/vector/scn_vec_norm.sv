// ============================================================================
// scn_vec_norm.sv
// SOFTMAX and LAYERNORM rows of VECTOR tiles
// ============================================================================

module scn_vec_norm
  import scn_pkg::*;
#(
    parameter int unsigned LANES = VecLanes
) (
    input logic clk,
    input logic rst_n,

    // Rows from the tile reader
    input  logic                     job_norm_row_valid,
    output logic                     norm_job_row_ready,
    input  scn_acc_row_t             job_norm_row,
    input  scn_vec_op_e              job_norm_op,
    input  logic         [      5:0] job_norm_count,
    input  logic         [Fp32W-1:0] job_norm_eps,

    // Rows to the epilogue
    output logic         norm_vec_row_valid,
    input  logic         vec_norm_row_ready,
    output scn_acc_row_t norm_vec_row,

    output logic [NumCtx-1:0] norm_vec_busy
);

  localparam int unsigned ChunkLanes = 4;
  localparam int unsigned Chunks = LANES / ChunkLanes;
  localparam int unsigned InfoDepth = 4;
  localparam int unsigned FlightW = 6;
  localparam int unsigned ChunkW = 3;

  if (Chunks != 8) begin : g_lane_check
    $error("scn_vec_norm: a row must take eight chunks of four lanes");
  end

  // ----------------------------------------------------------------------------
  // Entry
  // ----------------------------------------------------------------------------

  // Rows of one operation follow each other at one per eight cycles. A row
  // of the other operation, or one that passes through, waits until the
  // rows in flight have left, so rows leave in order.
  logic                                   advance;
  logic                                   advance_next;
  logic                                   out_push;
  logic                                   out_pop;
  logic                                   out_full;
  logic          [        1:0]            out_count;
  logic                                   in_norm;
  logic                                   in_softmax_op;
  logic                                   in_take;
  logic                                   serial_valid_q;
  logic                                   serial_last;
  logic          [ ChunkW-1:0]            serial_chunk_q;
  logic          [  LANES-1:0][Fp32W-1:0] serial_data_q;
  logic          [        4:0]            serial_row_q;
  logic                                   serial_last_row_q;
  logic                                   serial_softmax_q;
  logic          [        5:0]            serial_count_q;
  logic          [  Fp32W-1:0]            serial_eps_q;
  logic          [FlightW-1:0]            flight_q;
  logic                                   flight_softmax_q;
  logic                                   in_block_q;
  logic                                   info_push;
  logic                                   info_pop;
  logic                                   info_room;
  scn_blk_info_t                          info_head;
  logic          [ NumCtx-1:0]            info_busy;
  logic                                   row_done;

  // The stages advance on a registered enable. A row that leaves goes into
  // a two-row buffer, and the enable of the next cycle is set while the
  // buffer keeps a free row after this cycle.
  assign out_full     = out_count == 2'd2 || (out_count == 2'd1 && out_push);
  assign advance_next = !out_full || out_pop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      advance <= 1'b1;
    end else begin
      advance <= advance_next;
    end
  end
  assign in_norm       = job_norm_op == VOP_SOFTMAX || job_norm_op == VOP_LAYERNORM;
  assign in_softmax_op = job_norm_op == VOP_SOFTMAX;
  assign serial_last   = serial_valid_q && serial_chunk_q == ChunkW'(Chunks - 1);

  always_comb begin
    if (in_norm) begin
      norm_job_row_ready = advance && (!serial_valid_q || serial_last)
                        && (flight_q == '0 || flight_softmax_q == in_softmax_op)
                        && (in_block_q || info_room);
    end else begin
      norm_job_row_ready = advance && !serial_valid_q && flight_q == '0;
    end
  end

  assign in_take   = job_norm_row_valid && norm_job_row_ready;
  assign info_push = in_take && in_norm && !in_block_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_block_q       <= 1'b0;
      flight_q         <= '0;
      flight_softmax_q <= 1'b0;
    end else begin
      if (in_take && in_norm) begin
        in_block_q       <= !job_norm_row.last_row;
        flight_softmax_q <= in_softmax_op;
      end
      flight_q <= flight_q + FlightW'(in_take && in_norm) - FlightW'(advance && row_done);
    end
  end

  // ----------------------------------------------------------------------------
  // Serializer
  // ----------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      serial_valid_q <= 1'b0;
      serial_chunk_q <= '0;
    end else if (advance) begin
      if (in_take && in_norm) begin
        serial_valid_q <= 1'b1;
        serial_chunk_q <= '0;
      end else if (serial_last) begin
        serial_valid_q <= 1'b0;
        serial_chunk_q <= '0;
      end else if (serial_valid_q) begin
        serial_chunk_q <= serial_chunk_q + ChunkW'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (advance && in_take && in_norm) begin
      serial_data_q     <= job_norm_row.data;
      serial_row_q      <= job_norm_row.row;
      serial_last_row_q <= job_norm_row.last_row;
      serial_softmax_q  <= in_softmax_op;
      serial_count_q    <= job_norm_count;
      serial_eps_q      <= job_norm_eps;
    end
  end

  scn_vec_chunk_tag_t                  serial_tag;
  scn_vec_chunk_tag_t                  softmax_tag_in;
  scn_vec_chunk_tag_t                  norm_tag_in;
  logic               [3:0][Fp32W-1:0] serial_chunk;

  always_comb begin
    serial_tag.valid    = serial_valid_q;
    serial_tag.chunk    = serial_chunk_q;
    serial_tag.row      = serial_row_q;
    serial_tag.last_row = serial_last_row_q;
    serial_tag.count    = serial_count_q;
    serial_tag.eps      = serial_eps_q;
    for (int lane = 0; lane < ChunkLanes; lane++) begin
      serial_chunk[lane] = serial_data_q[ChunkLanes*serial_chunk_q+lane];
    end
    softmax_tag_in       = serial_tag;
    softmax_tag_in.valid = serial_valid_q && serial_softmax_q;
    norm_tag_in          = serial_tag;
    norm_tag_in.valid    = serial_valid_q && !serial_softmax_q;
  end

  // ----------------------------------------------------------------------------
  // Pipelines
  // ----------------------------------------------------------------------------

  scn_vec_chunk_tag_t                        softmax_tag_out;
  scn_vec_chunk_tag_t                        norm_tag_out;
  logic               [      3:0][Fp32W-1:0] softmax_chunk_out;
  logic               [      3:0][Fp32W-1:0] norm_chunk_out;

  logic               [      3:0][Fp32W-1:0] softmax_sub_a;
  logic               [Fp32W-1:0]            softmax_sub_b;
  logic               [      3:0][Fp32W-1:0] softmax_mul_a;
  logic               [Fp32W-1:0]            softmax_mul_b;
  logic               [      3:0][Fp32W-1:0] norm_sub_a;
  logic               [Fp32W-1:0]            norm_sub_b;
  logic               [      3:0][Fp32W-1:0] norm_mul_a;
  logic               [Fp32W-1:0]            norm_mul_b;
  logic               [      3:0][Fp32W-1:0] sub_result;
  logic               [      3:0][Fp32W-1:0] mul_result;

  // Stage enables, one copy per group
  localparam int unsigned Groups = 3 + 2 * ChunkLanes;
  localparam int unsigned GroupSoftmax = 0;
  localparam int unsigned GroupLayernorm = 1;
  localparam int unsigned GroupLane = 2;
  localparam int unsigned GroupExp = 2 + ChunkLanes;

  logic [Groups-1:0] group_advance;

  for (genvar group = 0; group < Groups; group++) begin : g_advance
    scn_vec_advance u_advance (
        .advance_out_valid(out_full),
        .advance_out_ready(out_pop),
        .advance_hold     (1'b0),
        .advance_enable   (group_advance[group])
    );
  end

  scn_vec_softmax u_softmax (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .softmax_enable        (group_advance[GroupSoftmax]),
      .softmax_exp_enable    (group_advance[GroupExp+:ChunkLanes]),
      .softmax_tag_s0        (softmax_tag_in),
      .softmax_chunk_s0      (serial_chunk),
      .softmax_tag_out       (softmax_tag_out),
      .softmax_chunk_out     (softmax_chunk_out),
      .softmax_sub_a_s13     (softmax_sub_a),
      .softmax_sub_b_s13     (softmax_sub_b),
      .softmax_sub_result_s18(sub_result),
      .softmax_mul_a         (softmax_mul_a),
      .softmax_mul_b         (softmax_mul_b),
      .softmax_mul_result    (mul_result)
  );

  scn_vec_layernorm u_layernorm (
      .clk                (clk),
      .rst_n              (rst_n),
      .norm_enable        (group_advance[GroupLayernorm]),
      .norm_tag_s0        (norm_tag_in),
      .norm_chunk_s0      (serial_chunk),
      .norm_tag_out       (norm_tag_out),
      .norm_chunk_out     (norm_chunk_out),
      .norm_sub_a_s40     (norm_sub_a),
      .norm_sub_b_s40     (norm_sub_b),
      .norm_sub_result_s45(sub_result),
      .norm_mul_a         (norm_mul_a),
      .norm_mul_b         (norm_mul_b),
      .norm_mul_result    (mul_result)
  );

  // ----------------------------------------------------------------------------
  // Shared lanes
  // ----------------------------------------------------------------------------

  // Rows of the other operation enter only once the pipelines are empty, so
  // the subtract lanes and output multiply lanes serve whichever operation
  // holds rows, selected by the operation of the rows in flight
  for (genvar lane = 0; lane < ChunkLanes; lane++) begin : g_shared_lane
    scn_vec_fadd #(
        .AHEAD(1'b1)
    ) u_sub (
        .clk           (clk),
        .rst_n         (rst_n),
        .fadd_enable   (group_advance[GroupLane+lane]),
        .fadd_a_s0     (flight_softmax_q ? softmax_sub_a[lane] : norm_sub_a[lane]),
        .fadd_b_s0     (flight_softmax_q ? softmax_sub_b : norm_sub_b),
        .fadd_result_s5(sub_result[lane])
    );

    scn_vec_fmul #(
        .AHEAD(1'b1)
    ) u_mul (
        .clk           (clk),
        .rst_n         (rst_n),
        .fmul_enable   (group_advance[GroupLane+lane]),
        .fmul_a_s0     (flight_softmax_q ? softmax_mul_a[lane] : norm_mul_a[lane]),
        .fmul_b_s0     (flight_softmax_q ? softmax_mul_b : norm_mul_b),
        .fmul_result_s7(mul_result[lane])
    );
  end


  // ----------------------------------------------------------------------------
  // Block descriptions of rows in flight
  // ----------------------------------------------------------------------------

  // At most 16 rows are in flight, so at most two blocks, and one entry
  // per block is enough
  scn_vec_desc_table #(
      .DEPTH(InfoDepth)
  ) u_desc (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (info_push),
      .push_info(job_norm_row.info),
      .room     (info_room),
      .pop      (info_pop),
      .head_info(info_head),
      .ctx_busy (info_busy)
  );

  // ----------------------------------------------------------------------------
  // Collector and output
  // ----------------------------------------------------------------------------

  // The count and eps are not needed past the pipelines
  /* verilator lint_off UNUSEDSIGNAL */
  scn_vec_chunk_tag_t                        out_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  logic               [      3:0][Fp32W-1:0] out_chunk;
  logic               [LANES-1:0][Fp32W-1:0] collect_q;
  logic               [LANES-1:0][Fp32W-1:0] collect_row;
  scn_acc_row_t                              out_row;
  scn_acc_row_t       [      1:0]            out_entry;

  // Only one pipeline holds rows at a time
  assign out_tag   = softmax_tag_out.valid ? softmax_tag_out : norm_tag_out;
  assign out_chunk = softmax_tag_out.valid ? softmax_chunk_out : norm_chunk_out;
  assign row_done  = out_tag.valid && out_tag.chunk == ChunkW'(Chunks - 1);
  assign info_pop  = advance && row_done && out_tag.last_row;

  always_comb begin
    collect_row = collect_q;
    for (int lane = 0; lane < ChunkLanes; lane++) begin
      collect_row[ChunkLanes*out_tag.chunk+lane] = out_chunk[lane];
    end
  end

  always_ff @(posedge clk) begin
    if (advance && out_tag.valid) begin
      collect_q <= collect_row;
    end
  end

  always_comb begin
    out_row = job_norm_row;
    if (row_done) begin
      out_row.info     = info_head;
      out_row.row      = out_tag.row;
      out_row.last_row = out_tag.last_row;
      out_row.data     = collect_row;
    end
  end

  assign out_push = advance && (row_done || (in_take && !in_norm));

  scn_vec_out_buffer #(
      .WIDTH($bits(scn_acc_row_t))
  ) u_out (
      .clk             (clk),
      .rst_n           (rst_n),
      .buffer_push     (out_push),
      .buffer_push_data(out_row),
      .buffer_out_valid(norm_vec_row_valid),
      .buffer_out_ready(vec_norm_row_ready),
      .buffer_out_data (norm_vec_row),
      .buffer_pop      (out_pop),
      .buffer_count    (out_count),
      .buffer_entry    (out_entry)
  );

  // ----------------------------------------------------------------------------
  // Busy
  // ----------------------------------------------------------------------------

  always_comb begin
    norm_vec_busy = info_busy;
    for (int entry = 0; entry < 2; entry++) begin
      if (out_count > 2'(entry)) begin
        norm_vec_busy[out_entry[entry].info.ctx] = 1'b1;
      end
    end
  end

endmodule
