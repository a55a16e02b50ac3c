// ============================================================================
// scn_vec_attn.sv
// Attention epilogues at four lanes per cycle
// ============================================================================

module scn_vec_attn
  import scn_pkg::*;
  import scn_vec_attn_pkg::*;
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

  localparam int unsigned ChunkLanes = AttnChunkLanes;
  localparam int unsigned Chunks = LANES / ChunkLanes;
  localparam int unsigned ChunkW = AttnChunkW;
  localparam int unsigned WordLanes = SpadWordBits / Fp32W;
  localparam int unsigned InfoDepth = 4;
  localparam int unsigned SideDepth = AttnSideDepth;
  localparam int unsigned SeqW = AttnSeqW;

  if (RecipInStage < 2 || CarryStage < RescaleStage) begin : g_stage_check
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

  if (Chunks != 8 || WordLanes != ChunkLanes) begin : g_lane_check
    $error("scn_vec_attn: a row must take eight chunks of one word each");
  end

  typedef scn_vec_attn_tag_t tag_t;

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
  logic                       serial_valid_next;
  logic                       serial_entry_next;
  logic          [ChunkW-1:0] serial_chunk_next;
  logic                       in_block_next;
  logic          [  SeqW-1:0] seq_next;
  logic                       load_pop_q;

  assign serial_last = serial_valid_q && serial_chunk_q == ChunkW'(Chunks - 1);

  // The head entry starts, or the other one as the head leaves
  assign start_entry = serial_valid_q ? !load_head : load_head;
  assign start_score = load_row[start_entry].info.attn.op == EPI_ATTN_S;
  assign start_ok    = load_complete[start_entry] && (in_block_q || info_room);
  assign start = advance && (!serial_valid_q || serial_last) && start_ok;
  assign info_push = start && !in_block_q;

  always_comb begin
    serial_valid_next = serial_valid_q;
    serial_entry_next = serial_entry_q;
    serial_chunk_next = serial_chunk_q;
    in_block_next     = in_block_q;
    seq_next          = seq_q;
    if (start) begin
      serial_valid_next = 1'b1;
      serial_entry_next = start_entry;
      serial_chunk_next = '0;
      in_block_next     = !load_row[start_entry].last_row;
    end else if (load_pop) begin
      serial_valid_next = 1'b0;
    end else if (advance && serial_valid_q) begin
      serial_chunk_next = serial_chunk_q + ChunkW'(1);
    end
    if (start && start_score) begin
      seq_next = seq_q + SeqW'(1);
    end
  end

  // The entry is released as its last chunk advances. The release leaves
  // for the entry module from a flop, set a cycle ahead from the enable of
  // the next cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      serial_valid_q <= 1'b0;
      serial_entry_q <= 1'b0;
      serial_chunk_q <= '0;
      in_block_q     <= 1'b0;
      seq_q          <= '0;
      load_pop_q     <= 1'b0;
    end else begin
      serial_valid_q <= serial_valid_next;
      serial_entry_q <= serial_entry_next;
      serial_chunk_q <= serial_chunk_next;
      in_block_q <= in_block_next;
      seq_q <= seq_next;
      load_pop_q <= advance_next && serial_valid_next && serial_chunk_next == ChunkW'(Chunks - 1);
    end
  end

  assign load_pop = load_pop_q;

  // The tag takes the row fields, and the row values give only their
  // maximum and sum here
  /* verilator lint_off UNUSEDSIGNAL */
  scn_acc_row_t                    serial_row;
  logic         [SpadWordBits-1:0] serial_values;
  /* verilator lint_on UNUSEDSIGNAL */
  tag_t                            tag_s0;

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
  end

  // ----------------------------------------------------------------------------
  // Lane operands
  // ----------------------------------------------------------------------------

  // The lanes take the operands of stage 0 from flops, which are loaded
  // with the chunk of the next cycle. The entry of a chunk in flight is
  // never written, so its words can be read a cycle early. Only the data
  // and scale of the row and the rescale factor of its values are read.
  /* verilator lint_off UNUSEDSIGNAL */
  scn_acc_row_t                               next_row;
  logic         [SpadWordBits-1:0]            next_values;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                       next_score;
  logic         [  ChunkLanes-1:0][Fp32W-1:0] next_data;
  logic         [  ChunkLanes-1:0][Fp32W-1:0] next_output;
  logic         [  ChunkLanes-1:0][Fp32W-1:0] scale_a_q;
  logic         [       Fp32W-1:0]            scale_b_q;
  logic         [  ChunkLanes-1:0][Fp32W-1:0] pv_q;
  logic         [       Fp32W-1:0]            old_max_s1;
  logic         [       Fp32W-1:0]            old_sum_s1;

  always_comb begin
    next_row    = load_row[serial_entry_next];
    next_values = load_values[serial_entry_next];
    next_output = load_output[serial_entry_next][serial_chunk_next];
    next_score  = next_row.info.attn.op == EPI_ATTN_S;
    for (int lane = 0; lane < ChunkLanes; lane++) begin
      next_data[lane] = next_row.data[ChunkLanes*serial_chunk_next+lane];
    end
  end

  // Scale: x = S * score_scale, or O * c for PV
  always_ff @(posedge clk) begin
    if (advance) begin
      for (int lane = 0; lane < ChunkLanes; lane++) begin
        scale_a_q[lane] <= next_score ? next_data[lane] : next_output[lane];
        pv_q[lane]      <= next_data[lane];
      end
      scale_b_q  <= next_score ? next_row.info.attn.softmax_scale : next_values[2*Fp32W+:Fp32W];
      old_max_s1 <= serial_values[0+:Fp32W];
      old_sum_s1 <= serial_values[Fp32W+:Fp32W];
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
  // Function lanes and row units
  // ----------------------------------------------------------------------------

  logic [  ChunkLanes-1:0][Fp32W-1:0] product_s7;
  logic [  ChunkLanes-1:0][Fp32W-1:0] exp_s36;
  logic [  ChunkLanes-1:0][Fp32W-1:0] line_s37;
  logic [       Fp32W-1:0]            neg_max_s21;
  logic [       Fp32W-1:0]            final_b_s26;
  logic [SpadWordBits-1:0]            row_values;
  // The tree results are taken by stage rather than by their valid
  /* verilator lint_off UNUSEDSIGNAL */
  logic                               tile_max_valid;
  logic                               sum_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar lane = 0; lane < ChunkLanes; lane++) begin : g_lane
    scn_vec_attn_lane u_lane (
        .clk                 (clk),
        .rst_n               (rst_n),
        .attn_lane_enable    (group_advance[GroupLane+lane]),
        .attn_lane_exp_enable(group_advance[GroupExp+lane]),
        .attn_lane_index     (2'(lane)),
        .attn_lane_scale_a_s0(scale_a_q[lane]),
        .attn_lane_scale_b_s0(scale_b_q),
        .attn_lane_pv_s0     (pv_q[lane]),
        .attn_lane_score_s21 (tag_q[ShiftStage].score),
        .row_lane_neg_max_s21(neg_max_s21),
        .row_lane_final_b_s26(final_b_s26),
        .attn_lane_score_s36 (tag_q[ExpOutStage].score),
        .attn_lane_chunk_s36 (tag_q[ExpOutStage].chunk),
        .attn_lane_count_s36 (tag_q[ExpOutStage].count),
        .lane_row_product_s7 (product_s7[lane]),
        .lane_row_exp_s36    (exp_s36[lane]),
        .lane_attn_line_s37  (line_s37[lane])
    );
  end

  scn_vec_attn_row u_row (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .attn_row_enable        (group_advance[GroupRow]),
      .attn_row_old_max_s1    (old_max_s1),
      .attn_row_old_sum_s1    (old_sum_s1),
      .attn_row_valid_s1      (valid_q[1]),
      .attn_row_tag_s1        (tag_q[1]),
      .attn_row_valid_s7      (valid_q[ScaledStage]),
      .attn_row_tag_s7        (tag_q[ScaledStage]),
      .attn_row_tag_s19       (tag_q[TileMaxStage]),
      .attn_row_valid_s20     (valid_q[NewMaxStage]),
      .attn_row_tag_s20       (tag_q[NewMaxStage]),
      .attn_row_valid_s25     (valid_q[InverseStage]),
      .attn_row_tag_s25       (tag_q[InverseStage]),
      .attn_row_valid_s35     (valid_q[RescaleStage]),
      .attn_row_tag_s35       (tag_q[RescaleStage]),
      .attn_row_valid_s36     (valid_q[ExpOutStage]),
      .attn_row_tag_s36       (tag_q[ExpOutStage]),
      .attn_row_tag_s60       (tag_q[CarryStage-1]),
      .attn_row_valid_s73     (valid_q[SOutStage]),
      .attn_row_tag_s73       (tag_q[SOutStage]),
      .lane_row_product_s7    (product_s7),
      .lane_row_exp_s36       (exp_s36),
      .row_lane_neg_max_s21   (neg_max_s21),
      .row_lane_final_b_s26   (final_b_s26),
      .row_attn_values        (row_values),
      .row_attn_tile_max_valid(tile_max_valid),
      .row_attn_sum_valid     (sum_valid)
  );

  // ----------------------------------------------------------------------------
  // Result line to the output stage
  // ----------------------------------------------------------------------------

  logic [ChunkLanes-1:0][Fp32W-1:0] line_out;

  scn_vec_delay_ram #(
      .AHEAD(1'b1),
      .WIDTH(ChunkLanes * Fp32W),
      .DEPTH(SOutStage - LineStage)
  ) u_line_delay (
      .clk         (clk),
      .rst_n       (rst_n),
      .delay_enable(group_advance[GroupLine]),
      .delay_in    (line_s37),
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

  logic                             score_out;
  logic                             chunk_out;
  // The collector needs only the position of the chunk
  /* verilator lint_off UNUSEDSIGNAL */
  tag_t                             out_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ChunkLanes-1:0][Fp32W-1:0] out_chunk;
  logic                             row_done;
  logic [     LANES-1:0][Fp32W-1:0] collect_q;
  logic [     LANES-1:0][Fp32W-1:0] collect_row;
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
  end

  always_comb begin
    out_row.row.info     = info_head;
    out_row.row.row      = out_tag.row;
    out_row.row.last_row = out_tag.last_row;
    out_row.row.data     = collect_row;
    out_row.values       = score_out ? row_values : '0;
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
