// ============================================================================
// scn_spad.sv
// Banked scratchpad with lane arbitration and partition check
// ============================================================================

module scn_spad
  import scn_pkg::*;
#(
    parameter int unsigned NUM_BANKS    = SpadBanks,
    parameter int unsigned BANK_WORDS   = SpadBankWords,
    parameter int unsigned STG_LANES    = StgRdLanes,
    parameter int unsigned WB_LANES     = WbWrLanes,
    parameter int unsigned VEC_LANES    = VecRdLanes,
    parameter int unsigned DMA_RD_LANES = DmaRdLanes,
    parameter int unsigned DMA_WR_LANES = DmaWrLanes,
    parameter int unsigned AGE_LIMIT    = 8
) (
    input logic clk,
    input logic rst_n,

    // Configuration and context state
    input scn_ctx_cfg_t [NumCtx-1:0]               host_all_ctx_cfg,
    input logic         [NumCtx-1:0][RingIdxW-1:0] cmd_spad_retire_idx,
    input logic         [NumCtx-1:0]               fault_all_stop,

    // Stager read lanes
    input  logic          [STG_LANES-1:0]                   stg_spad_req_valid,
    input  scn_spad_req_t [STG_LANES-1:0]                   stg_spad_req,
    output logic          [STG_LANES-1:0]                   spad_stg_req_ready,
    output logic          [STG_LANES-1:0]                   spad_stg_rdata_valid,
    output logic          [STG_LANES-1:0][SpadWordBits-1:0] spad_stg_rdata,

    // Write-back write lanes
    input  logic          [WB_LANES-1:0] wb_spad_req_valid,
    input  scn_spad_req_t [WB_LANES-1:0] wb_spad_req,
    output logic          [WB_LANES-1:0] spad_wb_req_ready,

    // Vector read lanes
    input  logic          [VEC_LANES-1:0]                   vec_spad_req_valid,
    input  scn_spad_req_t [VEC_LANES-1:0]                   vec_spad_req,
    output logic          [VEC_LANES-1:0]                   spad_vec_req_ready,
    output logic          [VEC_LANES-1:0]                   spad_vec_rdata_valid,
    output logic          [VEC_LANES-1:0][SpadWordBits-1:0] spad_vec_rdata,

    // DMA read lanes
    input  logic          [DMA_RD_LANES-1:0]                   dma_spad_rd_req_valid,
    input  scn_spad_req_t [DMA_RD_LANES-1:0]                   dma_spad_rd_req,
    output logic          [DMA_RD_LANES-1:0]                   spad_dma_rd_req_ready,
    output logic          [DMA_RD_LANES-1:0]                   spad_dma_rd_rdata_valid,
    output logic          [DMA_RD_LANES-1:0][SpadWordBits-1:0] spad_dma_rd_rdata,

    // DMA write lanes
    input  logic          [DMA_WR_LANES-1:0] dma_spad_wr_req_valid,
    input  scn_spad_req_t [DMA_WR_LANES-1:0] dma_spad_wr_req,
    output logic          [DMA_WR_LANES-1:0] spad_dma_wr_req_ready,

    // Faults and scrub
    output logic                         spad_fault_valid,
    output scn_fault_t                   spad_fault,
    output logic       [     NumCtx-1:0] spad_fault_busy,
    input  logic                         fault_spad_scrub_valid,
    input  logic       [       CtxW-1:0] fault_spad_scrub_ctx,
    input  logic       [NumGranules-1:0] fault_spad_scrub_mask,
    output logic                         spad_fault_scrub_done
);

  // ----------------------------------------------------------------------------
  // Lane map
  // ----------------------------------------------------------------------------

  // Lanes are numbered in arbitration order within a priority class
  localparam int unsigned WbBase = STG_LANES;
  localparam int unsigned VecBase = WbBase + WB_LANES;
  localparam int unsigned DmaRdBase = VecBase + VEC_LANES;
  localparam int unsigned DmaWrBase = DmaRdBase + DMA_RD_LANES;
  localparam int unsigned NumLanes = DmaWrBase + DMA_WR_LANES;
  localparam int unsigned NumRdLanes = STG_LANES + VEC_LANES + DMA_RD_LANES;

  localparam int unsigned BankW = $clog2(NUM_BANKS);
  localparam int unsigned RowW = $clog2(BANK_WORDS);
  localparam int unsigned WordW = BankW + RowW;
  localparam int unsigned StageCount = SpadRdLatency - 1;

  if (2 * BankW > WordW - GranuleW) begin : g_hash_check
    $error("scn_spad: bank hash bits overlap the granule bits");
  end

  if (WordW > SpadWordAddrW) begin : g_size_check
    $error("scn_spad: banks hold more words than the address reaches");
  end

  if (SpadRdLatency != 4) begin : g_latency_check
    $error("scn_spad: the bank pipeline is built for a read latency of 4");
  end

  function automatic int unsigned read_lane_index(input int unsigned read_lane);
    if (read_lane < STG_LANES) begin
      return read_lane;
    end else if (read_lane < STG_LANES + VEC_LANES) begin
      return VecBase + read_lane - STG_LANES;
    end
    return DmaRdBase + read_lane - STG_LANES - VEC_LANES;
  endfunction

  function automatic logic lane_is_write(input int unsigned lane);
    return (lane >= WbBase && lane < VecBase) || (lane >= DmaWrBase);
  endfunction

  logic          [NumLanes-1:0] lane_valid_s0;
  scn_spad_req_t [NumLanes-1:0] lane_req_s0;
  logic          [NumLanes-1:0] lane_ready_s0;

  assign lane_valid_s0 = {
    dma_spad_wr_req_valid,
    dma_spad_rd_req_valid,
    vec_spad_req_valid,
    wb_spad_req_valid,
    stg_spad_req_valid
  };
  assign lane_req_s0 = {dma_spad_wr_req, dma_spad_rd_req, vec_spad_req, wb_spad_req, stg_spad_req};

  assign spad_stg_req_ready = lane_ready_s0[0+:STG_LANES];
  assign spad_wb_req_ready = lane_ready_s0[WbBase+:WB_LANES];
  assign spad_vec_req_ready = lane_ready_s0[VecBase+:VEC_LANES];
  assign spad_dma_rd_req_ready = lane_ready_s0[DmaRdBase+:DMA_RD_LANES];
  assign spad_dma_wr_req_ready = lane_ready_s0[DmaWrBase+:DMA_WR_LANES];

  // ----------------------------------------------------------------------------
  // Run enable
  // ----------------------------------------------------------------------------

  // No lane is granted in the first cycle after reset, so nothing is taken
  // while the requesters may still be coming out of reset.
  logic run_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // ----------------------------------------------------------------------------
  // Address decode and granule check
  // ----------------------------------------------------------------------------

  logic [NumLanes-1:0][        WordW-1:0] lane_word_s0;
  logic [NumLanes-1:0][        BankW-1:0] lane_bank_s0;
  logic [NumLanes-1:0][         RowW-1:0] lane_row_s0;
  logic [NumLanes-1:0][     GranuleW-1:0] lane_granule_s0;
  logic [NumLanes-1:0][         CtxW-1:0] lane_ctx_s0;
  logic [NumLanes-1:0][SpadWordAddrW-1:0] lane_word_addr_s0;
  logic [NumLanes-1:0]                    lane_pass_s0;
  logic [NumLanes-1:0]                    lane_fail_s0;
  logic [NumLanes-1:0]                    lane_stop_s0;
  logic [NumLanes-1:0]                    lane_perform_s0;
  logic [NumLanes-1:0]                    lane_high_s0;
  logic [NumLanes-1:0]                    lane_write_s0;
  logic [NumLanes-1:0][ SpadWordBits-1:0] lane_wdata_s0;

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_decode
    logic [NumGranules-1:0] granule_mask;

    assign lane_word_addr_s0[lane] = lane_req_s0[lane].word_addr;
    assign lane_word_s0[lane] = lane_req_s0[lane].word_addr[WordW-1:0];
    assign lane_bank_s0[lane] = lane_word_s0[lane][BankW-1:0] ^ lane_word_s0[lane][2*BankW-1:BankW];
    assign lane_row_s0[lane] = lane_word_s0[lane][WordW-1:BankW];
    assign lane_granule_s0[lane] = lane_word_s0[lane][WordW-1-:GranuleW];
    assign lane_ctx_s0[lane] = lane_req_s0[lane].ctx;
    assign granule_mask = host_all_ctx_cfg[lane_ctx_s0[lane]].granule_mask;
    assign lane_pass_s0[lane] = granule_mask[lane_granule_s0[lane]];
    assign lane_fail_s0[lane] = lane_ready_s0[lane] & ~lane_pass_s0[lane];
    assign lane_high_s0[lane] = lane_req_s0[lane].high_prio;
    assign lane_write_s0[lane] = lane_is_write(lane);
    assign lane_stop_s0[lane] = fault_all_stop[lane_ctx_s0[lane]];

    // A write of a stopped context takes its grant without a RAM access.
    // Requesters hold a request until its grant even after its context is
    // reset, so the writes they drain are dropped here.
    assign lane_perform_s0[lane] = lane_pass_s0[lane] & ~(lane_write_s0[lane] & lane_stop_s0[lane]);

    // Only write lanes feed the bank data mux
    assign lane_wdata_s0[lane] = lane_is_write(lane) ? lane_req_s0[lane].wdata : '0;
  end

  // ----------------------------------------------------------------------------
  // Arbitration
  // ----------------------------------------------------------------------------

  // Every request, passing or failing, is arbitrated for its bank, so the
  // granule check stays off the path from the request to its ready. A
  // failing request takes its grant without a RAM access.
  logic [NUM_BANKS-1:0][NumLanes:0] bank_grant_s0;
  logic [NUM_BANKS-1:0]             bank_scrub_busy;
  logic [NUM_BANKS-1:0]             bank_scrub_aged;

  scn_spad_arb #(
      .NUM_LANES(NumLanes),
      .NUM_BANKS(NUM_BANKS),
      .AGE_LIMIT(AGE_LIMIT)
  ) u_arb (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .run_arb_enable        (run_q),
      .lane_arb_valid_s0     (lane_valid_s0),
      .lane_arb_high_s0      (lane_high_s0),
      .lane_arb_bank_s0      (lane_bank_s0),
      .bank_arb_scrub_pending(bank_scrub_busy),
      .bank_arb_scrub_aged   (bank_scrub_aged),
      .arb_lane_ready_s0     (lane_ready_s0),
      .arb_bank_grant_s0     (bank_grant_s0)
  );

  // ----------------------------------------------------------------------------
  // Banks
  // ----------------------------------------------------------------------------

  logic [  NUM_BANKS-1:0][SpadWordBits-1:0] bank_rdata_s3;
  logic                                     scrub_bank_start;
  logic [NumGranules-1:0]                   scrub_bank_mask;
  logic [   GranuleW-1:0]                   scrub_bank_granule;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    scn_spad_bank #(
        .NUM_LANES (NumLanes),
        .BANK_WORDS(BANK_WORDS),
        .AGE_LIMIT (AGE_LIMIT)
    ) u_bank (
        .clk                (clk),
        .rst_n              (rst_n),
        .arb_bank_grant_s0  (bank_grant_s0[bank]),
        .lane_bank_pass_s0  (lane_perform_s0),
        .lane_bank_write_s0 (lane_write_s0),
        .lane_bank_row_s0   (lane_row_s0),
        .lane_bank_wdata_s0 (lane_wdata_s0),
        .scrub_bank_start   (scrub_bank_start),
        .scrub_bank_mask    (scrub_bank_mask),
        .scrub_bank_granule (scrub_bank_granule),
        .bank_scrub_busy    (bank_scrub_busy[bank]),
        .bank_arb_scrub_aged(bank_scrub_aged[bank]),
        .bank_lane_rdata_s3 (bank_rdata_s3[bank])
    );
  end

  // ----------------------------------------------------------------------------
  // Read return
  // ----------------------------------------------------------------------------

  logic [NumRdLanes-1:0]                   rd_valid_s4_q;
  logic [NumRdLanes-1:0][SpadWordBits-1:0] rd_data_s4_q;

  for (genvar read_lane = 0; read_lane < NumRdLanes; read_lane++) begin : g_read
    localparam int unsigned Lane = read_lane_index(read_lane);

    logic [StageCount:1]            valid_q;
    logic [StageCount:1]            zero_q;
    logic [StageCount:1][BankW-1:0] bank_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q <= '0;
      end else begin
        valid_q <= {valid_q[StageCount-1:1], lane_ready_s0[Lane]};
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        zero_q[1] <= 1'b0;
        bank_q[1] <= '0;
      end else if (lane_ready_s0[Lane]) begin
        zero_q[1] <= lane_fail_s0[Lane];
        bank_q[1] <= lane_bank_s0[Lane];
      end
    end

    for (genvar stage = 2; stage <= StageCount; stage++) begin : g_stage
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          zero_q[stage] <= 1'b0;
          bank_q[stage] <= '0;
        end else if (valid_q[stage-1]) begin
          zero_q[stage] <= zero_q[stage-1];
          bank_q[stage] <= bank_q[stage-1];
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rd_valid_s4_q[read_lane] <= 1'b0;
      end else begin
        rd_valid_s4_q[read_lane] <= valid_q[StageCount];
      end
    end

    always_ff @(posedge clk) begin
      if (valid_q[StageCount]) begin
        rd_data_s4_q[read_lane] <= zero_q[StageCount] ? '0 : bank_rdata_s3[bank_q[StageCount]];
      end
    end
  end

  assign spad_stg_rdata_valid = rd_valid_s4_q[0+:STG_LANES];
  assign spad_stg_rdata = rd_data_s4_q[0+:STG_LANES];
  assign spad_vec_rdata_valid = rd_valid_s4_q[STG_LANES+:VEC_LANES];
  assign spad_vec_rdata = rd_data_s4_q[STG_LANES+:VEC_LANES];
  assign spad_dma_rd_rdata_valid = rd_valid_s4_q[STG_LANES+VEC_LANES+:DMA_RD_LANES];
  assign spad_dma_rd_rdata = rd_data_s4_q[STG_LANES+VEC_LANES+:DMA_RD_LANES];

  // ----------------------------------------------------------------------------
  // Scrub
  // ----------------------------------------------------------------------------

  logic [NumCtx-1:0] scrub_busy_ctx;

  scn_spad_scrub #(
      .NUM_BANKS(NUM_BANKS)
  ) u_scrub (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .fault_spad_scrub_valid(fault_spad_scrub_valid),
      .fault_spad_scrub_ctx  (fault_spad_scrub_ctx),
      .fault_spad_scrub_mask (fault_spad_scrub_mask),
      .spad_fault_scrub_done (spad_fault_scrub_done),
      .scrub_bank_start      (scrub_bank_start),
      .scrub_bank_mask       (scrub_bank_mask),
      .scrub_bank_granule    (scrub_bank_granule),
      .bank_scrub_busy       (bank_scrub_busy),
      .scrub_busy_ctx        (scrub_busy_ctx)
  );

  // ----------------------------------------------------------------------------
  // Partition faults
  // ----------------------------------------------------------------------------

  logic [NumCtx-1:0] fault_busy_pending;

  scn_spad_fault #(
      .NUM_LANES(NumLanes)
  ) u_fault (
      .clk                (clk),
      .rst_n              (rst_n),
      .lane_fault_fail_s0 (lane_fail_s0),
      .lane_fault_ctx_s0  (lane_ctx_s0),
      .lane_fault_word_s0 (lane_word_addr_s0),
      .cmd_spad_retire_idx(cmd_spad_retire_idx),
      .fault_busy_pending (fault_busy_pending),
      .spad_fault_valid   (spad_fault_valid),
      .spad_fault         (spad_fault)
  );

  // ----------------------------------------------------------------------------
  // Context busy
  // ----------------------------------------------------------------------------

  // A context is busy from its first request until its last read data has
  // left and its fault has been reported
  logic [  NumCtx-1:0]             ctx_request_s0;
  logic [  NumCtx-1:0]             ctx_grant_s0;
  logic [StageCount:1][NumCtx-1:0] ctx_inflight_q;
  logic [  NumCtx-1:0]             ctx_inflight_any;
  logic [  NumCtx-1:0]             ctx_report;
  logic [  NumCtx-1:0]             busy_q;

  always_comb begin
    ctx_request_s0 = '0;
    ctx_grant_s0   = '0;
    for (int lane = 0; lane < int'(NumLanes); lane++) begin
      if (run_q && lane_valid_s0[lane]) begin
        ctx_request_s0[lane_ctx_s0[lane]] = 1'b1;
      end
      if (lane_ready_s0[lane]) begin
        ctx_grant_s0[lane_ctx_s0[lane]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_inflight_q <= '0;
    end else begin
      ctx_inflight_q <= {ctx_inflight_q[StageCount-1:1], ctx_grant_s0};
    end
  end

  always_comb begin
    ctx_inflight_any = '0;
    for (int stage = 1; stage <= int'(StageCount); stage++) begin
      ctx_inflight_any = ctx_inflight_any | ctx_inflight_q[stage];
    end
    ctx_report = '0;
    ctx_report[spad_fault.ctx] = spad_fault_valid;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= '0;
    end else begin
      busy_q <= ctx_request_s0 | ctx_inflight_any | fault_busy_pending | ctx_report |
          scrub_busy_ctx;
    end
  end

  assign spad_fault_busy = busy_q;

endmodule
