// ============================================================================
// scn_quant_wb.sv
// Output word packing and scratchpad write issue
// ============================================================================

module scn_quant_wb
  import scn_pkg::*;
#(
    parameter int unsigned LANES    = VecLanes,
    parameter int unsigned WR_LANES = WbWrLanes
) (
    input logic clk,
    input logic rst_n,

    // Quantized row, stage 27
    input  logic                                         quant_wb_valid_s27,
    output logic                                         wb_quant_advance_ahead,
    input  scn_blk_info_t                                quant_wb_info_s27,
    input  logic          [              4:0]            quant_wb_row_s27,
    input  logic                                         quant_wb_last_row_s27,
    input  logic          [SpadWordAddrW-1:0]            quant_wb_row_word_s27,
    input  logic          [        LANES-1:0][Fp32W-1:0] quant_wb_fp32_s27,
    input  logic          [        LANES-1:0][      7:0] quant_wb_code_s27,
    input  logic          [              7:0]            quant_wb_scale_s27,
    input  logic          [              7:0]            quant_wb_scale_high_s27,
    input  logic          [SpadWordAddrW-1:0]            quant_wb_scale_word_s27,
    input  logic                                         quant_wb_special_s27,
    input  logic          [ SpadWordBits-1:0]            quant_wb_values_s27,

    // Scratchpad write lanes
    output logic          [WR_LANES-1:0] wb_spad_req_valid,
    output scn_spad_req_t [WR_LANES-1:0] wb_spad_req,
    input  logic          [WR_LANES-1:0] spad_wb_req_ready,

    // Completion
    output logic                     quant_cmd_blk_done_valid,
    output scn_blk_info_t            quant_cmd_blk_done,
    output logic                     quant_stg_save_ack_valid,
    output logic          [CtxW-1:0] quant_stg_save_ack_ctx,

    input  logic [NumCtx-1:0][EpochW-1:0] fault_all_epoch,
    output logic [NumCtx-1:0]             wb_quant_busy
);

  localparam int unsigned RowWords = LANES * Fp32W / SpadWordBits;
  localparam int unsigned ScaleWords = LANES / SpadWordB;
  localparam int unsigned ByteLanes = SpadWordB;
  localparam int unsigned NibbleLanes = 2 * SpadWordB;
  localparam int unsigned ScaleLane = 2;
  localparam int unsigned ScaleHighLane = ScaleLane + ScaleWords;
  localparam int unsigned ValuesLane = WR_LANES - 1;
  localparam logic [SpadWordAddrW-1:0] ValuesOffset = SpadWordAddrW'(12'h600 >> 4);

  if (RowWords != WR_LANES) begin : g_lane_check
    $error("scn_quant_wb: one FP32 row must fill the write lanes");
  end

  typedef struct packed {
    scn_spad_req_t [WR_LANES-1:0] req;
    logic                         block_end;
    scn_blk_info_t                info;
  } wb_group_t;

  // ----------------------------------------------------------------------------
  // Scale collection
  // ----------------------------------------------------------------------------

  logic [LANES-1:0][7:0] scale_q;
  logic [LANES-1:0][7:0] scale_high_q;
  logic [LANES-1:0][7:0] scale_run;
  logic [LANES-1:0][7:0] scale_high_run;
  logic                  save_row;
  logic                  mx_out;
  logic                  nv_out;
  logic                  scaled_out;
  logic                  byte_out;
  logic                  nibble_out;
  logic                  ready_s27;
  logic                  take_s27;
  logic [      7:0]      row_scale;
  logic [      7:0]      row_scale_high;

  // A save row is raw accumulator bits whatever its format field holds
  assign save_row = quant_wb_info_s27.save;
  assign mx_out = !save_row && (quant_wb_info_s27.out_fmt == OUT_MXFP8_E4
                             || quant_wb_info_s27.out_fmt == OUT_MXFP8_E5
                             || quant_wb_info_s27.out_fmt == OUT_MXFP4);
  assign byte_out = !save_row && (quant_wb_info_s27.out_fmt == OUT_INT8
                               || quant_wb_info_s27.out_fmt == OUT_MXFP8_E4
                               || quant_wb_info_s27.out_fmt == OUT_MXFP8_E5);
  assign nv_out = !save_row && quant_wb_info_s27.out_fmt == OUT_NVFP4;
  assign scaled_out = mx_out || nv_out;
  assign nibble_out = (!save_row && quant_wb_info_s27.out_fmt == OUT_MXFP4) || nv_out;
  assign take_s27 = quant_wb_valid_s27 && ready_s27;
  assign row_scale = ({1'b0, quant_wb_row_s27} < quant_wb_info_s27.m_valid) ? quant_wb_scale_s27
                                                                           : 8'd0;
  assign row_scale_high = ({1'b0, quant_wb_row_s27} < quant_wb_info_s27.m_valid)
                        ? quant_wb_scale_high_s27 : 8'd0;

  // Every block sends all of its rows, so each byte is rewritten before the
  // last row reads it and the collector needs no reset.
  always_ff @(posedge clk) begin
    if (take_s27 && scaled_out) begin
      scale_q[quant_wb_row_s27] <= row_scale;
    end
    if (take_s27 && nv_out) begin
      scale_high_q[quant_wb_row_s27] <= row_scale_high;
    end
  end

  always_comb begin
    scale_run = scale_q;
    scale_run[quant_wb_row_s27] = row_scale;
    scale_high_run = scale_high_q;
    scale_high_run[quant_wb_row_s27] = row_scale_high;
  end

  // ----------------------------------------------------------------------------
  // Word packing
  // ----------------------------------------------------------------------------

  logic [WR_LANES-1:0][SpadWordBits-1:0] word_data;
  logic [   LANES-1:0][             7:0] codes;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      codes[lane] = (mx_out && quant_wb_special_s27) ? 8'd0 : quant_wb_code_s27[lane];
    end
    word_data = quant_wb_fp32_s27;
    if (byte_out) begin
      word_data = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        word_data[lane/ByteLanes][8*(lane%ByteLanes)+:8] = codes[lane];
      end
    end else if (nibble_out) begin
      word_data = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        word_data[lane/NibbleLanes][4*(lane%NibbleLanes)+:4] = codes[lane][3:0];
      end
    end
    if (scaled_out) begin
      for (int word = 0; word < ScaleWords; word++) begin
        word_data[ScaleLane+word] = scale_run[word*SpadWordB+:SpadWordB];
      end
    end
    if (nv_out) begin
      for (int word = 0; word < ScaleWords; word++) begin
        word_data[ScaleHighLane+word] = scale_high_run[word*SpadWordB+:SpadWordB];
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Group of words for one row
  // ----------------------------------------------------------------------------

  logic                     stale_s27;
  logic                     row_written;
  wb_group_t                group_s27;
  logic      [WR_LANES-1:0] group_pend_s27;

  assign stale_s27   = quant_wb_info_s27.epoch != fault_all_epoch[quant_wb_info_s27.ctx];
  assign row_written = save_row || ({1'b0, quant_wb_row_s27} < quant_wb_info_s27.m_valid);

  always_comb begin
    group_s27 = '0;
    group_pend_s27 = '0;
    group_s27.info = quant_wb_info_s27;
    group_s27.block_end = quant_wb_last_row_s27 && !stale_s27;
    for (int lane = 0; lane < WR_LANES; lane++) begin
      group_s27.req[lane].ctx       = quant_wb_info_s27.ctx;
      group_s27.req[lane].high_prio = quant_wb_info_s27.high_prio;
      group_s27.req[lane].write     = 1'b1;
      group_s27.req[lane].word_addr = quant_wb_row_word_s27 + SpadWordAddrW'(lane);
      group_s27.req[lane].wdata     = word_data[lane];
    end
    if (row_written) begin
      if (save_row || quant_wb_info_s27.out_fmt == OUT_FP32) begin
        group_pend_s27 = '1;
      end else if (byte_out) begin
        group_pend_s27[1:0] = 2'b11;
      end else begin
        group_pend_s27[0] = 1'b1;
      end
    end
    if (scaled_out && quant_wb_last_row_s27) begin
      group_pend_s27[ScaleLane+:ScaleWords] = '1;
      for (int word = 0; word < ScaleWords; word++) begin
        group_s27.req[ScaleLane+word].word_addr = quant_wb_info_s27.out_scale_addr[SpadAddrW-1:4]
                                               + SpadWordAddrW'(word);
      end
    end
    // An attention S row also writes its running maximum, sum and rescale
    // factor into the scratch area, on a lane that its E4M3 row leaves free
    if (!save_row && quant_wb_info_s27.attn.op == EPI_ATTN_S && row_written) begin
      group_pend_s27[ValuesLane] = 1'b1;
      group_s27.req[ValuesLane].word_addr = quant_wb_info_s27.attn.scratch_addr[SpadAddrW-1:4]
                                          + ValuesOffset + SpadWordAddrW'(quant_wb_row_s27);
      group_s27.req[ValuesLane].wdata = quant_wb_values_s27;
    end
    if (nv_out && quant_wb_last_row_s27) begin
      group_pend_s27[ScaleHighLane+:ScaleWords] = '1;
      for (int word = 0; word < ScaleWords; word++) begin
        group_s27.req[ScaleHighLane+word].word_addr = quant_wb_scale_word_s27
                                                   + SpadWordAddrW'(word);
      end
    end
    if (stale_s27) begin
      group_pend_s27 = '0;
    end
  end

  // ----------------------------------------------------------------------------
  // Issue stage with one skid entry
  // ----------------------------------------------------------------------------

  logic                     run_q;
  logic                     active_valid_q;
  logic      [WR_LANES-1:0] active_pend_q;
  wb_group_t                active_q;
  logic                     skid_valid_q;
  logic                     skid_valid_next;
  wb_group_t                skid_q;
  logic      [WR_LANES-1:0] skid_pend_q;
  logic      [WR_LANES-1:0] active_pend_next;
  logic                     active_stale;
  logic                     skid_stale;
  logic                     active_retire;
  logic                     active_load;
  logic                     skid_load;
  wb_group_t                active_next;

  assign active_stale = active_q.info.epoch != fault_all_epoch[active_q.info.ctx];
  assign skid_stale = skid_q.info.epoch != fault_all_epoch[skid_q.info.ctx];

  // A row that turns stale while it waits keeps its requests until they are
  // granted, because a lane request is never withdrawn. The scratchpad
  // drops the writes of the stopped context.
  assign active_retire = active_valid_q && ((active_pend_q & ~spad_wb_req_ready) == '0);

  // Rows enter only while the skid entry is empty. The stages of the
  // quantizer advance on registered copies of that condition, which each
  // layout part loads from wb_quant_advance_ahead, so a stall travels one
  // hop to a flop and never reaches the stage enables within its cycle.
  assign ready_s27 = run_q && !skid_valid_q;
  assign active_load = !active_valid_q || active_retire;
  assign skid_load = take_s27 && !active_load;
  assign skid_valid_next = !active_load && (skid_valid_q || skid_load);
  assign wb_quant_advance_ahead = !skid_valid_next;

  always_comb begin
    active_next = skid_q;
    active_pend_next = skid_stale ? '0 : skid_pend_q;
    active_next.block_end = skid_q.block_end && !skid_stale;
    if (!skid_valid_q) begin
      active_next = group_s27;
      active_pend_next = group_pend_s27;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q          <= 1'b0;
      active_valid_q <= 1'b0;
      active_pend_q  <= '0;
      skid_valid_q   <= 1'b0;
    end else begin
      run_q <= 1'b1;
      if (active_load) begin
        active_valid_q <= skid_valid_q || take_s27;
        active_pend_q  <= (skid_valid_q || take_s27) ? active_pend_next : '0;
      end else begin
        active_pend_q <= active_pend_q & ~spad_wb_req_ready;
      end
      skid_valid_q <= skid_valid_next;
    end
  end

  always_ff @(posedge clk) begin
    if (active_load && (skid_valid_q || take_s27)) begin
      active_q.req       <= active_next.req;
      active_q.block_end <= active_next.block_end;
      active_q.info      <= active_next.info;
    end
    if (skid_load) begin
      skid_q      <= group_s27;
      skid_pend_q <= group_pend_s27;
    end
  end

  assign wb_spad_req_valid = active_pend_q;
  assign wb_spad_req       = active_q.req;

  // ----------------------------------------------------------------------------
  // Completion pulses
  // ----------------------------------------------------------------------------

  logic finish;

  assign finish = active_retire && active_q.block_end && !active_stale;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quant_cmd_blk_done_valid <= 1'b0;
      quant_stg_save_ack_valid <= 1'b0;
    end else begin
      quant_cmd_blk_done_valid <= finish && !active_q.info.save;
      quant_stg_save_ack_valid <= finish && active_q.info.save;
    end
  end

  always_ff @(posedge clk) begin
    if (finish) begin
      quant_cmd_blk_done     <= active_q.info;
      quant_stg_save_ack_ctx <= active_q.info.ctx;
    end
  end

  // ----------------------------------------------------------------------------
  // Busy
  // ----------------------------------------------------------------------------

  always_comb begin
    wb_quant_busy = '0;
    if (active_valid_q) begin
      wb_quant_busy[active_q.info.ctx] = 1'b1;
    end
    if (skid_valid_q) begin
      wb_quant_busy[skid_q.info.ctx] = 1'b1;
    end
  end

endmodule
