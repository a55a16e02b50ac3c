// ============================================================================
// scn_quantizer.sv
// Block scaling, element rounding and write-back
// ============================================================================

module scn_quantizer
  import scn_pkg::*;
#(
    parameter int unsigned LANES = VecLanes
) (
    input logic clk,
    input logic rst_n,

    // Epilogue rows
    input  logic         vec_quant_row_valid,
    output logic         vec_quant_row_ready,
    input  scn_acc_row_t vec_quant_row,

    // Save rows
    input  logic         arr_quant_save_valid,
    output logic         arr_quant_save_ready,
    input  scn_acc_row_t arr_quant_save,

    // Scratchpad write lanes
    output logic          [WbWrLanes-1:0] wb_spad_req_valid,
    output scn_spad_req_t [WbWrLanes-1:0] wb_spad_req,
    input  logic          [WbWrLanes-1:0] spad_wb_req_ready,

    // Completion
    output logic                     quant_cmd_blk_done_valid,
    output scn_blk_info_t            quant_cmd_blk_done,
    output logic                     quant_stg_save_ack_valid,
    output logic          [CtxW-1:0] quant_stg_save_ack_ctx,

    // Context state
    input  logic [NumCtx-1:0][EpochW-1:0] fault_all_epoch,
    output logic [NumCtx-1:0]             quant_fault_busy
);

  localparam int unsigned Log2W = 9;
  localparam int unsigned MaxGroupsS3 = LANES / 4;
  localparam int unsigned MaxHalves = MaxGroupsS3 / 4;

  if (LANES != ArrayCols) begin : g_lane_check
    $error("scn_quantizer: the lane count must match the row width");
  end

  if (MaxHalves != 2 || MaxGroupsS3 * 4 != LANES) begin : g_tree_check
    $error("scn_quantizer: the maximum tree is built for 32 lanes");
  end

  typedef struct packed {
    scn_blk_info_t info;
    logic [4:0]    row;
    logic          last_row;
  } quant_meta_t;

  // ----------------------------------------------------------------------------
  // Input selection
  // ----------------------------------------------------------------------------

  // A stream keeps the input for a whole block, and the other one takes
  // over at a block boundary when it has a row waiting.
  logic         advance;
  logic         select_save_q;
  logic         in_block_q;
  logic         current_valid;
  logic         other_valid;
  logic         take_in;
  scn_acc_row_t in_row;
  logic         in_block_next;

  assign current_valid        = select_save_q ? arr_quant_save_valid : vec_quant_row_valid;
  assign other_valid          = select_save_q ? vec_quant_row_valid : arr_quant_save_valid;
  assign in_row               = select_save_q ? arr_quant_save : vec_quant_row;
  assign take_in              = current_valid && advance;
  assign in_block_next        = take_in ? !in_row.last_row : in_block_q;

  assign vec_quant_row_ready  = advance && !select_save_q;
  assign arr_quant_save_ready = advance && select_save_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_save_q <= 1'b0;
      in_block_q    <= 1'b0;
    end else begin
      in_block_q <= in_block_next;
      if (!in_block_next && other_valid && (take_in || !current_valid)) begin
        select_save_q <= !select_save_q;
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Stage 1: lanes past N become +0.0
  // ----------------------------------------------------------------------------

  logic                               valid_s1;
  quant_meta_t                        meta_s1;
  logic        [LANES-1:0][Fp32W-1:0] value_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else if (advance) begin
      valid_s1 <= take_in;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && take_in) begin
      meta_s1.info     <= in_row.info;
      meta_s1.row      <= in_row.row;
      meta_s1.last_row <= in_row.last_row;
      for (int lane = 0; lane < LANES; lane++) begin
        if (in_row.info.save || (lane < int'(in_row.info.n_valid))) begin
          value_s1[lane] <= in_row.data[lane];
        end else begin
          value_s1[lane] <= '0;
        end
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Stage 2: exponent of every lane, row offset
  // ----------------------------------------------------------------------------

  // The log2 field is floor(log2|x|) + 150, zero for a zero lane. A
  // subnormal lane takes the position of its leading one.
  function automatic logic [Log2W-1:0] lane_log2(input logic [Fp32W-1:0] value);
    logic [Log2W-1:0] result;
    result = '0;
    if (value[30:23] != 8'd0) begin
      result = Log2W'(value[30:23]) + Log2W'(23);
    end else begin
      for (int bit_index = 0; bit_index < 23; bit_index++) begin
        if (value[bit_index]) begin
          result = Log2W'(bit_index + 1);
        end
      end
    end
    return result;
  endfunction

  logic                                       valid_s2;
  quant_meta_t                                meta_s2;
  logic        [        LANES-1:0][Fp32W-1:0] value_s2;
  logic        [        LANES-1:0][Log2W-1:0] log2_s2;
  logic        [        LANES-1:0]            special_s2;
  logic        [SpadWordAddrW-1:0]            row_offset_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else if (advance) begin
      valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && valid_s1) begin
      meta_s2  <= meta_s1;
      value_s2 <= value_s1;
      for (int lane = 0; lane < LANES; lane++) begin
        log2_s2[lane]    <= lane_log2(value_s1[lane]);
        special_s2[lane] <= value_s1[lane][30:23] == 8'hFF;
      end
      if (meta_s1.info.save) begin
        row_offset_s2 <= SpadWordAddrW'({meta_s1.row, 3'd0});
      end else begin
        row_offset_s2 <= SpadWordAddrW'(meta_s1.row * meta_s1.info.out_pitch16);
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Stage 3: block maximum, first two tree levels
  // ----------------------------------------------------------------------------

  function automatic logic [Log2W-1:0] log2_larger(input logic [Log2W-1:0] first,
                                                   input logic [Log2W-1:0] second);
    return (second > first) ? second : first;
  endfunction

  logic [2*MaxGroupsS3-1:0][Log2W-1:0] max_pair_s2;
  logic [  MaxGroupsS3-1:0][Log2W-1:0] max_group_s2;

  always_comb begin
    for (int pair = 0; pair < 2 * MaxGroupsS3; pair++) begin
      max_pair_s2[pair] = log2_larger(log2_s2[2*pair], log2_s2[2*pair+1]);
    end
    for (int group = 0; group < MaxGroupsS3; group++) begin
      max_group_s2[group] = log2_larger(max_pair_s2[2*group], max_pair_s2[2*group+1]);
    end
  end

  logic                                       valid_s3;
  quant_meta_t                                meta_s3;
  logic        [        LANES-1:0][Fp32W-1:0] value_s3;
  logic        [        LANES-1:0][Log2W-1:0] log2_s3;
  logic        [  MaxGroupsS3-1:0][Log2W-1:0] max_group_s3;
  logic                                       special_s3;
  logic        [SpadWordAddrW-1:0]            row_word_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
    end else if (advance) begin
      valid_s3 <= valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && valid_s2) begin
      meta_s3      <= meta_s2;
      value_s3     <= value_s2;
      log2_s3      <= log2_s2;
      max_group_s3 <= max_group_s2;
      special_s3   <= |special_s2;
      row_word_s3  <= meta_s2.info.out_addr[SpadAddrW-1:4] + row_offset_s2;
    end
  end

  // ----------------------------------------------------------------------------
  // Stage 4: block maximum, next two tree levels
  // ----------------------------------------------------------------------------

  logic [2*MaxHalves-1:0][Log2W-1:0] max_quarter_s3;
  logic [  MaxHalves-1:0][Log2W-1:0] max_half_s3;

  always_comb begin
    for (int quarter = 0; quarter < 2 * MaxHalves; quarter++) begin
      max_quarter_s3[quarter] = log2_larger(max_group_s3[2*quarter], max_group_s3[2*quarter+1]);
    end
    for (int half = 0; half < MaxHalves; half++) begin
      max_half_s3[half] = log2_larger(max_quarter_s3[2*half], max_quarter_s3[2*half+1]);
    end
  end

  logic                                       valid_s4;
  quant_meta_t                                meta_s4;
  logic        [        LANES-1:0][Fp32W-1:0] value_s4;
  logic        [        LANES-1:0][Log2W-1:0] log2_s4;
  logic        [    MaxHalves-1:0][Log2W-1:0] max_half_s4;
  logic                                       special_s4;
  logic        [SpadWordAddrW-1:0]            row_word_s4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4 <= 1'b0;
    end else if (advance) begin
      valid_s4 <= valid_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && valid_s3) begin
      meta_s4     <= meta_s3;
      value_s4    <= value_s3;
      log2_s4     <= log2_s3;
      max_half_s4 <= max_half_s3;
      special_s4  <= special_s3;
      row_word_s4 <= row_word_s3;
    end
  end

  // ----------------------------------------------------------------------------
  // Stage 5: last tree level and shared exponent
  // ----------------------------------------------------------------------------

  logic        [Log2W-1:0] log2_max;
  logic signed [      9:0] elem_emax;
  logic signed [      9:0] shared_raw;
  logic signed [      9:0] shared_exp;

  assign log2_max = log2_larger(max_half_s4[0], max_half_s4[1]);

  always_comb begin
    unique case (meta_s4.info.out_fmt)
      OUT_MXFP8_E4: elem_emax = 10'sd8;
      OUT_MXFP8_E5: elem_emax = 10'sd15;
      OUT_MXFP4:    elem_emax = 10'sd2;
      default:      elem_emax = 10'sd0;
    endcase
  end

  assign shared_raw = $signed({1'b0, log2_max}) - 10'sd150 - elem_emax;

  always_comb begin
    if (log2_max == '0 || shared_raw < -10'sd127) begin
      shared_exp = -10'sd127;
    end else if (shared_raw > 10'sd127) begin
      shared_exp = 10'sd127;
    end else begin
      shared_exp = shared_raw;
    end
  end

  logic                                       valid_s5;
  quant_meta_t                                meta_s5;
  logic        [        LANES-1:0][Fp32W-1:0] value_s5;
  logic        [        LANES-1:0][Log2W-1:0] log2_s5;
  logic signed [              9:0]            shared_s5;
  logic                                       special_s5;
  logic        [SpadWordAddrW-1:0]            row_word_s5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s5 <= 1'b0;
    end else if (advance) begin
      valid_s5 <= valid_s4;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && valid_s4) begin
      meta_s5     <= meta_s4;
      value_s5    <= value_s4;
      log2_s5     <= log2_s4;
      shared_s5   <= shared_exp;
      special_s5  <= special_s4;
      row_word_s5 <= row_word_s4;
    end
  end

  // ----------------------------------------------------------------------------
  // Stages 6 and 7: element rounding
  // ----------------------------------------------------------------------------

  logic                            valid_s6;
  quant_meta_t                     meta_s6;
  logic signed [              9:0] shared_s6;
  logic                            special_s6;
  logic        [SpadWordAddrW-1:0] row_word_s6;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s6 <= 1'b0;
    end else if (advance) begin
      valid_s6 <= valid_s5;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && valid_s5) begin
      meta_s6     <= meta_s5;
      shared_s6   <= shared_s5;
      special_s6  <= special_s5;
      row_word_s6 <= row_word_s5;
    end
  end

  logic [LANES-1:0][      7:0] code_s7;
  logic [LANES-1:0][Fp32W-1:0] fp32_s7;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    scn_quant_lane u_lane (
        .clk                 (clk),
        .quant_lane_enable_s5(advance && valid_s5),
        .quant_lane_fmt_s5   (meta_s5.info.out_fmt),
        .quant_lane_value_s5 (value_s5[lane]),
        .quant_lane_log2_s5  (log2_s5[lane]),
        .quant_lane_keep_s5  (meta_s5.info.save),
        .quant_lane_shared_s5(shared_s5),
        .quant_lane_enable_s6(advance && valid_s6),
        .quant_lane_code_s7  (code_s7[lane]),
        .quant_lane_fp32_s7  (fp32_s7[lane])
    );
  end

  logic                            valid_s7;
  quant_meta_t                     meta_s7;
  logic        [              7:0] scale_s7;
  logic                            special_s7;
  logic        [SpadWordAddrW-1:0] row_word_s7;
  logic                            wb_ready_s7;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s7 <= 1'b0;
    end else if (advance) begin
      valid_s7 <= valid_s6;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && valid_s6) begin
      meta_s7     <= meta_s6;
      scale_s7    <= special_s6 ? 8'hFF : 8'(shared_s6 + 10'sd127);
      special_s7  <= special_s6;
      row_word_s7 <= row_word_s6;
    end
  end

  // The whole pipeline moves together, and it holds only while the
  // write-back skid entry is full.
  assign advance = wb_ready_s7;

  // ----------------------------------------------------------------------------
  // Write-back
  // ----------------------------------------------------------------------------

  logic [NumCtx-1:0] wb_busy;

  scn_quant_wb #(
      .LANES   (LANES),
      .WR_LANES(WbWrLanes)
  ) u_wb (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .quant_wb_valid_s7       (valid_s7),
      .wb_quant_ready_s7       (wb_ready_s7),
      .quant_wb_info_s7        (meta_s7.info),
      .quant_wb_row_s7         (meta_s7.row),
      .quant_wb_last_row_s7    (meta_s7.last_row),
      .quant_wb_row_word_s7    (row_word_s7),
      .quant_wb_fp32_s7        (fp32_s7),
      .quant_wb_code_s7        (code_s7),
      .quant_wb_scale_s7       (scale_s7),
      .quant_wb_special_s7     (special_s7),
      .wb_spad_req_valid       (wb_spad_req_valid),
      .wb_spad_req             (wb_spad_req),
      .spad_wb_req_ready       (spad_wb_req_ready),
      .quant_cmd_blk_done_valid(quant_cmd_blk_done_valid),
      .quant_cmd_blk_done      (quant_cmd_blk_done),
      .quant_stg_save_ack_valid(quant_stg_save_ack_valid),
      .quant_stg_save_ack_ctx  (quant_stg_save_ack_ctx),
      .fault_all_epoch         (fault_all_epoch),
      .wb_quant_busy           (wb_busy)
  );

  // ----------------------------------------------------------------------------
  // Busy
  // ----------------------------------------------------------------------------

  logic [NumCtx-1:0] busy_d;

  always_comb begin
    busy_d = wb_busy;
    if (valid_s1) busy_d[meta_s1.info.ctx] = 1'b1;
    if (valid_s2) busy_d[meta_s2.info.ctx] = 1'b1;
    if (valid_s3) busy_d[meta_s3.info.ctx] = 1'b1;
    if (valid_s4) busy_d[meta_s4.info.ctx] = 1'b1;
    if (valid_s5) busy_d[meta_s5.info.ctx] = 1'b1;
    if (valid_s6) busy_d[meta_s6.info.ctx] = 1'b1;
    if (valid_s7) busy_d[meta_s7.info.ctx] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quant_fault_busy <= '0;
    end else begin
      quant_fault_busy <= busy_d;
    end
  end

endmodule
