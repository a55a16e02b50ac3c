// ============================================================================
// scn_vector.sv
// FP32 epilogue: column scale, bias and ReLU
// ============================================================================

module scn_vector
  import scn_pkg::*;
#(
    parameter int unsigned LANES = VecLanes
) (
    input logic clk,
    input logic rst_n,

    // Rows from the array
    input  logic         arr_vec_row_valid,
    output logic         arr_vec_row_ready,
    input  scn_acc_row_t arr_vec_row,

    // Rows to the quantizer
    output logic         vec_quant_row_valid,
    input  logic         vec_quant_row_ready,
    output scn_acc_row_t vec_quant_row,

    // Scratchpad read lanes
    output logic          [VecRdLanes-1:0]                   vec_spad_req_valid,
    output scn_spad_req_t [VecRdLanes-1:0]                   vec_spad_req,
    input  logic          [VecRdLanes-1:0]                   spad_vec_req_ready,
    input  logic          [VecRdLanes-1:0]                   spad_vec_rdata_valid,
    input  logic          [VecRdLanes-1:0][SpadWordBits-1:0] spad_vec_rdata,

    // Context state. Stale rows pass through, because the write-back drops
    // them.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [NumCtx-1:0][EpochW-1:0] fault_all_epoch,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [NumCtx-1:0]             vec_fault_busy
);

  localparam int unsigned Stages = 18;
  localparam int unsigned ScaleStage = 6;
  localparam int unsigned BiasStage = 13;
  localparam logic [Fp32W-1:0] FpOne = 32'h3F80_0000;
  localparam logic [Fp32W-1:0] FpMinusZero = 32'h8000_0000;
  localparam int unsigned RowW = $bits(scn_acc_row_t);

  if (LANES != ArrayCols) begin : g_lane_check
    $error("scn_vector: the lane count must match the row width");
  end

  typedef struct packed {
    scn_blk_info_t info;
    logic [4:0]    row;
    logic          last_row;
    logic          slot;
    logic          need_scale;
    logic          need_bias;
  } vec_meta_t;

  // ----------------------------------------------------------------------------
  // Input buffer
  // ----------------------------------------------------------------------------

  logic         row_valid_s0;
  logic         row_ready_s0;
  scn_acc_row_t row_s0;

  scn_skid #(
      .WIDTH(RowW)
  ) u_in_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (arr_vec_row_valid),
      .in_ready (arr_vec_row_ready),
      .in_data  (arr_vec_row),
      .out_valid(row_valid_s0),
      .out_ready(row_ready_s0),
      .out_data (row_s0)
  );

  // ----------------------------------------------------------------------------
  // Prefetch launch
  // ----------------------------------------------------------------------------

  logic       advance;
  logic       need_scale_s0;
  logic       need_bias_s0;
  logic       block_start_s0;
  logic       launch;
  logic       fetch_idle;
  logic [1:0] slot_busy_q;
  logic       next_slot_q;
  logic       block_slot_q;
  logic       release_slot;
  logic       release_index;

  // The array drains a block from its last row up, so the first row of a
  // block is found from the stream rather than from its row index
  logic       in_block_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_block_q <= 1'b0;
    end else if (row_valid_s0 && row_ready_s0) begin
      in_block_q <= !row_s0.last_row;
    end
  end

  assign need_scale_s0 = row_s0.info.int_acc && row_s0.info.col_scale_en;
  assign need_bias_s0 = row_s0.info.bias_en;
  assign block_start_s0 = !in_block_q && (need_scale_s0 || need_bias_s0);
  assign launch         = row_valid_s0 && advance && block_start_s0 && fetch_idle
                       && !slot_busy_q[next_slot_q];
  assign row_ready_s0 = advance && (!block_start_s0 || launch);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_busy_q  <= '0;
      next_slot_q  <= 1'b0;
      block_slot_q <= 1'b0;
    end else begin
      if (release_slot) begin
        slot_busy_q[release_index] <= 1'b0;
      end
      if (launch) begin
        slot_busy_q[next_slot_q] <= 1'b1;
        next_slot_q              <= !next_slot_q;
        block_slot_q             <= next_slot_q;
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Stage controls
  // ----------------------------------------------------------------------------

  // The stage metadata is one packed shift register. An unpacked array of
  // this width is inferred as a RAM, which the flow refuses outside the RAM
  // wrapper.
  logic      [Stages:1] valid_q;
  vec_meta_t [Stages:1] meta_q;
  vec_meta_t            meta_s0;

  always_comb begin
    meta_s0.info       = row_s0.info;
    meta_s0.row        = row_s0.row;
    meta_s0.last_row   = row_s0.last_row;
    meta_s0.slot       = block_start_s0 ? next_slot_q : block_slot_q;
    meta_s0.need_scale = need_scale_s0;
    meta_s0.need_bias  = need_bias_s0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (advance) begin
      valid_q <= {valid_q[Stages-1:1], row_valid_s0 && row_ready_s0};
    end else if (vec_quant_row_ready) begin
      // The output row is taken while an earlier stage waits for its vector
      valid_q[Stages] <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      meta_q[1] <= meta_s0;
      for (int stage = 2; stage <= Stages; stage++) begin
        meta_q[stage] <= meta_q[stage-1];
      end
    end
  end

  logic [1:0] scale_ready;
  logic [1:0] bias_ready;
  logic       wait_scale;
  logic       wait_bias;

  // A row waits at the scale or bias stage until its slot holds the vector,
  // and the whole pipeline waits with it.
  assign wait_scale = valid_q[ScaleStage] && meta_q[ScaleStage].need_scale
                   && !scale_ready[meta_q[ScaleStage].slot];
  assign wait_bias  = valid_q[BiasStage] && meta_q[BiasStage].need_bias
                   && !bias_ready[meta_q[BiasStage].slot];
  assign advance = (!valid_q[Stages] || vec_quant_row_ready) && !wait_scale && !wait_bias;

  assign release_slot  = advance && valid_q[BiasStage] && meta_q[BiasStage].last_row
                      && (meta_q[BiasStage].need_scale || meta_q[BiasStage].need_bias);
  assign release_index = meta_q[BiasStage].slot;

  // ----------------------------------------------------------------------------
  // Prefetch
  // ----------------------------------------------------------------------------

  logic [ LANES-1:0][Fp32W-1:0] table_scale;
  logic [ LANES-1:0][Fp32W-1:0] table_bias;
  logic [NumCtx-1:0]            fetch_busy;

  scn_vec_fetch #(
      .LANES   (LANES),
      .RD_LANES(VecRdLanes)
  ) u_fetch (
      .clk                  (clk),
      .rst_n                (rst_n),
      .vec_fetch_launch     (launch),
      .vec_fetch_slot       (next_slot_q),
      .vec_fetch_ctx        (row_s0.info.ctx),
      .vec_fetch_high_prio  (row_s0.info.high_prio),
      .vec_fetch_need_scale (need_scale_s0),
      .vec_fetch_need_bias  (need_bias_s0),
      .vec_fetch_scale_word (row_s0.info.col_scale_addr[SpadAddrW-1:4]),
      .vec_fetch_bias_word  (row_s0.info.bias_addr[SpadAddrW-1:4]),
      .fetch_vec_idle       (fetch_idle),
      .fetch_vec_scale_ready(scale_ready),
      .fetch_vec_bias_ready (bias_ready),
      .fetch_vec_busy       (fetch_busy),
      .vec_fetch_scale_slot (meta_q[ScaleStage].slot),
      .fetch_vec_scale      (table_scale),
      .vec_fetch_bias_slot  (meta_q[BiasStage].slot),
      .fetch_vec_bias       (table_bias),
      .vec_spad_req_valid   (vec_spad_req_valid),
      .vec_spad_req         (vec_spad_req),
      .spad_vec_req_ready   (spad_vec_req_ready),
      .spad_vec_rdata_valid (spad_vec_rdata_valid),
      .spad_vec_rdata       (spad_vec_rdata)
  );

  // ----------------------------------------------------------------------------
  // Lanes
  // ----------------------------------------------------------------------------

  logic [LANES-1:0][Fp32W-1:0] value_s1;
  logic [LANES-1:0][Fp32W-1:0] converted_s13;
  logic [LANES-1:0][Fp32W-1:0] result_s18;

  always_ff @(posedge clk) begin
    if (advance) begin
      value_s1 <= row_s0.data;
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic [Fp32W-1:0] scale_s6;
    logic [Fp32W-1:0] bias_s13;

    // Without a column scale the lane multiplies by one, which is exact
    assign scale_s6 = meta_q[ScaleStage].need_scale ? table_scale[lane] : FpOne;
    // Adding -0.0 leaves every value unchanged, -0.0 included
    assign bias_s13 = meta_q[BiasStage].need_bias ? table_bias[lane] : FpMinusZero;

    scn_vec_convert u_convert (
        .clk                (clk),
        .vec_conv_enable    (advance),
        .vec_conv_value_s1  (value_s1[lane]),
        .vec_conv_int_s1    (meta_q[1].info.int_acc),
        .vec_conv_scale_s6  (scale_s6),
        .vec_conv_result_s13(converted_s13[lane])
    );

    scn_vec_add u_add (
        .clk               (clk),
        .vec_add_enable    (advance),
        .vec_add_value_s13 (converted_s13[lane]),
        .vec_add_bias_s13  (bias_s13),
        .vec_add_relu_s13  (meta_q[BiasStage].info.relu),
        .vec_add_result_s18(result_s18[lane])
    );
  end

  // ----------------------------------------------------------------------------
  // Output
  // ----------------------------------------------------------------------------

  assign vec_quant_row_valid    = valid_q[Stages];
  assign vec_quant_row.info     = meta_q[Stages].info;
  assign vec_quant_row.row      = meta_q[Stages].row;
  assign vec_quant_row.last_row = meta_q[Stages].last_row;
  assign vec_quant_row.data     = result_s18;

  // ----------------------------------------------------------------------------
  // Busy
  // ----------------------------------------------------------------------------

  // The skid buffer can hold two rows, so rows inside it are counted per
  // context.
  logic [NumCtx-1:0][1:0] skid_count_q;
  logic [NumCtx-1:0]      busy_d;
  logic                   in_fire;
  logic                   out_fire;

  assign in_fire  = arr_vec_row_valid && arr_vec_row_ready;
  assign out_fire = row_valid_s0 && row_ready_s0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_count_q <= '0;
    end else begin
      for (int ctx = 0; ctx < NumCtx; ctx++) begin
        skid_count_q[ctx] <= skid_count_q[ctx]
                          + 2'(in_fire && arr_vec_row.info.ctx == CtxW'(ctx))
                          - 2'(out_fire && row_s0.info.ctx == CtxW'(ctx));
      end
    end
  end

  always_comb begin
    busy_d = fetch_busy;
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      if (skid_count_q[ctx] != 2'd0) begin
        busy_d[ctx] = 1'b1;
      end
    end
    for (int stage = 1; stage <= Stages; stage++) begin
      if (valid_q[stage]) begin
        busy_d[meta_q[stage].info.ctx] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vec_fault_busy <= '0;
    end else begin
      vec_fault_busy <= busy_d;
    end
  end

endmodule
