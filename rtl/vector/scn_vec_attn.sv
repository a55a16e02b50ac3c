// ============================================================================
// scn_vec_attn.sv
// Attention epilogues at four lanes per cycle
// ============================================================================

module scn_vec_attn
  import scn_pkg::*;
  import scn_vec_func_pkg::*;
  import scn_vec_stage_pkg::*;
#(
    parameter int unsigned LANES    = VecLanes,
    parameter int unsigned RD_LANES = VecRdLanes
) (
    input logic clk,
    input logic rst_n,

    // Attention rows from the array
    input  logic         arr_attn_row_valid,
    output logic         attn_arr_row_ready,
    input  scn_acc_row_t arr_attn_row,

    // Finished rows, with the row values word of an S row
    output logic                            attn_vec_row_valid,
    input  logic                            vec_attn_row_ready,
    output scn_acc_row_t                    attn_vec_row,
    output logic         [SpadWordBits-1:0] attn_vec_values,

    // Scratchpad read lanes
    output logic          [RD_LANES-1:0]                   attn_spad_req_valid,
    output scn_spad_req_t [RD_LANES-1:0]                   attn_spad_req,
    input  logic          [RD_LANES-1:0]                   spad_attn_req_ready,
    input  logic          [RD_LANES-1:0][SpadWordBits-1:0] spad_attn_rdata,

    output logic [NumCtx-1:0] attn_vec_busy
);

  localparam int unsigned ChunkLanes = 4;
  localparam int unsigned Chunks = LANES / ChunkLanes;
  localparam int unsigned ChunkW = 3;
  localparam int unsigned WordLanes = SpadWordBits / Fp32W;
  localparam int unsigned InfoDepth = 4;
  localparam int unsigned SideDepth = 16;
  localparam int unsigned SeqW = $clog2(SideDepth);

  // Stages of the S path, counted from the chunk entering at stage 0
  localparam int unsigned ScaledStage = FmulStages;
  localparam int unsigned TileMaxStage = ScaledStage + MaxTreeStages;
  localparam int unsigned NewMaxStage = TileMaxStage + 1;
  localparam int unsigned ShiftStage = NewMaxStage + 1;
  localparam int unsigned ExpInStage = ShiftStage + FaddStages;
  localparam int unsigned RescaleStage = NewMaxStage + FaddStages + VecExpStages;
  localparam int unsigned ExpOutStage = ExpInStage + VecExpStages;
  localparam int unsigned SumStage = ExpOutStage + SumTreeStages;
  localparam int unsigned CarryStage = SumStage - FmulStages;
  localparam int unsigned SOutStage = SumStage + FaddStages;

  // Stages of the PV path. The reciprocal of the sum is formed from a
  // delayed copy of the sum, so that it is held from chunk 0 to chunk 7 of
  // its own row at the final multiply.
  localparam int unsigned FinalStage = ExpInStage;
  localparam int unsigned InverseStage = FinalStage - 1;
  localparam int unsigned RecipInStage = InverseStage - VecRecipStages;
  localparam int unsigned PvOutStage = FinalStage + FmulStages;

  if (RecipInStage < 1 || CarryStage < RescaleStage) begin : g_stage_check
    $error("scn_vec_attn: the row-rate units do not fit the S and PV paths");
  end

  // A PV result joins the line of the S path at the exponential output
  if (PvOutStage >= ExpOutStage) begin : g_line_check
    $error("scn_vec_attn: the PV path must end before the exponential output");
  end

  // The side buffer holds every S row between the serializer and the output
  if ((SOutStage + 2 * Chunks) / Chunks + 1 > SideDepth) begin : g_side_check
    $error("scn_vec_attn: the side buffer is too small for the S path");
  end

  localparam logic [Fp32W-1:0] FpOne = 32'h3F80_0000;
  localparam logic [Fp32W-1:0] MinusInf = 32'hFF80_0000;

  if (Chunks != 8 || WordLanes != ChunkLanes) begin : g_lane_check
    $error("scn_vec_attn: a row must take eight chunks of one word each");
  end

  typedef struct packed {
    logic [ChunkW-1:0] chunk;
    logic [4:0]        row;
    logic              last_row;
    logic              score;
    logic              last;
    logic [5:0]        count;
    logic [SeqW-1:0]   seq;
  } tag_t;

  typedef struct packed {
    logic [Fp32W-1:0] rescale;
    logic [Fp32W-1:0] new_max;
    logic [Fp32W-1:0] old_sum;
    logic [Fp32W-1:0] old_max;
  } side_t;

  function automatic logic [Fp32W-1:0] negate(input logic [Fp32W-1:0] value);
    return {!value[31], value[30:0]};
  endfunction

  // ----------------------------------------------------------------------------
  // Entries
  // ----------------------------------------------------------------------------

  logic                                                          advance;
  logic                                                          advance_next;
  logic                                                          out_push;
  logic                                                          out_pop;
  logic                                                          out_full;
  logic         [       1:0]                                     out_count;
  logic                                                          load_pop;
  logic                                                          load_head;
  logic         [       1:0]                                     load_complete;
  scn_acc_row_t [       1:0]                                     load_row;
  logic         [       1:0][    RD_LANES-1:0][SpadWordBits-1:0] load_output;
  logic         [       1:0][SpadWordBits-1:0]                   load_values;
  logic         [NumCtx-1:0]                                     load_busy;

  scn_vec_attn_load #(
      .LANES   (LANES),
      .RD_LANES(RD_LANES)
  ) u_load (
      .clk                (clk),
      .rst_n              (rst_n),
      .arr_load_row_valid (arr_attn_row_valid),
      .load_arr_row_ready (attn_arr_row_ready),
      .arr_load_row       (arr_attn_row),
      .load_pop           (load_pop),
      .load_head          (load_head),
      .load_complete      (load_complete),
      .load_row           (load_row),
      .load_output        (load_output),
      .load_values        (load_values),
      .load_spad_req_valid(attn_spad_req_valid),
      .load_spad_req      (attn_spad_req),
      .spad_load_req_ready(spad_attn_req_ready),
      .spad_load_rdata    (spad_attn_rdata),
      .load_vec_busy      (load_busy)
  );

  // ----------------------------------------------------------------------------
  // Serializer
  // ----------------------------------------------------------------------------

  // A row is sent in eight chunks straight from its entry. Every row leaves
  // at the output stage of the S path, so a row can follow any row at once
  // and rows leave in the order they start. A block start needs a free
  // description entry.
  logic                       serial_valid_q;
  logic                       serial_entry_q;
  logic          [ChunkW-1:0] serial_chunk_q;
  logic                       serial_last;
  logic                       start_entry;
  logic                       start_score;
  logic                       start_ok;
  logic                       start;
  logic                       in_block_q;
  logic                       info_room;
  logic                       info_push;
  logic                       info_pop;
  scn_blk_info_t              info_head;
  logic          [NumCtx-1:0] info_busy;
  logic          [  SeqW-1:0] seq_q;

  assign serial_last = serial_valid_q && serial_chunk_q == ChunkW'(Chunks - 1);
  assign load_pop = advance && serial_last;

  // The head entry starts, or the other one as the head leaves
  assign start_entry = serial_valid_q ? !load_head : load_head;
  assign start_score = load_row[start_entry].info.attn.op == EPI_ATTN_S;
  assign start_ok    = load_complete[start_entry] && (in_block_q || info_room);
  assign start = advance && (!serial_valid_q || serial_last) && start_ok;
  assign info_push = start && !in_block_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      serial_valid_q <= 1'b0;
      serial_entry_q <= 1'b0;
      serial_chunk_q <= '0;
      in_block_q     <= 1'b0;
      seq_q          <= '0;
    end else begin
      if (start) begin
        serial_valid_q <= 1'b1;
        serial_entry_q <= start_entry;
        serial_chunk_q <= '0;
        in_block_q     <= !load_row[start_entry].last_row;
      end else if (load_pop) begin
        serial_valid_q <= 1'b0;
      end else if (advance && serial_valid_q) begin
        serial_chunk_q <= serial_chunk_q + ChunkW'(1);
      end
      if (start && start_score) begin
        seq_q <= seq_q + SeqW'(1);
      end
    end
  end

  scn_acc_row_t                               serial_row;
  // The fourth word of the row values is zero and is not read
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [SpadWordBits-1:0]            serial_values;
  /* verilator lint_on UNUSEDSIGNAL */
  tag_t                                       tag_s0;
  logic         [  ChunkLanes-1:0][Fp32W-1:0] data_s0;
  logic         [  ChunkLanes-1:0][Fp32W-1:0] output_s0;

  always_comb begin
    serial_row      = load_row[serial_entry_q];
    serial_values   = load_values[serial_entry_q];
    tag_s0.chunk    = serial_chunk_q;
    tag_s0.row      = serial_row.row;
    tag_s0.last_row = serial_row.last_row;
    tag_s0.score    = serial_row.info.attn.op == EPI_ATTN_S;
    tag_s0.last     = serial_row.info.attn.op == EPI_ATTN_LAST;
    tag_s0.count    = serial_row.info.attn.keys_valid;
    tag_s0.seq      = seq_q - SeqW'(1);
    output_s0       = load_output[serial_entry_q][serial_chunk_q];
    for (int lane = 0; lane < ChunkLanes; lane++) begin
      data_s0[lane] = serial_row.data[ChunkLanes*serial_chunk_q+lane];
    end
  end

  // ----------------------------------------------------------------------------
  // Chunk tags
  // ----------------------------------------------------------------------------

  logic [SOutStage:1] valid_q;
  tag_t [SOutStage:1] tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (advance) begin
      valid_q <= {valid_q[SOutStage-1:1], serial_valid_q};
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      tag_q[1] <= tag_s0;
      for (int stage = 2; stage <= SOutStage; stage++) begin
        tag_q[stage] <= tag_q[stage-1];
      end
    end
  end

  function automatic logic lane_in_tile(input logic [ChunkW-1:0] chunk, input logic [5:0] count,
                                        input logic [1:0] lane);
    return {1'b0, chunk, lane} < count;
  endfunction

  // ----------------------------------------------------------------------------
  // Row values of S rows in flight
  // ----------------------------------------------------------------------------

  // One entry per S row, indexed by its sequence number
  side_t [SideDepth-1:0] side_q;
  logic  [    Fp32W-1:0] new_max_s20;
  logic  [    Fp32W-1:0] rescale_value;

  always_ff @(posedge clk) begin
    if (advance) begin
      if (serial_valid_q && tag_s0.chunk == '0 && tag_s0.score) begin
        side_q[tag_s0.seq].old_max <= serial_values[0+:Fp32W];
        side_q[tag_s0.seq].old_sum <= serial_values[Fp32W+:Fp32W];
      end
      if (valid_q[NewMaxStage] && tag_q[NewMaxStage].chunk == '0 && tag_q[NewMaxStage].score) begin
        side_q[tag_q[NewMaxStage].seq].new_max <= new_max_s20;
      end
      if (valid_q[RescaleStage] && tag_q[RescaleStage].chunk == '0 && tag_q[RescaleStage].score) begin
        side_q[tag_q[RescaleStage].seq].rescale <= rescale_value;
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Stage enables, one copy per group
  // ----------------------------------------------------------------------------

  localparam int unsigned Groups = 2 + 2 * ChunkLanes;
  localparam int unsigned GroupRow = 0;
  localparam int unsigned GroupLine = 1;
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

  // ----------------------------------------------------------------------------
  // Scale: x = S * score_scale, or O * c for PV
  // ----------------------------------------------------------------------------

  logic [ChunkLanes-1:0][Fp32W-1:0] product_s7;
  logic [ChunkLanes-1:0][Fp32W-1:0] max_in_s7;
  logic [ChunkLanes-1:0][Fp32W-1:0] product_s21;
  logic [ChunkLanes-1:0][Fp32W-1:0] pv_s21;
  logic [     Fp32W-1:0]            multiplier_s0;

  assign multiplier_s0 = tag_s0.score ? serial_row.info.attn.softmax_scale
                                      : serial_values[2*Fp32W+:Fp32W];

  for (genvar lane = 0; lane < ChunkLanes; lane++) begin : g_scale
    scn_vec_fmul #(
        .AHEAD(1'b1)
    ) u_scale (
        .clk           (clk),
        .rst_n         (rst_n),
        .fmul_enable   (group_advance[GroupLane+lane]),
        .fmul_a_s0     (tag_s0.score ? data_s0[lane] : output_s0[lane]),
        .fmul_b_s0     (multiplier_s0),
        .fmul_result_s7(product_s7[lane])
    );

    assign max_in_s7[lane] = lane_in_tile(
        tag_q[ScaledStage].chunk, tag_q[ScaledStage].count, 2'(lane)
    ) ? product_s7[lane] : MinusInf;
  end

  scn_vec_delay #(
      .AHEAD(1'b1),
      .WIDTH(ChunkLanes * Fp32W),
      .DEPTH(ShiftStage - ScaledStage)
  ) u_product_delay (
      .clk         (clk),
      .rst_n       (rst_n),
      .delay_enable(group_advance[GroupLine]),
      .delay_in    (product_s7),
      .delay_out   (product_s21)
  );

  scn_vec_delay #(
      .AHEAD(1'b1),
      .WIDTH(ChunkLanes * Fp32W),
      .DEPTH(ShiftStage)
  ) u_pv_delay (
      .clk         (clk),
      .rst_n       (rst_n),
      .delay_enable(group_advance[GroupLine]),
      .delay_in    (data_s0),
      .delay_out   (pv_s21)
  );

  // ----------------------------------------------------------------------------
  // Running maximum and rescale factor
  // ----------------------------------------------------------------------------

  // The reduction result is taken by stage rather than by its valid
  /* verilator lint_off UNUSEDSIGNAL */
  logic             tile_max_valid;
  logic             sum_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [Fp32W-1:0] tile_max_s19;
  logic [Fp32W-1:0] new_max_q;
  logic [Fp32W-1:0] rescale_in_s25;

  scn_vec_reduce #(
      .MAXIMUM(1'b1)
  ) u_tile_max (
      .clk                  (clk),
      .rst_n                (rst_n),
      .reduce_enable        (group_advance[GroupRow]),
      .reduce_chunk_valid_s0(valid_q[ScaledStage] && tag_q[ScaledStage].score),
      .reduce_chunk_index_s0(tag_q[ScaledStage].chunk),
      .reduce_chunk_s0      (max_in_s7),
      .reduce_result_valid  (tile_max_valid),
      .reduce_result        (tile_max_s19)
  );

  // The running maximum is the lower-lane operand of the node
  scn_vec_fmax #(
      .AHEAD(1'b1)
  ) u_new_max (
      .clk           (clk),
      .rst_n         (rst_n),
      .fmax_enable   (group_advance[GroupRow]),
      .fmax_a_s0     (side_q[tag_q[TileMaxStage].seq].old_max),
      .fmax_b_s0     (tile_max_s19),
      .fmax_result_s1(new_max_s20)
  );

  always_ff @(posedge clk) begin
    if (advance && valid_q[NewMaxStage] && tag_q[NewMaxStage].chunk == '0
        && tag_q[NewMaxStage].score) begin
      new_max_q <= new_max_s20;
    end
  end

  scn_vec_fadd #(
      .AHEAD(1'b1)
  ) u_rescale_sub (
      .clk           (clk),
      .rst_n         (rst_n),
      .fadd_enable   (group_advance[GroupRow]),
      .fadd_a_s0     (side_q[tag_q[NewMaxStage].seq].old_max),
      .fadd_b_s0     (negate(new_max_s20)),
      .fadd_result_s5(rescale_in_s25)
  );


  // ----------------------------------------------------------------------------
  // e = exp(x - m_new), or O * c + PV for PV
  // ----------------------------------------------------------------------------

  logic [ChunkLanes-1:0][Fp32W-1:0] shifted_s26;
  logic [ChunkLanes-1:0][Fp32W-1:0] exp_value;
  logic [ChunkLanes-1:0][Fp32W-1:0] e_value;

  for (genvar lane = 0; lane < ChunkLanes; lane++) begin : g_shift
    scn_vec_fadd #(
        .AHEAD(1'b1)
    ) u_shift (
        .clk           (clk),
        .rst_n         (rst_n),
        .fadd_enable   (group_advance[GroupLane+lane]),
        .fadd_a_s0     (product_s21[lane]),
        .fadd_b_s0     (tag_q[ShiftStage].score ? negate(new_max_q) : pv_s21[lane]),
        .fadd_result_s5(shifted_s26[lane])
    );

    scn_vec_exp u_exp (
        .clk           (clk),
        .rst_n         (rst_n),
        .exp_enable    (group_advance[GroupExp+lane]),
        .exp_x_s0      (shifted_s26[lane]),
        .exp_result_s10(exp_value[lane])
    );

    assign e_value[lane] = lane_in_tile(
        tag_q[ExpOutStage].chunk, tag_q[ExpOutStage].count, 2'(lane)
    ) ? exp_value[lane] : '0;
  end

  // ----------------------------------------------------------------------------
  // Running sum: s = s * c + sum of e
  // ----------------------------------------------------------------------------

  logic [Fp32W-1:0] tile_sum;
  logic [Fp32W-1:0] carried;
  logic [Fp32W-1:0] new_sum;

  scn_vec_reduce #(
      .MAXIMUM(1'b0)
  ) u_tile_sum (
      .clk                  (clk),
      .rst_n                (rst_n),
      .reduce_enable        (group_advance[GroupRow]),
      .reduce_chunk_valid_s0(valid_q[ExpOutStage] && tag_q[ExpOutStage].score),
      .reduce_chunk_index_s0(tag_q[ExpOutStage].chunk),
      .reduce_chunk_s0      (e_value),
      .reduce_result_valid  (sum_valid),
      .reduce_result        (tile_sum)
  );

  scn_vec_fmul #(
      .AHEAD(1'b1)
  ) u_carry (
      .clk           (clk),
      .rst_n         (rst_n),
      .fmul_enable   (group_advance[GroupRow]),
      .fmul_a_s0     (side_q[tag_q[CarryStage].seq].old_sum),
      .fmul_b_s0     (side_q[tag_q[CarryStage].seq].rescale),
      .fmul_result_s7(carried)
  );

  scn_vec_fadd #(
      .AHEAD(1'b1)
  ) u_new_sum (
      .clk           (clk),
      .rst_n         (rst_n),
      .fadd_enable   (group_advance[GroupRow]),
      .fadd_a_s0     (carried),
      .fadd_b_s0     (tile_sum),
      .fadd_result_s5(new_sum)
  );

  // ----------------------------------------------------------------------------
  // Last key tile: y = O * recip(s)
  // ----------------------------------------------------------------------------

  logic [     Fp32W-1:0]            sum_delayed;
  logic [     Fp32W-1:0]            inverse_value;
  logic [     Fp32W-1:0]            inverse_q;
  logic [ChunkLanes-1:0][Fp32W-1:0] pv_result;

  // Row-rate units, one input per row in the stage of chunk 0
  scn_vec_exp u_rescale_exp (
      .clk           (clk),
      .rst_n         (rst_n),
      .exp_enable    (group_advance[GroupRow]),
      .exp_x_s0      (rescale_in_s25),
      .exp_result_s10(rescale_value)
  );

  scn_vec_delay #(
      .AHEAD(1'b1),
      .WIDTH(Fp32W),
      .DEPTH(RecipInStage)
  ) u_sum_delay (
      .clk         (clk),
      .rst_n       (rst_n),
      .delay_enable(group_advance[GroupRow]),
      .delay_in    (serial_values[Fp32W+:Fp32W]),
      .delay_out   (sum_delayed)
  );

  scn_vec_recip u_recip (
      .clk            (clk),
      .rst_n          (rst_n),
      .recip_enable   (group_advance[GroupRow]),
      .recip_x_s0     (sum_delayed),
      .recip_result_s9(inverse_value)
  );

  always_ff @(posedge clk) begin
    if (advance && valid_q[InverseStage] && tag_q[InverseStage].chunk == '0
        && !tag_q[InverseStage].score) begin
      inverse_q <= inverse_value;
    end
  end

  // A PV row that is not the last one multiplies by one, which is exact
  for (genvar lane = 0; lane < ChunkLanes; lane++) begin : g_final
    scn_vec_fmul #(
        .AHEAD(1'b1)
    ) u_final (
        .clk           (clk),
        .rst_n         (rst_n),
        .fmul_enable   (group_advance[GroupLane+lane]),
        .fmul_a_s0     (shifted_s26[lane]),
        .fmul_b_s0     (tag_q[FinalStage].last ? inverse_q : FpOne),
        .fmul_result_s7(pv_result[lane])
    );
  end

  // ----------------------------------------------------------------------------
  // Result line to the output stage
  // ----------------------------------------------------------------------------

  // A PV result waits for the stage of the exponential and then shares the
  // line of the S values, so a PV row right behind an S row cannot overtake
  // it
  logic [ChunkLanes-1:0][Fp32W-1:0] pv_result_late;
  logic [ChunkLanes-1:0][Fp32W-1:0] line_in;
  logic [ChunkLanes-1:0][Fp32W-1:0] line_out;

  scn_vec_delay #(
      .AHEAD(1'b1),
      .WIDTH(ChunkLanes * Fp32W),
      .DEPTH(ExpOutStage - PvOutStage)
  ) u_pv_result_delay (
      .clk         (clk),
      .rst_n       (rst_n),
      .delay_enable(group_advance[GroupLine]),
      .delay_in    (pv_result),
      .delay_out   (pv_result_late)
  );

  assign line_in = tag_q[ExpOutStage].score ? e_value : pv_result_late;

  scn_vec_delay_ram #(
      .AHEAD(1'b1),
      .WIDTH(ChunkLanes * Fp32W),
      .DEPTH(SOutStage - ExpOutStage)
  ) u_line_delay (
      .clk         (clk),
      .rst_n       (rst_n),
      .delay_enable(group_advance[GroupLine]),
      .delay_in    (line_in),
      .delay_out   (line_out)
  );

  // ----------------------------------------------------------------------------
  // Block descriptions of rows in flight
  // ----------------------------------------------------------------------------

  scn_vec_desc_table #(
      .DEPTH(InfoDepth)
  ) u_desc (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (info_push),
      .push_info(load_row[start_entry].info),
      .room     (info_room),
      .pop      (info_pop),
      .head_info(info_head),
      .ctx_busy (info_busy)
  );

  // ----------------------------------------------------------------------------
  // Collector and output
  // ----------------------------------------------------------------------------

  logic                               score_out;
  logic                               chunk_out;
  // The collector needs only the position of the chunk
  /* verilator lint_off UNUSEDSIGNAL */
  tag_t                               out_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [  ChunkLanes-1:0][Fp32W-1:0] out_chunk;
  logic                               row_done;
  logic [       LANES-1:0][Fp32W-1:0] collect_q;
  logic [       LANES-1:0][Fp32W-1:0] collect_row;
  logic [SpadWordBits-1:0]            values_q;
  typedef struct packed {
    scn_acc_row_t            row;
    logic [SpadWordBits-1:0] values;
  } out_row_t;

  out_row_t       out_row;
  out_row_t       out_head;
  out_row_t [1:0] out_entry;

  assign chunk_out    = valid_q[SOutStage];
  assign score_out    = chunk_out && tag_q[SOutStage].score;
  assign out_tag      = tag_q[SOutStage];
  assign out_chunk    = line_out;
  assign row_done     = chunk_out && out_tag.chunk == ChunkW'(Chunks - 1);
  assign info_pop     = advance && row_done && out_tag.last_row;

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

  always_comb begin
    collect_row = collect_q;
    for (int lane = 0; lane < ChunkLanes; lane++) begin
      collect_row[ChunkLanes*out_tag.chunk+lane] = out_chunk[lane];
    end
  end

  always_ff @(posedge clk) begin
    if (advance && chunk_out) begin
      collect_q <= collect_row;
    end
    // Row values in the scratch layout: maximum, sum, rescale factor, zero
    if (advance && score_out && tag_q[SOutStage].chunk == '0) begin
      values_q <= {
        32'd0, side_q[tag_q[SOutStage].seq].rescale, new_sum, side_q[tag_q[SOutStage].seq].new_max
      };
    end
  end

  always_comb begin
    out_row.row.info     = info_head;
    out_row.row.row      = out_tag.row;
    out_row.row.last_row = out_tag.last_row;
    out_row.row.data     = collect_row;
    out_row.values       = score_out ? values_q : '0;
  end

  assign out_push = advance && row_done;

  scn_vec_out_buffer #(
      .WIDTH($bits(out_row_t))
  ) u_out (
      .clk             (clk),
      .rst_n           (rst_n),
      .buffer_push     (out_push),
      .buffer_push_data(out_row),
      .buffer_out_valid(attn_vec_row_valid),
      .buffer_out_ready(vec_attn_row_ready),
      .buffer_out_data (out_head),
      .buffer_pop      (out_pop),
      .buffer_count    (out_count),
      .buffer_entry    (out_entry)
  );

  assign attn_vec_row    = out_head.row;
  assign attn_vec_values = out_head.values;

  // ----------------------------------------------------------------------------
  // Busy
  // ----------------------------------------------------------------------------

  always_comb begin
    attn_vec_busy = load_busy | info_busy;
    for (int entry = 0; entry < 2; entry++) begin
      if (out_count > 2'(entry)) begin
        attn_vec_busy[out_entry[entry].row.info.ctx] = 1'b1;
      end
    end
  end

endmodule
