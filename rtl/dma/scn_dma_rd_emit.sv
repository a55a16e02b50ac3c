// ============================================================================
// scn_dma_rd_emit.sv
// Load word emission into the scratchpad write lanes
// ============================================================================

module scn_dma_rd_emit
  import scn_pkg::*;
  import scn_dma_pkg::*;
#(
    parameter  int unsigned NUM_CTX  = NumCtx,
    localparam int unsigned NUM_JOBS = NUM_CTX * JobsPerCtx,
    localparam int unsigned WinWords = 5
) (
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  logic                                                beat_fire,
    input  logic          [     WinWords-1:0]                   word_write,
    input  logic          [     WinWords-1:0][SpadWordBits-1:0] word_data,
    input  logic          [SpadWordAddrW-1:0]                   beat_word_addr,
    input  logic          [         CtxW-1:0]                   beat_ctx,
    input  logic                                                beat_high_prio,
    input  logic          [      DmaJobW-1:0]                   beat_job,
    output logic                                                emit_free,
    output logic                                                emit_valid,
    output logic          [   DmaWrLanes-1:0]                   dma_spad_wr_req_valid,
    output scn_spad_req_t [   DmaWrLanes-1:0]                   dma_spad_wr_req,
    input  logic          [   DmaWrLanes-1:0]                   spad_dma_wr_req_ready,
    output logic          [     NUM_JOBS-1:0]                   job_words_busy
);

  localparam int unsigned LaneW = 2;

  typedef struct packed {
    scn_spad_req_t      req;
    logic [DmaJobW-1:0] job;
  } lane_word_t;

  // --------------------------------------------------------------------------
  // Word emission stage
  // --------------------------------------------------------------------------
  // A beat can touch five words. Words 0 to 3 go out together on distinct
  // lanes, and word 4 takes a second cycle because it shares word 0's lane.
  logic                           emit_valid_q;
  logic                           emit_phase_q;
  logic       [     WinWords-1:0] emit_write_q;
  logic       [ SpadWordBits-1:0] emit_data_q      [  WinWords];
  logic       [SpadWordAddrW-1:0] emit_base_q;
  logic       [         CtxW-1:0] emit_ctx_q;
  logic                           emit_high_prio_q;
  logic       [      DmaJobW-1:0] emit_job_q;
  logic       [   DmaWrLanes-1:0] lane_push;
  logic       [   DmaWrLanes-1:0] lane_in_ready;
  lane_word_t                     lane_in          [DmaWrLanes];
  logic                           emit_done;

  logic       [   DmaWrLanes-1:0] lane_want;
  logic                           lane_all_ready;

  always_comb begin
    lane_want = '0;
    for (int l = 0; l < int'(DmaWrLanes); l++) begin
      logic [LaneW-1:0] k;
      k = LaneW'(l) - emit_base_q[LaneW-1:0];
      lane_in[l].job = emit_job_q;
      lane_in[l].req = '{
          ctx: emit_ctx_q,
          high_prio: emit_high_prio_q,
          write: 1'b1,
          word_addr: emit_base_q + SpadWordAddrW'(k),
          wdata: emit_data_q[3'(k)]
      };
      if (emit_phase_q) begin
        if (LaneW'(l) == emit_base_q[LaneW-1:0]) begin
          lane_in[l].req.word_addr = emit_base_q + SpadWordAddrW'(4);
          lane_in[l].req.wdata     = emit_data_q[4];
          lane_want[l]             = emit_valid_q & emit_write_q[4];
        end
      end else begin
        lane_want[l] = emit_valid_q & emit_write_q[3'(k)];
      end
    end
  end

  // Words of one phase enter their lanes together, so none is pushed twice
  assign lane_all_ready = ((lane_want & ~lane_in_ready) == '0);
  assign lane_push      = lane_all_ready ? lane_want : '0;
  assign emit_done      = emit_valid_q & lane_all_ready & (emit_phase_q | ~emit_write_q[4]);
  assign emit_free      = ~emit_valid_q | emit_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      emit_valid_q <= 1'b0;
      emit_phase_q <= 1'b0;
    end else begin
      if (beat_fire) begin
        emit_valid_q <= (word_write != '0);
        emit_phase_q <= 1'b0;
      end else if (emit_done) begin
        emit_valid_q <= 1'b0;
        emit_phase_q <= 1'b0;
      end else if (emit_valid_q & lane_all_ready) begin
        emit_phase_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_fire) begin
      emit_write_q     <= word_write;
      emit_base_q      <= beat_word_addr;
      emit_ctx_q       <= beat_ctx;
      emit_high_prio_q <= beat_high_prio;
      emit_job_q       <= beat_job;
      for (int k = 0; k < int'(WinWords); k++) begin
        emit_data_q[k] <= word_data[k];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Write lanes
  // --------------------------------------------------------------------------
  lane_word_t [DmaWrLanes-1:0] lane_out;
  logic       [DmaWrLanes-1:0] lane_out_valid;
  logic       [DmaWrLanes-1:0] lane_grant;

  for (genvar l = 0; l < DmaWrLanes; l++) begin : g_lane
    /* verilator lint_off UNUSEDSIGNAL */
    logic [2:0] lane_count;
    /* verilator lint_on UNUSEDSIGNAL */
    /* verilator lint_off UNUSEDSIGNAL */
    logic       lane_almost_full;
    /* verilator lint_on UNUSEDSIGNAL */

    scn_fifo #(
        .WIDTH($bits(lane_word_t)),
        .DEPTH(4)
    ) u_lane_fifo (
        .clk        (clk),
        .rst_n      (rst_n),
        .in_valid   (lane_push[l]),
        .in_ready   (lane_in_ready[l]),
        .in_data    (lane_in[l]),
        .out_valid  (lane_out_valid[l]),
        .out_ready  (spad_dma_wr_req_ready[l]),
        .out_data   (lane_out[l]),
        .count      (lane_count),
        .almost_full(lane_almost_full)
    );

    assign dma_spad_wr_req_valid[l] = lane_out_valid[l];
    assign dma_spad_wr_req[l]       = lane_out[l].req;
    assign lane_grant[l]            = lane_out_valid[l] & spad_dma_wr_req_ready[l];
  end

  // --------------------------------------------------------------------------
  // Words in flight per job
  // --------------------------------------------------------------------------
  logic [WordCountW-1:0] job_words_q[NUM_JOBS];
  logic [           2:0] beat_words;

  always_comb begin
    beat_words = '0;
    for (int k = 0; k < int'(WinWords); k++) begin
      beat_words = beat_words + 3'(word_write[k]);
    end
  end

  logic [WordCountW-1:0] job_words_granted[NUM_JOBS];
  logic [WordCountW-1:0] job_words_added  [NUM_JOBS];

  always_comb begin
    for (int j = 0; j < int'(NUM_JOBS); j++) begin
      job_words_granted[j] = '0;
      for (int l = 0; l < int'(DmaWrLanes); l++) begin
        if (lane_grant[l] & (lane_out[l].job == DmaJobW'(j))) begin
          job_words_granted[j] = job_words_granted[j] + WordCountW'(1);
        end
      end
      job_words_added[j] = (beat_fire & (beat_job == DmaJobW'(j))) ? WordCountW'(beat_words) : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int j = 0; j < int'(NUM_JOBS); j++) begin
        job_words_q[j] <= '0;
      end
    end else begin
      for (int j = 0; j < int'(NUM_JOBS); j++) begin
        if ((job_words_granted[j] != '0) | (job_words_added[j] != '0)) begin
          job_words_q[j] <= job_words_q[j] + job_words_added[j] - job_words_granted[j];
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  always_comb begin
    for (int j = 0; j < int'(NUM_JOBS); j++) begin
      job_words_busy[j] = (job_words_q[j] != '0);
    end
  end

  assign emit_valid = emit_valid_q;

endmodule
