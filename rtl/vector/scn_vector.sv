// ============================================================================
// scn_vector.sv
// FP32 epilogue and VECTOR tiles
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

    // VECTOR tiles
    input  logic         cmd_vec_job_valid,
    output logic         cmd_vec_job_ready,
    input  scn_vec_cmd_t cmd_vec_job,

    // Rows to the quantizer
    output logic                            vec_quant_row_valid,
    input  logic                            vec_quant_row_ready,
    output scn_acc_row_t                    vec_quant_row,
    // Row values word of an attention S row, written by the write-back
    output logic         [SpadWordBits-1:0] vec_quant_values,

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
  localparam int unsigned WordLanes = SpadWordBits / Fp32W;
  localparam int unsigned JobRdLanes = LANES / WordLanes;

  // A layout build may take fewer lanes than the row has columns. The tile
  // reader and the prefetch then use the low read lanes, and the row
  // pipelines keep whole rows.
  if (LANES > ArrayCols || LANES < 2 * WordLanes || LANES % WordLanes != 0) begin : g_lane_check
    $error("scn_vector: the lanes must fill two or more read words of one row");
  end

  // The block description of a row waits in a RAM line. The stages keep
  // only the fields that are read on the way.
  typedef struct packed {
    logic [CtxW-1:0] ctx;
    logic            int_acc;
    logic            relu;
    logic [4:0]      row;
    logic            last_row;
    logic            slot;
    logic            need_scale;
    logic            need_bias;
  } vec_meta_t;

  // ----------------------------------------------------------------------------
  // VECTOR tile reader
  // ----------------------------------------------------------------------------

  logic                           read_row_valid;
  logic                           read_row_ready;
  scn_acc_row_t                   read_row;
  scn_vec_op_e                    read_op;
  logic          [           5:0] read_count;
  logic          [     Fp32W-1:0] read_eps;
  logic                           job_row_valid;
  logic                           job_row_ready;
  scn_acc_row_t                   job_row;
  logic          [    NumCtx-1:0] norm_busy;
  logic          [VecRdLanes-1:0] job_req_valid;
  scn_spad_req_t [VecRdLanes-1:0] job_req;
  logic          [VecRdLanes-1:0] job_req_ready;
  logic          [    NumCtx-1:0] job_busy;

  scn_vec_job #(
      .LANES   (LANES),
      .RD_LANES(JobRdLanes)
  ) u_job (
      .clk               (clk),
      .rst_n             (rst_n),
      .cmd_vec_job_valid (cmd_vec_job_valid),
      .cmd_vec_job_ready (cmd_vec_job_ready),
      .cmd_vec_job       (cmd_vec_job),
      .job_vec_row_valid (read_row_valid),
      .vec_job_row_ready (read_row_ready),
      .job_vec_row       (read_row),
      .job_vec_op        (read_op),
      .job_vec_count     (read_count),
      .job_vec_eps       (read_eps),
      .job_spad_req_valid(job_req_valid[JobRdLanes-1:0]),
      .job_spad_req      (job_req[JobRdLanes-1:0]),
      .spad_job_req_ready(job_req_ready[JobRdLanes-1:0]),
      .spad_job_rdata    (spad_vec_rdata[JobRdLanes-1:0]),
      .job_vec_busy      (job_busy)
  );

  scn_vec_norm #(
      .LANES(ArrayCols)
  ) u_norm (
      .clk               (clk),
      .rst_n             (rst_n),
      .job_norm_row_valid(read_row_valid),
      .norm_job_row_ready(read_row_ready),
      .job_norm_row      (read_row),
      .job_norm_op       (read_op),
      .job_norm_count    (read_count),
      .job_norm_eps      (read_eps),
      .norm_vec_row_valid(job_row_valid),
      .vec_norm_row_ready(job_row_ready),
      .norm_vec_row      (job_row),
      .norm_vec_busy     (norm_busy)
  );

  // ----------------------------------------------------------------------------
  // Array row register
  // ----------------------------------------------------------------------------

  // Array rows and output rows pass a skid buffer each, so that no port
  // reaches the stage enables of the pipelines behind it
  logic         arr_row_valid;
  logic         arr_row_ready;
  scn_acc_row_t arr_row;

  scn_skid #(
      .WIDTH($bits(scn_acc_row_t))
  ) u_arr_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (arr_vec_row_valid),
      .in_ready (arr_vec_row_ready),
      .in_data  (arr_vec_row),
      .out_valid(arr_row_valid),
      .out_ready(arr_row_ready),
      .out_data (arr_row)
  );

  // ----------------------------------------------------------------------------
  // Attention epilogues
  // ----------------------------------------------------------------------------

  // Attention blocks leave the array stream here and rejoin it at the
  // output, a whole block at a time
  logic                             arr_attn;
  logic                             attn_in_valid;
  logic                             attn_in_ready;
  logic                             main_arr_valid;
  logic                             main_arr_ready;
  logic                             attn_out_valid;
  logic                             attn_out_ready;
  scn_acc_row_t                     attn_out_row;
  logic          [SpadWordBits-1:0] attn_out_values;
  logic          [  VecRdLanes-1:0] attn_req_valid;
  scn_spad_req_t [  VecRdLanes-1:0] attn_req;
  logic          [  VecRdLanes-1:0] attn_req_ready;
  logic          [      NumCtx-1:0] attn_busy;

  assign arr_attn       = !arr_row.info.save && arr_row.info.attn.op != EPI_GEMM;
  assign attn_in_valid  = arr_row_valid && arr_attn;
  assign main_arr_valid = arr_row_valid && !arr_attn;
  assign arr_row_ready  = arr_attn ? attn_in_ready : main_arr_ready;

  scn_vec_attn #(
      .LANES   (ArrayCols),
      .RD_LANES(VecRdLanes)
  ) u_attn (
      .clk                (clk),
      .rst_n              (rst_n),
      .arr_attn_row_valid (attn_in_valid),
      .attn_arr_row_ready (attn_in_ready),
      .arr_attn_row       (arr_row),
      .attn_vec_row_valid (attn_out_valid),
      .vec_attn_row_ready (attn_out_ready),
      .attn_vec_row       (attn_out_row),
      .attn_vec_values    (attn_out_values),
      .attn_spad_req_valid(attn_req_valid),
      .attn_spad_req      (attn_req),
      .spad_attn_req_ready(attn_req_ready),
      .spad_attn_rdata    (spad_vec_rdata),
      .attn_vec_busy      (attn_busy)
  );

  // ----------------------------------------------------------------------------
  // Input selection and buffer
  // ----------------------------------------------------------------------------

  // A source keeps the input for a whole block. At a block boundary array
  // rows win, so a VECTOR tile delays the array's next exchange by at most
  // one tile.
  typedef struct packed {
    scn_blk_info_t               info;
    logic [4:0]                  row;
    logic                        last_row;
    logic [LANES-1:0][Fp32W-1:0] data;
  } lane_row_t;

  typedef struct packed {
    logic      vector;
    lane_row_t row;
  } in_row_t;

  logic    select_job_q;
  logic    source_in_block_q;
  logic    in_valid;
  logic    in_ready;
  logic    in_fire;
  in_row_t in_row;
  logic    row_valid_s0;
  logic    row_ready_s0;
  in_row_t in_row_s0;
  scn_acc_row_t in_source;
  lane_row_t row_s0;
  logic    vector_s0;

  assign main_arr_ready = in_ready && !select_job_q;
  assign job_row_ready = in_ready && select_job_q && (source_in_block_q || !main_arr_valid);
  assign in_valid          = select_job_q ? job_row_valid && (source_in_block_q || !main_arr_valid)
                                         : main_arr_valid;
  assign in_source = select_job_q ? job_row : arr_row;
  assign in_row.vector = select_job_q;
  assign in_row.row.info = in_source.info;
  assign in_row.row.row = in_source.row;
  assign in_row.row.last_row = in_source.last_row;
  // A reduced build keeps the low columns of a row
  assign in_row.row.data = in_source.data[LANES-1:0];
  assign in_fire = in_valid && in_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_job_q      <= 1'b0;
      source_in_block_q <= 1'b0;
    end else begin
      if (in_fire) begin
        source_in_block_q <= !in_row.row.last_row;
      end
      if (!source_in_block_q && !in_fire) begin
        if (main_arr_valid) begin
          select_job_q <= 1'b0;
        end else if (job_row_valid) begin
          select_job_q <= 1'b1;
        end
      end
    end
  end

  scn_skid #(
      .WIDTH($bits(in_row_t))
  ) u_in_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_row),
      .out_valid(row_valid_s0),
      .out_ready(row_ready_s0),
      .out_data (in_row_s0)
  );

  assign row_s0    = in_row_s0.row;
  assign vector_s0 = in_row_s0.vector;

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

  // A VECTOR row takes its FP32 elementwise scale on the same multiplier
  assign need_scale_s0 = (row_s0.info.int_acc || vector_s0) && row_s0.info.col_scale_en;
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

  // The stage metadata is one packed shift register, so that synthesis keeps
  // it in flops
  logic          [Stages:1] valid_q;
  vec_meta_t     [Stages:1] meta_q;
  vec_meta_t                meta_s0;
  scn_blk_info_t            info_s18;
  logic                     func_row_ready;

  always_comb begin
    meta_s0.ctx        = row_s0.info.ctx;
    meta_s0.int_acc    = row_s0.info.int_acc;
    meta_s0.relu       = row_s0.info.relu;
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
    end else if (func_row_ready) begin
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

  scn_vec_delay_ram #(
      .WIDTH($bits(scn_blk_info_t)),
      .DEPTH(Stages)
  ) u_info_delay (
      .clk         (clk),
      .rst_n       (rst_n),
      .delay_enable(advance),
      .delay_in    (row_s0.info),
      .delay_out   (info_s18)
  );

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
  assign advance = (!valid_q[Stages] || func_row_ready) && !wait_scale && !wait_bias;

  assign release_slot  = advance && valid_q[BiasStage] && meta_q[BiasStage].last_row
                      && (meta_q[BiasStage].need_scale || meta_q[BiasStage].need_bias);
  assign release_index = meta_q[BiasStage].slot;

  // ----------------------------------------------------------------------------
  // Prefetch
  // ----------------------------------------------------------------------------

  logic          [VecRdLanes-1:0] fetch_req_valid;
  scn_spad_req_t [VecRdLanes-1:0] fetch_req;
  logic          [VecRdLanes-1:0] fetch_req_ready;

  // Each lane serves the prefetch first, then attention, then tile reads. A
  // request that was presented and not granted keeps its lane, so every
  // request holds until its grant.
  typedef enum logic [1:0] {
    LANE_FETCH = 2'd0,
    LANE_ATTN  = 2'd1,
    LANE_JOB   = 2'd2
  } lane_user_e;

  logic       [VecRdLanes-1:0] holding_q;
  lane_user_e [VecRdLanes-1:0] holder_q;
  lane_user_e [VecRdLanes-1:0] lane_user;

  always_comb begin
    for (int lane = 0; lane < VecRdLanes; lane++) begin
      if (holding_q[lane]) begin
        lane_user[lane] = holder_q[lane];
      end else if (fetch_req_valid[lane]) begin
        lane_user[lane] = LANE_FETCH;
      end else if (attn_req_valid[lane]) begin
        lane_user[lane] = LANE_ATTN;
      end else begin
        lane_user[lane] = LANE_JOB;
      end
      unique case (lane_user[lane])
        LANE_FETCH: begin
          vec_spad_req_valid[lane] = fetch_req_valid[lane];
          vec_spad_req[lane]       = fetch_req[lane];
        end
        LANE_ATTN: begin
          vec_spad_req_valid[lane] = attn_req_valid[lane];
          vec_spad_req[lane]       = attn_req[lane];
        end
        default: begin
          vec_spad_req_valid[lane] = job_req_valid[lane];
          vec_spad_req[lane]       = job_req[lane];
        end
      endcase
    end
  end

  // Readies in a process of their own, so no elaborated mux chain joins them
  // to the requests they answer
  always_comb begin
    for (int lane = 0; lane < VecRdLanes; lane++) begin
      fetch_req_ready[lane] = spad_vec_req_ready[lane] && lane_user[lane] == LANE_FETCH;
      attn_req_ready[lane]  = spad_vec_req_ready[lane] && lane_user[lane] == LANE_ATTN;
      job_req_ready[lane]   = spad_vec_req_ready[lane] && lane_user[lane] == LANE_JOB;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      holding_q <= '0;
      for (int lane = 0; lane < VecRdLanes; lane++) begin
        holder_q[lane] <= LANE_FETCH;
      end
    end else begin
      for (int lane = 0; lane < VecRdLanes; lane++) begin
        holding_q[lane] <= vec_spad_req_valid[lane] && !spad_vec_req_ready[lane];
        holder_q[lane]  <= lane_user[lane];
      end
    end
  end

  logic [ LANES-1:0][Fp32W-1:0] table_scale;
  logic [ LANES-1:0][Fp32W-1:0] table_bias;
  logic [NumCtx-1:0]            fetch_busy;

  scn_vec_fetch #(
      .LANES   (LANES),
      .RD_LANES(JobRdLanes)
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
      .vec_spad_req_valid   (fetch_req_valid[JobRdLanes-1:0]),
      .vec_spad_req         (fetch_req[JobRdLanes-1:0]),
      .spad_vec_req_ready   (fetch_req_ready[JobRdLanes-1:0]),
      .spad_vec_rdata_valid (spad_vec_rdata_valid[JobRdLanes-1:0]),
      .spad_vec_rdata       (spad_vec_rdata[JobRdLanes-1:0])
  );

  // Read lanes past those of a reduced tile reader serve attention alone
  if (JobRdLanes < VecRdLanes) begin : g_attn_lanes
    assign job_req_valid[VecRdLanes-1:JobRdLanes]   = '0;
    assign job_req[VecRdLanes-1:JobRdLanes]         = '0;
    assign fetch_req_valid[VecRdLanes-1:JobRdLanes] = '0;
    assign fetch_req[VecRdLanes-1:JobRdLanes]       = '0;
  end

  // ----------------------------------------------------------------------------
  // Lanes
  // ----------------------------------------------------------------------------

  logic [    LANES-1:0][Fp32W-1:0] value_s1;
  logic [    LANES-1:0][Fp32W-1:0] converted_s13;
  logic [ArrayCols-1:0][Fp32W-1:0] result_s18;

  always_ff @(posedge clk) begin
    if (advance) begin
      value_s1 <= row_s0.data;
    end
  end

  // Columns past a reduced lane count leave as +0.0
  for (genvar lane = LANES; lane < ArrayCols; lane++) begin : g_idle_lane
    assign result_s18[lane] = '0;
  end

  // Each lane module takes its stage enable from an instance of its own, so
  // no enable net crosses the kept boundaries of all 64 lane modules
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic [Fp32W-1:0] scale_s6;
    logic [Fp32W-1:0] bias_s13;
    logic             convert_advance;
    logic             add_advance;

    scn_vec_advance u_convert_advance (
        .advance_out_valid(valid_q[Stages]),
        .advance_out_ready(func_row_ready),
        .advance_hold     (wait_scale || wait_bias),
        .advance_enable   (convert_advance)
    );

    scn_vec_advance u_add_advance (
        .advance_out_valid(valid_q[Stages]),
        .advance_out_ready(func_row_ready),
        .advance_hold     (wait_scale || wait_bias),
        .advance_enable   (add_advance)
    );

    // Without a column scale the lane multiplies by one, which is exact
    assign scale_s6 = meta_q[ScaleStage].need_scale ? table_scale[lane] : FpOne;
    // Adding -0.0 leaves every value unchanged, -0.0 included
    assign bias_s13 = meta_q[BiasStage].need_bias ? table_bias[lane] : FpMinusZero;

    scn_vec_convert u_convert (
        .clk                (clk),
        .vec_conv_enable    (convert_advance),
        .vec_conv_value_s1  (value_s1[lane]),
        .vec_conv_int_s1    (meta_q[1].int_acc),
        .vec_conv_scale_s6  (scale_s6),
        .vec_conv_result_s13(converted_s13[lane])
    );

    scn_vec_add u_add (
        .clk               (clk),
        .rst_n             (rst_n),
        .vec_add_enable    (add_advance),
        .vec_add_value_s13 (converted_s13[lane]),
        .vec_add_bias_s13  (bias_s13),
        .vec_add_relu_s13  (meta_q[BiasStage].relu),
        .vec_add_result_s18(result_s18[lane])
    );
  end

  // ----------------------------------------------------------------------------
  // GELU and output
  // ----------------------------------------------------------------------------

  scn_acc_row_t              func_row;
  logic         [NumCtx-1:0] func_busy;
  logic                      func_out_valid;
  logic                      func_out_ready;
  scn_acc_row_t              func_out_row;

  assign func_row.info     = info_s18;
  assign func_row.row      = meta_q[Stages].row;
  assign func_row.last_row = meta_q[Stages].last_row;
  assign func_row.data     = result_s18;

  scn_vec_func #(
      .LANES(ArrayCols)
  ) u_func (
      .clk                (clk),
      .rst_n              (rst_n),
      .vec_func_row_valid (valid_q[Stages]),
      .func_vec_row_ready (func_row_ready),
      .vec_func_row       (func_row),
      .vec_quant_row_valid(func_out_valid),
      .vec_quant_row_ready(func_out_ready),
      .vec_quant_row      (func_out_row),
      .func_vec_busy      (func_busy)
  );

  // ----------------------------------------------------------------------------
  // Output merge of attention blocks
  // ----------------------------------------------------------------------------

  // A stream keeps the output for a whole block, and the other one takes
  // over at a block boundary when it has a row waiting
  typedef struct packed {
    scn_acc_row_t            row;
    logic [SpadWordBits-1:0] values;
  } out_row_t;

  logic     select_attn_q;
  logic     out_in_block_q;
  logic     out_take;
  logic     merge_valid;
  logic     merge_ready;
  out_row_t merge_row;
  out_row_t out_row;

  assign merge_valid      = select_attn_q ? attn_out_valid : func_out_valid;
  assign merge_row.row    = select_attn_q ? attn_out_row : func_out_row;
  assign merge_row.values = select_attn_q ? attn_out_values : '0;
  assign attn_out_ready   = select_attn_q && merge_ready;
  assign func_out_ready   = !select_attn_q && merge_ready;
  assign out_take         = merge_valid && merge_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_attn_q  <= 1'b0;
      out_in_block_q <= 1'b0;
    end else begin
      if (out_take) begin
        out_in_block_q <= !merge_row.row.last_row;
      end
      if (!out_in_block_q && !merge_valid) begin
        if (select_attn_q && func_out_valid) begin
          select_attn_q <= 1'b0;
        end else if (!select_attn_q && attn_out_valid) begin
          select_attn_q <= 1'b1;
        end
      end else if (out_take && merge_row.row.last_row) begin
        select_attn_q <= select_attn_q ? !func_out_valid : attn_out_valid;
      end
    end
  end

  scn_skid #(
      .WIDTH($bits(out_row_t))
  ) u_out_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (merge_valid),
      .in_ready (merge_ready),
      .in_data  (merge_row),
      .out_valid(vec_quant_row_valid),
      .out_ready(vec_quant_row_ready),
      .out_data (out_row)
  );

  assign vec_quant_row    = out_row.row;
  assign vec_quant_values = out_row.values;

  // ----------------------------------------------------------------------------
  // Busy
  // ----------------------------------------------------------------------------

  // Each skid buffer can hold two rows, so rows inside them are counted per
  // context
  typedef enum logic [1:0] {
    SKID_ARR = 2'd0,
    SKID_IN  = 2'd1,
    SKID_OUT = 2'd2
  } skid_e;

  localparam int unsigned Skids = 3;

  logic [ Skids-1:0]                  skid_push;
  logic [ Skids-1:0]                  skid_pop;
  logic [ Skids-1:0][  CtxW-1:0]      skid_push_ctx;
  logic [ Skids-1:0][  CtxW-1:0]      skid_pop_ctx;
  logic [ Skids-1:0][NumCtx-1:0][1:0] skid_count_q;
  logic [NumCtx-1:0]                  busy_d;

  always_comb begin
    skid_push[SKID_ARR]     = arr_vec_row_valid && arr_vec_row_ready;
    skid_push_ctx[SKID_ARR] = arr_vec_row.info.ctx;
    skid_pop[SKID_ARR]      = arr_row_valid && arr_row_ready;
    skid_pop_ctx[SKID_ARR]  = arr_row.info.ctx;
    skid_push[SKID_IN]      = in_fire;
    skid_push_ctx[SKID_IN]  = in_row.row.info.ctx;
    skid_pop[SKID_IN]       = row_valid_s0 && row_ready_s0;
    skid_pop_ctx[SKID_IN]   = row_s0.info.ctx;
    skid_push[SKID_OUT]     = out_take;
    skid_push_ctx[SKID_OUT] = merge_row.row.info.ctx;
    skid_pop[SKID_OUT]      = vec_quant_row_valid && vec_quant_row_ready;
    skid_pop_ctx[SKID_OUT]  = vec_quant_row.info.ctx;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_count_q <= '0;
    end else begin
      for (int skid = 0; skid < Skids; skid++) begin
        for (int ctx = 0; ctx < NumCtx; ctx++) begin
          skid_count_q[skid][ctx] <= skid_count_q[skid][ctx]
                                  + 2'(skid_push[skid] && skid_push_ctx[skid] == CtxW'(ctx))
                                  - 2'(skid_pop[skid] && skid_pop_ctx[skid] == CtxW'(ctx));
        end
      end
    end
  end

  always_comb begin
    busy_d = fetch_busy | func_busy | job_busy | norm_busy | attn_busy;
    for (int skid = 0; skid < Skids; skid++) begin
      for (int ctx = 0; ctx < NumCtx; ctx++) begin
        if (skid_count_q[skid][ctx] != 2'd0) begin
          busy_d[ctx] = 1'b1;
        end
      end
    end
    for (int stage = 1; stage <= Stages; stage++) begin
      if (valid_q[stage]) begin
        busy_d[meta_q[stage].ctx] = 1'b1;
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
