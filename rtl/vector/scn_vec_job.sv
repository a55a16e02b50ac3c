// ============================================================================
// scn_vec_job.sv
// VECTOR tile row reader and MX input conversion
// ============================================================================

module scn_vec_job
  import scn_pkg::*;
#(
    parameter int unsigned LANES    = VecLanes,
    parameter int unsigned RD_LANES = VecRdLanes
) (
    input logic clk,
    input logic rst_n,

    // Tiles from the command processor
    input  logic         cmd_vec_job_valid,
    output logic         cmd_vec_job_ready,
    input  scn_vec_cmd_t cmd_vec_job,

    // Rows into the epilogue
    output logic                     job_vec_row_valid,
    input  logic                     vec_job_row_ready,
    output scn_acc_row_t             job_vec_row,
    output scn_vec_op_e              job_vec_op,
    output logic         [      5:0] job_vec_count,
    output logic         [Fp32W-1:0] job_vec_eps,

    // Scratchpad read lanes, granted only when the bias prefetch leaves them
    output logic          [RD_LANES-1:0]                   job_spad_req_valid,
    output scn_spad_req_t [RD_LANES-1:0]                   job_spad_req,
    input  logic          [RD_LANES-1:0]                   spad_job_req_ready,
    input  logic          [RD_LANES-1:0][SpadWordBits-1:0] spad_job_rdata,

    output logic [NumCtx-1:0] job_vec_busy
);

  localparam int unsigned Rows = 32;
  localparam int unsigned RowW = $clog2(Rows) + 1;
  localparam int unsigned Slots = 4;
  localparam int unsigned SlotW = $clog2(Slots);
  localparam int unsigned ScaleWords = 2;
  localparam int unsigned ScaleLane = RD_LANES - ScaleWords;
  localparam int unsigned WordLanes = SpadWordBits / Fp32W;
  localparam logic [3:0] InFp32 = 4'd0;
  localparam logic [3:0] InMxfp8E4 = 4'd2;
  localparam logic [3:0] InMxfp8E5 = 4'd3;

  if (LANES * Fp32W != RD_LANES * SpadWordBits || Rows != ArrayRows) begin : g_lane_check
    $error("scn_vec_job: one FP32 row must take one word per read lane");
  end

  if (RD_LANES < ScaleWords) begin : g_scale_lane_check
    $error("scn_vec_job: the MX scale run needs two read lanes");
  end

  typedef struct packed {
    logic             valid;
    logic             scale;
    logic [SlotW-1:0] slot;
  } return_t;

  // ----------------------------------------------------------------------------
  // Tile
  // ----------------------------------------------------------------------------

  logic                    active_q;
  // The geometry fields are read by the DWCONV datapath from the command
  // itself
  /* verilator lint_off UNUSEDSIGNAL */
  scn_vec_cmd_t            cmd_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                    dwconv_q;
  logic                    job_take;
  logic                    dwconv_start;
  logic         [RowW-1:0] out_row_q;
  logic                    row_take;
  logic                    tile_done;
  logic                    mx_in;
  logic         [     3:0] row_words;
  logic         [RowW-1:0] rows_read;

  // The ready is held low in reset
  logic                    run_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  assign cmd_vec_job_ready = run_q && !active_q;
  assign job_take          = cmd_vec_job_valid && cmd_vec_job_ready;
  assign dwconv_start      = job_take && cmd_vec_job.op == VOP_DWCONV;
  assign mx_in             = cmd_q.in_fmt != InFp32;
  assign tile_done         = row_take && out_row_q == RowW'(Rows - 1);
  assign rows_read         = RowW'(cmd_q.blk.m_valid);

  always_comb begin
    unique case (cmd_q.in_fmt)
      InFp32:               row_words = 4'(RD_LANES);
      InMxfp8E4, InMxfp8E5: row_words = 4'd2;
      default:              row_words = 4'd1;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q  <= 1'b0;
      dwconv_q  <= 1'b0;
      out_row_q <= '0;
    end else begin
      if (job_take) begin
        active_q  <= 1'b1;
        dwconv_q  <= cmd_vec_job.op == VOP_DWCONV;
        out_row_q <= '0;
      end else if (tile_done) begin
        active_q <= 1'b0;
      end
      if (row_take) begin
        out_row_q <= out_row_q + RowW'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cmd_vec_job_valid && cmd_vec_job_ready) begin
      cmd_q <= cmd_vec_job;
    end
  end

  // ----------------------------------------------------------------------------
  // Requests
  // ----------------------------------------------------------------------------

  // Each lane reads one word of every row, at most Slots rows ahead of the
  // row being handed on. Rows past m_valid are not read.
  logic [  RD_LANES-1:0][         RowW-1:0] issue_row_q;
  logic [  RD_LANES-1:0][SpadWordAddrW-1:0] issue_addr_q;
  logic [ScaleWords-1:0]                    scale_pend_q;
  logic [  RD_LANES-1:0]                    row_req;
  logic [  RD_LANES-1:0]                    scale_req;

  // Below four read lanes the scale run shares a lane with the MX row words.
  // The scale word takes that lane first and the row word waits, so that the
  // row count and address move only when the row word itself is granted.
  always_comb begin
    scale_req = '0;
    for (int word = 0; word < ScaleWords; word++) begin
      scale_req[ScaleLane+word] = scale_pend_q[word];
    end
    for (int lane = 0; lane < RD_LANES; lane++) begin
      row_req[lane] = active_q && !dwconv_q && !scale_req[lane] && lane < int'(row_words)
                   && issue_row_q[lane] < rows_read && issue_row_q[lane] < out_row_q + RowW'(Slots);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_row_q  <= '0;
      scale_pend_q <= '0;
    end else if (cmd_vec_job_valid && cmd_vec_job_ready) begin
      issue_row_q  <= '0;
      scale_pend_q <= (cmd_vec_job.in_fmt != InFp32 && cmd_vec_job.op != VOP_DWCONV) ? '1 : '0;
    end else begin
      for (int lane = 0; lane < RD_LANES; lane++) begin
        if (row_req[lane] && spad_job_req_ready[lane]) begin
          issue_row_q[lane] <= issue_row_q[lane] + RowW'(1);
        end
      end
      for (int word = 0; word < ScaleWords; word++) begin
        if (scale_req[ScaleLane+word] && spad_job_req_ready[ScaleLane+word]) begin
          scale_pend_q[word] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < RD_LANES; lane++) begin
      if (cmd_vec_job_valid && cmd_vec_job_ready) begin
        issue_addr_q[lane] <= cmd_vec_job.in_addr[SpadAddrW-1:4] + SpadWordAddrW'(lane);
      end else if (row_req[lane] && spad_job_req_ready[lane]) begin
        issue_addr_q[lane] <= issue_addr_q[lane] + SpadWordAddrW'(cmd_q.in_pitch16);
      end
    end
  end

  // MX tiles read their 32-byte scale run first, on the top two read lanes.
  // A DWCONV tile hands every lane to its own reader.
  logic          [RD_LANES-1:0] row_grant;
  logic          [RD_LANES-1:0] dw_req_valid;
  scn_spad_req_t [RD_LANES-1:0] dw_req;

  // The grant is formed outside the request process, so no elaborated mux
  // chain joins the ready to the request it answers
  assign row_grant = (row_req | scale_req) & spad_job_req_ready;

  always_comb begin
    for (int lane = 0; lane < RD_LANES; lane++) begin
      job_spad_req_valid[lane]     = row_req[lane] || scale_req[lane];
      job_spad_req[lane].ctx       = cmd_q.blk.ctx;
      job_spad_req[lane].high_prio = cmd_q.blk.high_prio;
      job_spad_req[lane].write     = 1'b0;
      job_spad_req[lane].wdata     = '0;
      job_spad_req[lane].word_addr = issue_addr_q[lane];
      if (scale_req[lane]) begin
        job_spad_req[lane].word_addr = cmd_q.in_scale_addr[SpadAddrW-1:4]
                                     + SpadWordAddrW'(lane - ScaleLane);
      end
      if (dwconv_q) begin
        job_spad_req_valid[lane] = dw_req_valid[lane];
        job_spad_req[lane]       = dw_req[lane];
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Returns
  // ----------------------------------------------------------------------------

  return_t [  RD_LANES-1:0][SpadRdLatency-1:0]                   return_q;
  logic    [     Slots-1:0][     RD_LANES-1:0]                   word_valid_q;
  logic    [     Slots-1:0][     RD_LANES-1:0][SpadWordBits-1:0] slot_q;
  logic    [ScaleWords-1:0][ SpadWordBits-1:0]                   scale_q;
  logic    [ScaleWords-1:0]                                      scale_valid_q;
  logic    [     SlotW-1:0]                                      out_slot;

  assign out_slot = out_row_q[SlotW-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      return_q      <= '0;
      word_valid_q  <= '0;
      scale_valid_q <= '0;
    end else begin
      for (int lane = 0; lane < RD_LANES; lane++) begin
        return_q[lane][0].valid <= row_grant[lane];
        return_q[lane][0].scale <= scale_req[lane];
        return_q[lane][0].slot  <= issue_row_q[lane][SlotW-1:0];
        for (int stage = 1; stage < SpadRdLatency; stage++) begin
          return_q[lane][stage] <= return_q[lane][stage-1];
        end
      end
      if (cmd_vec_job_valid && cmd_vec_job_ready) begin
        scale_valid_q <= '0;
      end
      if (row_take) begin
        word_valid_q[out_slot] <= '0;
      end
      for (int lane = 0; lane < RD_LANES; lane++) begin
        if (return_q[lane][SpadRdLatency-1].valid && !return_q[lane][SpadRdLatency-1].scale) begin
          word_valid_q[return_q[lane][SpadRdLatency-1].slot][lane] <= 1'b1;
        end
      end
      for (int word = 0; word < ScaleWords; word++) begin
        if (return_q[ScaleLane+word][SpadRdLatency-1].valid
            && return_q[ScaleLane+word][SpadRdLatency-1].scale) begin
          scale_valid_q[word] <= 1'b1;
        end
      end
    end
  end

  // Read data arrives exactly SpadRdLatency cycles after the grant
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < RD_LANES; lane++) begin
      if (return_q[lane][SpadRdLatency-1].valid && !return_q[lane][SpadRdLatency-1].scale) begin
        slot_q[return_q[lane][SpadRdLatency-1].slot][lane] <= spad_job_rdata[lane];
      end
    end
    for (int word = 0; word < ScaleWords; word++) begin
      if (return_q[ScaleLane+word][SpadRdLatency-1].valid
          && return_q[ScaleLane+word][SpadRdLatency-1].scale) begin
        scale_q[word] <= spad_job_rdata[ScaleLane+word];
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Row assembly and MX conversion
  // ----------------------------------------------------------------------------

  logic                                      row_ready;
  logic [       LANES-1:0][             7:0] codes;
  logic [       Fp32W-1:0]                   lane_value;
  logic [SpadWordBits-1:0]                   scale_word;
  logic [             7:0]                   row_scale;
  logic [    RD_LANES-1:0][SpadWordBits-1:0] raw_words;
  logic [             7:0]                   raw_scale;
  logic [       LANES-1:0][       Fp32W-1:0] mx_value;
  logic [       LANES-1:0][       Fp32W-1:0] converted;
  logic [    RD_LANES-1:0][SpadWordBits-1:0] dw_words;
  logic [             7:0]                   dw_scale;
  logic                                      dw_row_valid;
  logic [       LANES-1:0][       Fp32W-1:0] dw_row_data;

  logic [             4:0]                   scale_row;
  logic [             7:0]                   row_scale_q;
  logic                                      scale_ready_q;

  assign row_ready = active_q && (dwconv_q ? dw_row_valid
                               : (mx_in ? scale_valid_q == '1 && scale_ready_q : 1'b1)
                                 && (out_row_q >= rows_read
                                     || (word_valid_q[out_slot]
                                         | ~((RD_LANES)'((1 << row_words) - 1))) == '1));
  assign row_take = row_ready && vec_job_row_ready;

  // The scale byte of the row presented next is registered, because the
  // byte select fed all 32 converters. A tile therefore waits one cycle
  // more for its first MX row once its scale run is in.
  assign scale_row = 5'(row_take ? out_row_q + RowW'(1) : out_row_q);
  assign scale_word = scale_q[scale_row[4]];
  assign row_scale = scale_word[8*scale_row[3:0]+:8];

  always_ff @(posedge clk) begin
    row_scale_q <= row_scale;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scale_ready_q <= 1'b0;
    end else begin
      scale_ready_q <= scale_valid_q == '1;
    end
  end

  // One conversion serves the tile row and the DWCONV pixel
  always_comb begin
    raw_words = dwconv_q ? dw_words : slot_q[out_slot];
    raw_scale = dwconv_q ? dw_scale : row_scale_q;
    for (int lane = 0; lane < LANES; lane++) begin
      if (cmd_q.in_fmt == InMxfp8E4 || cmd_q.in_fmt == InMxfp8E5) begin
        codes[lane] = raw_words[lane/SpadWordB][8*(lane%SpadWordB)+:8];
      end else begin
        codes[lane] = {4'd0, raw_words[0][4*lane+:4]};
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      converted[lane] = mx_in ? mx_value[lane]
                              : raw_words[lane/WordLanes][Fp32W*(lane%WordLanes)+:Fp32W];
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_convert
    scn_vec_mx_convert u_convert (
        .job_conv_fmt  (cmd_q.in_fmt),
        .job_conv_code (codes[lane]),
        .job_conv_scale(raw_scale),
        .conv_job_value(mx_value[lane])
    );
  end

  always_comb begin
    job_vec_row.info                = cmd_q.blk;
    job_vec_row.info.save           = 1'b0;
    job_vec_row.info.int_acc        = 1'b0;
    job_vec_row.info.col_scale_en   = cmd_q.scale_en;
    job_vec_row.info.col_scale_addr = cmd_q.param_a_addr;
    job_vec_row.info.bias_addr      = cmd_q.param_b_addr;
    // LAYERNORM takes gamma and beta in the epilogue as its scale and bias
    if (cmd_q.op == VOP_SOFTMAX || cmd_q.op == VOP_LAYERNORM) begin
      job_vec_row.info.col_scale_en = cmd_q.op == VOP_LAYERNORM;
      job_vec_row.info.bias_en      = cmd_q.op == VOP_LAYERNORM;
      job_vec_row.info.relu         = 1'b0;
      job_vec_row.info.gelu         = 1'b0;
    end
    job_vec_row.row      = out_row_q[4:0];
    job_vec_row.last_row = out_row_q == RowW'(Rows - 1);
    // Columns past a reduced lane count enter as +0.0
    job_vec_row.data     = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      lane_value = dwconv_q ? dw_row_data[lane] : converted[lane];
      // Lanes past COLS and rows past m_valid enter as +0.0
      if (lane >= int'(cmd_q.cols_valid) || out_row_q >= rows_read) begin
        lane_value = '0;
      end
      job_vec_row.data[lane] = lane_value;
    end
  end

  assign job_vec_row_valid = row_ready;
  assign job_vec_op        = cmd_q.op;
  assign job_vec_count     = cmd_q.cols_valid;
  assign job_vec_eps       = cmd_q.eps;

  // ----------------------------------------------------------------------------
  // DWCONV datapath
  // ----------------------------------------------------------------------------

  /* verilator lint_off UNUSEDSIGNAL */
  logic dw_busy;
  /* verilator lint_on UNUSEDSIGNAL */

  scn_vec_dwconv #(
      .LANES   (LANES),
      .RD_LANES(RD_LANES)
  ) u_dwconv (
      .clk               (clk),
      .rst_n             (rst_n),
      .job_dw_start      (dwconv_start),
      .job_dw_cmd        (cmd_vec_job),
      .dw_spad_req_valid (dw_req_valid),
      .dw_spad_req       (dw_req),
      .spad_dw_req_ready (spad_job_req_ready),
      .spad_dw_rdata     (spad_job_rdata),
      .dw_job_pixel_words(dw_words),
      .dw_job_pixel_scale(dw_scale),
      .job_dw_pixel      (converted),
      .job_dw_out_row    (out_row_q),
      .dw_job_row_valid  (dw_row_valid),
      .job_dw_row_take   (row_take && dwconv_q),
      .dw_job_row_data   (dw_row_data),
      .dw_job_busy       (dw_busy)
  );

  // ----------------------------------------------------------------------------
  // Busy
  // ----------------------------------------------------------------------------

  always_comb begin
    job_vec_busy = '0;
    job_vec_busy[cmd_q.blk.ctx] = active_q;
  end

endmodule
