// ============================================================================
// scn_vec_func.sv
// GELU epilogue at four lanes per cycle
// ============================================================================

module scn_vec_func
  import scn_pkg::*;
  import scn_vec_stage_pkg::*;
#(
    parameter int unsigned LANES = VecLanes
) (
    input logic clk,
    input logic rst_n,

    // Rows after bias
    input  logic         vec_func_row_valid,
    output logic         func_vec_row_ready,
    input  scn_acc_row_t vec_func_row,

    // Rows to the quantizer
    output logic         vec_quant_row_valid,
    input  logic         vec_quant_row_ready,
    output scn_acc_row_t vec_quant_row,

    output logic [NumCtx-1:0] func_vec_busy
);

  localparam int unsigned FuncLanes = 4;
  localparam int unsigned Chunks = LANES / FuncLanes;
  localparam int unsigned ChunkW = $clog2(Chunks);
  localparam int unsigned GeluLatency = GeluStages;
  localparam int unsigned InfoDepth = 4;

  if (Chunks * FuncLanes != LANES || Chunks != 8) begin : g_lane_check
    $error("scn_vec_func: a row must take eight chunks of four lanes");
  end

  typedef struct packed {
    logic [ChunkW-1:0] chunk;
    logic [4:0]        row;
    logic              last_row;
  } chunk_tag_t;

  // ----------------------------------------------------------------------------
  // Pipeline control
  // ----------------------------------------------------------------------------

  // GELU rows go through the lanes in eight chunks. Other rows pass in one
  // cycle, but only while no GELU row is in flight, so rows leave in order.
  logic                          advance;
  logic                          advance_next;
  logic                          out_push;
  logic                          out_pop;
  logic                          out_full;
  logic          [          1:0] out_count;
  logic                          in_gelu;
  logic                          in_take;
  logic                          serial_valid_q;
  scn_acc_row_t                  serial_row_q;
  logic          [   ChunkW-1:0] serial_chunk_q;
  logic                          serial_last;
  logic          [GeluLatency:1] chunk_valid_q;
  logic                          lanes_empty;
  logic                          in_block_q;
  logic                          info_push;
  logic                          info_pop;
  logic                          info_room;
  scn_blk_info_t                 info_head;
  logic          [   NumCtx-1:0] info_busy;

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
  assign in_gelu     = vec_func_row.info.gelu;
  assign serial_last = serial_valid_q && serial_chunk_q == ChunkW'(Chunks - 1);
  assign lanes_empty = !serial_valid_q && chunk_valid_q == '0;

  always_comb begin
    if (in_gelu) begin
      func_vec_row_ready = advance && (!serial_valid_q || serial_last) && (in_block_q || info_room);
    end else begin
      func_vec_row_ready = advance && lanes_empty;
    end
  end

  assign in_take   = vec_func_row_valid && func_vec_row_ready;
  assign info_push = in_take && in_gelu && !in_block_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_block_q <= 1'b0;
    end else if (in_take) begin
      in_block_q <= !vec_func_row.last_row;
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
      if (in_take && in_gelu) begin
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
    if (advance && in_take && in_gelu) begin
      serial_row_q <= vec_func_row;
    end
  end

  // ----------------------------------------------------------------------------
  // Block descriptions of GELU rows in flight
  // ----------------------------------------------------------------------------

  // Every block sends 32 rows in a row, so at most three blocks are between
  // the serializer and the output, and one entry per block is enough
  scn_vec_desc_table #(
      .DEPTH(InfoDepth)
  ) u_desc (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (info_push),
      .push_info(vec_func_row.info),
      .room     (info_room),
      .pop      (info_pop),
      .head_info(info_head),
      .ctx_busy (info_busy)
  );

  // ----------------------------------------------------------------------------
  // GELU lanes
  // ----------------------------------------------------------------------------

  logic       [FuncLanes-1:0][Fp32W-1:0] lane_x;
  logic       [FuncLanes-1:0][Fp32W-1:0] lane_y;
  chunk_tag_t                            tag_in;
  chunk_tag_t                            tag_out;

  always_comb begin
    for (int lane = 0; lane < FuncLanes; lane++) begin
      lane_x[lane] = serial_row_q.data[FuncLanes*serial_chunk_q+lane];
    end
    tag_in.chunk    = serial_chunk_q;
    tag_in.row      = serial_row_q.row;
    tag_in.last_row = serial_row_q.last_row;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chunk_valid_q <= '0;
    end else if (advance) begin
      chunk_valid_q <= {chunk_valid_q[GeluLatency-1:1], serial_valid_q};
    end
  end

  scn_vec_delay #(
      .AHEAD(1'b1),
      .WIDTH($bits(chunk_tag_t)),
      .DEPTH(GeluLatency)
  ) u_tag_delay (
      .clk         (clk),
      .rst_n       (rst_n),
      .delay_enable(advance_next),
      .delay_in    (tag_in),
      .delay_out   (tag_out)
  );

  for (genvar lane = 0; lane < FuncLanes; lane++) begin : g_lane
    logic lane_advance;

    scn_vec_advance u_advance (
        .advance_out_valid(out_full),
        .advance_out_ready(out_pop),
        .advance_hold     (1'b0),
        .advance_enable   (lane_advance)
    );

    scn_vec_gelu u_gelu (
        .clk        (clk),
        .rst_n      (rst_n),
        .gelu_enable(lane_advance),
        .gelu_x_s0  (lane_x[lane]),
        .gelu_result(lane_y[lane])
    );
  end

  // ----------------------------------------------------------------------------
  // Collector and output
  // ----------------------------------------------------------------------------

  logic         [LANES-1:0][Fp32W-1:0] collect_q;
  logic         [LANES-1:0][Fp32W-1:0] collect_row;
  logic                                chunk_out;
  logic                                row_done;
  scn_acc_row_t                        out_row;
  scn_acc_row_t [      1:0]            out_entry;

  assign chunk_out = chunk_valid_q[GeluLatency];
  assign row_done  = chunk_out && tag_out.chunk == ChunkW'(Chunks - 1);
  assign info_pop  = advance && row_done && tag_out.last_row;

  always_comb begin
    collect_row = collect_q;
    for (int lane = 0; lane < FuncLanes; lane++) begin
      collect_row[FuncLanes*tag_out.chunk+lane] = lane_y[lane];
    end
  end

  always_ff @(posedge clk) begin
    if (advance && chunk_out) begin
      collect_q <= collect_row;
    end
  end

  always_comb begin
    out_row = vec_func_row;
    if (row_done) begin
      out_row.info     = info_head;
      out_row.row      = tag_out.row;
      out_row.last_row = tag_out.last_row;
      out_row.data     = collect_row;
    end
  end

  assign out_push = advance && (row_done || (in_take && !in_gelu));

  scn_vec_out_buffer #(
      .WIDTH($bits(scn_acc_row_t))
  ) u_out (
      .clk             (clk),
      .rst_n           (rst_n),
      .buffer_push     (out_push),
      .buffer_push_data(out_row),
      .buffer_out_valid(vec_quant_row_valid),
      .buffer_out_ready(vec_quant_row_ready),
      .buffer_out_data (vec_quant_row),
      .buffer_pop      (out_pop),
      .buffer_count    (out_count),
      .buffer_entry    (out_entry)
  );

  // ----------------------------------------------------------------------------
  // Busy
  // ----------------------------------------------------------------------------

  always_comb begin
    func_vec_busy = info_busy;
    for (int entry = 0; entry < 2; entry++) begin
      if (out_count > 2'(entry)) begin
        func_vec_busy[out_entry[entry].info.ctx] = 1'b1;
      end
    end
    if (serial_valid_q) begin
      func_vec_busy[serial_row_q.info.ctx] = 1'b1;
    end
  end

endmodule
