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
    input  logic                            vec_quant_row_valid,
    output logic                            vec_quant_row_ready,
    input  scn_acc_row_t                    vec_quant_row,
    // Row values word of an attention S row
    input  logic         [SpadWordBits-1:0] vec_quant_values,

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
  localparam int unsigned PrescaleStages = 20;

  if (LANES != ArrayCols) begin : g_lane_check
    $error("scn_quantizer: the lane count must match the row width");
  end

  if (MaxHalves != 2 || MaxGroupsS3 * 4 != LANES) begin : g_tree_check
    $error("scn_quantizer: the maximum tree is built for 32 lanes");
  end

  typedef struct packed {
    scn_blk_info_t           info;
    logic [4:0]              row;
    logic                    last_row;
    logic [1:0][7:0]         nv_scale;
    logic [SpadWordBits-1:0] attn_values;
  } quant_meta_t;

  // ----------------------------------------------------------------------------
  // Input selection
  // ----------------------------------------------------------------------------

  // A stream keeps the input for a whole block, and the other one takes
  // over at a block boundary when it has a row waiting.
  logic         advance;
  logic         advance_ahead;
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
  logic                               nv_s1;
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
      meta_s1.info        <= in_row.info;
      meta_s1.row         <= in_row.row;
      meta_s1.last_row    <= in_row.last_row;
      meta_s1.nv_scale    <= '0;
      meta_s1.attn_values <= select_save_q ? '0 : vec_quant_values;
      nv_s1               <= in_row.info.out_fmt == OUT_NVFP4 && !in_row.info.save;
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
  // Stages 2 to 21: E4M3 half-block scales of output format 5
  // ----------------------------------------------------------------------------

  // Every row takes these stages so that rows stay in order. Rows of other
  // formats leave them unchanged. The row and its description wait in RAM,
  // and only the valid bits and contexts stay in flops for the busy flags.
  typedef struct packed {
    quant_meta_t                 meta;
    logic [LANES-1:0][Fp32W-1:0] value;
  } row_entry_t;

  logic        [PrescaleStages:1]            valid_pre_q;
  logic        [PrescaleStages:1][ CtxW-1:0] ctx_pre_q;
  row_entry_t                                entry_s1;
  row_entry_t                                entry_s21;
  logic                                      valid_s21;
  quant_meta_t                               meta_s21;
  logic        [       LANES-1:0][Fp32W-1:0] value_s21;
  logic        [       LANES-1:0][Fp32W-1:0] product_s21;
  logic                                      nv_s21;
  logic        [             1:0]            zero_s21;
  logic        [             1:0][      7:0] nv_scale_s21;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pre_q <= '0;
    end else if (advance) begin
      valid_pre_q <= {valid_pre_q[PrescaleStages-1:1], valid_s1};
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      ctx_pre_q <= {ctx_pre_q[PrescaleStages-1:1], meta_s1.info.ctx};
    end
  end

  assign entry_s1 = '{meta: meta_s1, value: value_s1};

  scn_quant_delay #(
      .WIDTH($bits(row_entry_t)),
      .DEPTH(PrescaleStages)
  ) u_row_delay (
      .clk                (clk),
      .rst_n              (rst_n),
      .quant_delay_enable (advance),
      .quant_delay_data_s0(entry_s1),
      .delay_quant_data_sn(entry_s21)
  );

  scn_quant_prescale #(
      .LANES(LANES)
  ) u_prescale (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .quant_prescale_advance_ahead(advance_ahead),
      .quant_prescale_nv_s0        (nv_s1),
      .quant_prescale_value_s0     (value_s1),
      .prescale_quant_product_s20  (product_s21),
      .prescale_quant_nv_s20       (nv_s21),
      .prescale_quant_zero_s20     (zero_s21),
      .prescale_quant_scale_s20    (nv_scale_s21)
  );

  // Rows of other formats leave the prescale stages unchanged, and a half
  // with a NaN or infinity leaves as +0.0
  always_comb begin
    valid_s21 = valid_pre_q[PrescaleStages];
    meta_s21 = entry_s21.meta;
    meta_s21.nv_scale = nv_scale_s21;
    for (int lane = 0; lane < LANES; lane++) begin
      if (!nv_s21) begin
        value_s21[lane] = entry_s21.value[lane];
      end else if (zero_s21[lane/(LANES/2)]) begin
        value_s21[lane] = '0;
      end else begin
        value_s21[lane] = product_s21[lane];
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Stage 22: exponent of every lane, row offset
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

  logic                                       valid_s22;
  quant_meta_t                                meta_s22;
  logic        [        LANES-1:0][Fp32W-1:0] value_s22;
  logic        [        LANES-1:0][Log2W-1:0] log2_s22;
  logic        [        LANES-1:0]            special_s22;
  logic        [SpadWordAddrW-1:0]            row_offset_s22;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s22 <= 1'b0;
    end else if (advance) begin
      valid_s22 <= valid_s21;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && valid_s21) begin
      meta_s22  <= meta_s21;
      value_s22 <= value_s21;
      for (int lane = 0; lane < LANES; lane++) begin
        log2_s22[lane]    <= lane_log2(value_s21[lane]);
        special_s22[lane] <= value_s21[lane][30:23] == 8'hFF;
      end
      if (meta_s21.info.save) begin
        row_offset_s22 <= SpadWordAddrW'({meta_s21.row, 3'd0});
      end else begin
        row_offset_s22 <= SpadWordAddrW'(meta_s21.row * meta_s21.info.out_pitch16);
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Stage 23: block maximum, first two tree levels
  // ----------------------------------------------------------------------------

  function automatic logic [Log2W-1:0] log2_larger(input logic [Log2W-1:0] first,
                                                   input logic [Log2W-1:0] second);
    return (second > first) ? second : first;
  endfunction

  logic [2*MaxGroupsS3-1:0][Log2W-1:0] max_pair_s22;
  logic [  MaxGroupsS3-1:0][Log2W-1:0] max_group_s22;

  always_comb begin
    for (int pair = 0; pair < 2 * MaxGroupsS3; pair++) begin
      max_pair_s22[pair] = log2_larger(log2_s22[2*pair], log2_s22[2*pair+1]);
    end
    for (int group = 0; group < MaxGroupsS3; group++) begin
      max_group_s22[group] = log2_larger(max_pair_s22[2*group], max_pair_s22[2*group+1]);
    end
  end

  logic                                       valid_s23;
  quant_meta_t                                meta_s23;
  logic        [        LANES-1:0][Fp32W-1:0] value_s23;
  logic        [        LANES-1:0][Log2W-1:0] log2_s23;
  logic        [  MaxGroupsS3-1:0][Log2W-1:0] max_group_s23;
  logic                                       special_s23;
  logic        [SpadWordAddrW-1:0]            row_word_s23;
  logic        [SpadWordAddrW-1:0]            scale_word_s23;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s23 <= 1'b0;
    end else if (advance) begin
      valid_s23 <= valid_s22;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && valid_s22) begin
      meta_s23 <= meta_s22;
      value_s23 <= value_s22;
      log2_s23 <= log2_s22;
      max_group_s23 <= max_group_s22;
      special_s23 <= |special_s22;
      row_word_s23 <= meta_s22.info.out_addr[SpadAddrW-1:4] + row_offset_s22;
      // The second scale run of output format 5 lies one scale pitch on
      scale_word_s23 <= meta_s22.info.out_scale_addr[SpadAddrW-1:4]
                      + SpadWordAddrW'(meta_s22.info.out_scale_pitch16);
    end
  end

  // ----------------------------------------------------------------------------
  // Stage 24: block maximum, next two tree levels
  // ----------------------------------------------------------------------------

  logic [2*MaxHalves-1:0][Log2W-1:0] max_quarter_s23;
  logic [  MaxHalves-1:0][Log2W-1:0] max_half_s23;

  always_comb begin
    for (int quarter = 0; quarter < 2 * MaxHalves; quarter++) begin
      max_quarter_s23[quarter] = log2_larger(max_group_s23[2*quarter], max_group_s23[2*quarter+1]);
    end
    for (int half = 0; half < MaxHalves; half++) begin
      max_half_s23[half] = log2_larger(max_quarter_s23[2*half], max_quarter_s23[2*half+1]);
    end
  end

  logic                                       valid_s24;
  quant_meta_t                                meta_s24;
  logic        [        LANES-1:0][Fp32W-1:0] value_s24;
  logic        [        LANES-1:0][Log2W-1:0] log2_s24;
  logic        [    MaxHalves-1:0][Log2W-1:0] max_half_s24;
  logic                                       special_s24;
  logic        [SpadWordAddrW-1:0]            row_word_s24;
  logic        [SpadWordAddrW-1:0]            scale_word_s24;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s24 <= 1'b0;
    end else if (advance) begin
      valid_s24 <= valid_s23;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && valid_s23) begin
      meta_s24       <= meta_s23;
      value_s24      <= value_s23;
      log2_s24       <= log2_s23;
      max_half_s24   <= max_half_s23;
      special_s24    <= special_s23;
      row_word_s24   <= row_word_s23;
      scale_word_s24 <= scale_word_s23;
    end
  end

  // ----------------------------------------------------------------------------
  // Stage 25: last tree level and shared exponent
  // ----------------------------------------------------------------------------

  logic        [Log2W-1:0] log2_max;
  logic signed [      9:0] elem_emax;
  logic signed [      9:0] shared_raw;
  logic signed [      9:0] shared_exp;

  assign log2_max = log2_larger(max_half_s24[0], max_half_s24[1]);

  always_comb begin
    unique case (meta_s24.info.out_fmt)
      OUT_MXFP8_E4: elem_emax = 10'sd8;
      OUT_MXFP8_E5: elem_emax = 10'sd15;
      OUT_MXFP4:    elem_emax = 10'sd2;
      default:      elem_emax = 10'sd0;
    endcase
  end

  assign shared_raw = $signed({1'b0, log2_max}) - 10'sd150 - elem_emax;

  // Output format 5 rows arrive already divided by their half-block scale
  always_comb begin
    if (meta_s24.info.out_fmt == OUT_NVFP4) begin
      shared_exp = 10'sd0;
    end else if (log2_max == '0 || shared_raw < -10'sd127) begin
      shared_exp = -10'sd127;
    end else if (shared_raw > 10'sd127) begin
      shared_exp = 10'sd127;
    end else begin
      shared_exp = shared_raw;
    end
  end

  logic                                       valid_s25;
  quant_meta_t                                meta_s25;
  logic        [        LANES-1:0][Fp32W-1:0] value_s25;
  logic        [        LANES-1:0][Log2W-1:0] log2_s25;
  logic signed [              9:0]            shared_s25;
  logic                                       special_s25;
  logic        [SpadWordAddrW-1:0]            row_word_s25;
  logic        [SpadWordAddrW-1:0]            scale_word_s25;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s25 <= 1'b0;
    end else if (advance) begin
      valid_s25 <= valid_s24;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && valid_s24) begin
      meta_s25       <= meta_s24;
      value_s25      <= value_s24;
      log2_s25       <= log2_s24;
      shared_s25     <= shared_exp;
      special_s25    <= special_s24;
      row_word_s25   <= row_word_s24;
      scale_word_s25 <= scale_word_s24;
    end
  end

  // ----------------------------------------------------------------------------
  // Stages 26 and 27: element rounding
  // ----------------------------------------------------------------------------

  logic                            valid_s26;
  quant_meta_t                     meta_s26;
  logic signed [              9:0] shared_s26;
  logic                            special_s26;
  logic        [SpadWordAddrW-1:0] row_word_s26;
  logic        [SpadWordAddrW-1:0] scale_word_s26;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s26 <= 1'b0;
    end else if (advance) begin
      valid_s26 <= valid_s25;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && valid_s25) begin
      meta_s26       <= meta_s25;
      shared_s26     <= shared_s25;
      special_s26    <= special_s25;
      row_word_s26   <= row_word_s25;
      scale_word_s26 <= scale_word_s25;
    end
  end

  logic [LANES-1:0][      7:0] code_s27;
  logic [LANES-1:0][Fp32W-1:0] fp32_s27;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    scn_quant_lane u_lane (
        .clk                     (clk),
        .rst_n                   (rst_n),
        .quant_lane_advance_ahead(advance_ahead),
        .quant_lane_valid_s25    (valid_s25),
        .quant_lane_fmt_s25      (meta_s25.info.out_fmt),
        .quant_lane_value_s25    (value_s25[lane]),
        .quant_lane_log2_s25     (log2_s25[lane]),
        .quant_lane_keep_s25     (meta_s25.info.save),
        .quant_lane_shared_s25   (shared_s25),
        .quant_lane_valid_s26    (valid_s26),
        .quant_lane_code_s27     (code_s27[lane]),
        .quant_lane_fp32_s27     (fp32_s27[lane])
    );
  end

  logic                            valid_s27;
  quant_meta_t                     meta_s27;
  logic        [              7:0] scale_s27;
  logic                            special_s27;
  logic        [SpadWordAddrW-1:0] row_word_s27;
  logic        [SpadWordAddrW-1:0] scale_word_s27;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s27 <= 1'b0;
    end else if (advance) begin
      valid_s27 <= valid_s26;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && valid_s26) begin
      meta_s27 <= meta_s26;
      // Output format 5 writes the first half-block scale in place of the
      // shared exponent
      if (meta_s26.info.out_fmt == OUT_NVFP4) begin
        scale_s27 <= meta_s26.nv_scale[0];
      end else if (special_s26) begin
        scale_s27 <= 8'hFF;
      end else begin
        scale_s27 <= 8'(shared_s26 + 10'sd127);
      end
      special_s27 <= special_s26;
      row_word_s27 <= row_word_s26;
      scale_word_s27 <= scale_word_s26;
    end
  end

  // The whole pipeline moves together, and it holds only while the
  // write-back skid entry is full. The write-back decides the enable a cycle
  // ahead, and the prescale stages, every lane and this register each keep
  // a copy, so no enable crosses between layout parts within its cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      advance <= 1'b0;
    end else begin
      advance <= advance_ahead;
    end
  end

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
      .quant_wb_valid_s27      (valid_s27),
      .wb_quant_advance_ahead  (advance_ahead),
      .quant_wb_info_s27       (meta_s27.info),
      .quant_wb_row_s27        (meta_s27.row),
      .quant_wb_last_row_s27   (meta_s27.last_row),
      .quant_wb_row_word_s27   (row_word_s27),
      .quant_wb_fp32_s27       (fp32_s27),
      .quant_wb_code_s27       (code_s27),
      .quant_wb_scale_s27      (scale_s27),
      .quant_wb_scale_high_s27 (meta_s27.nv_scale[1]),
      .quant_wb_scale_word_s27 (scale_word_s27),
      .quant_wb_special_s27    (special_s27),
      .quant_wb_values_s27     (meta_s27.attn_values),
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
    for (int stage = 1; stage <= PrescaleStages; stage++) begin
      if (valid_pre_q[stage]) busy_d[ctx_pre_q[stage]] = 1'b1;
    end
    if (valid_s22) busy_d[meta_s22.info.ctx] = 1'b1;
    if (valid_s23) busy_d[meta_s23.info.ctx] = 1'b1;
    if (valid_s24) busy_d[meta_s24.info.ctx] = 1'b1;
    if (valid_s25) busy_d[meta_s25.info.ctx] = 1'b1;
    if (valid_s26) busy_d[meta_s26.info.ctx] = 1'b1;
    if (valid_s27) busy_d[meta_s27.info.ctx] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quant_fault_busy <= '0;
    end else begin
      quant_fault_busy <= busy_d;
    end
  end

endmodule
