// ============================================================================
// scn_spad_formal_prop.sv
// Partition check properties for the scratchpad proof
// ============================================================================

module scn_spad_formal_prop
  import scn_pkg::*;
#(
    parameter int unsigned NUM_BANKS    = SpadBanks,
    parameter int unsigned BANK_WORDS   = SpadBankWords,
    parameter int unsigned STG_LANES    = StgRdLanes,
    parameter int unsigned WB_LANES     = WbWrLanes,
    parameter int unsigned VEC_LANES    = VecRdLanes,
    parameter int unsigned DMA_RD_LANES = DmaRdLanes,
    parameter int unsigned DMA_WR_LANES = DmaWrLanes
) (
    input logic clk,
    input logic rst_n,
    input scn_ctx_cfg_t [NumCtx-1:0] host_all_ctx_cfg,
    input logic [NumCtx-1:0] fault_all_stop,
    input logic [STG_LANES+WB_LANES+VEC_LANES+DMA_RD_LANES+DMA_WR_LANES-1:0] lane_valid,
    input scn_spad_req_t [STG_LANES+WB_LANES+VEC_LANES+DMA_RD_LANES+DMA_WR_LANES-1:0] lane_req,
    input logic [STG_LANES+WB_LANES+VEC_LANES+DMA_RD_LANES+DMA_WR_LANES-1:0] lane_ready,
    input logic [STG_LANES+VEC_LANES+DMA_RD_LANES-1:0] rd_valid,
    input logic [STG_LANES+VEC_LANES+DMA_RD_LANES-1:0][SpadWordBits-1:0] rd_data,
    input logic fault_spad_scrub_valid,
    input logic [NumGranules-1:0] fault_spad_scrub_mask,
    input logic spad_fault_scrub_done
);

  localparam int unsigned NumLanes = STG_LANES + WB_LANES + VEC_LANES + DMA_RD_LANES + DMA_WR_LANES;
  localparam int unsigned NumRdLanes = STG_LANES + VEC_LANES + DMA_RD_LANES;
  localparam int unsigned WbBase = STG_LANES;
  localparam int unsigned VecBase = WbBase + WB_LANES;
  localparam int unsigned DmaRdBase = VecBase + VEC_LANES;
  localparam int unsigned DmaWrBase = DmaRdBase + DMA_RD_LANES;
  localparam int unsigned BankW = $clog2(NUM_BANKS);
  localparam int unsigned RowW = $clog2(BANK_WORDS);
  localparam int unsigned WordW = BankW + RowW;
  localparam int unsigned ReadLatency = 4;

  // ----------------------------------------------------------------------------
  // Environment
  // ----------------------------------------------------------------------------

  // Formal runs start in reset. The initial value exists only in the
  // proof harness.
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  logic scrub_active_q;
  logic scrub_tail_q;
  logic [NumGranules-1:0] scrub_mask_q;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      assume (!(fault_spad_scrub_valid && scrub_active_q));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_active_q <= 1'b0;
      scrub_tail_q   <= 1'b0;
    end else begin
      scrub_tail_q <= scrub_active_q;
      if (fault_spad_scrub_valid) begin
        scrub_active_q <= 1'b1;
      end else if (spad_fault_scrub_done) begin
        scrub_active_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_mask_q <= '0;
    end else if (fault_spad_scrub_valid) begin
      scrub_mask_q <= fault_spad_scrub_mask;
    end
  end

  // Scrub state agrees with the request that started it. These invariants
  // let induction discard unreachable scrub states.
  always_ff @(posedge clk) begin
    if (rst_n) begin
      a_scrub_mask : assert (scn_spad.u_scrub.mask_q == scrub_mask_q);
      a_scrub_active :
      assert (!(scn_spad.u_scrub.active_q || scn_spad.u_scrub.start_q) || scrub_active_q);
    end
  end

  // ----------------------------------------------------------------------------
  // Reference decode
  // ----------------------------------------------------------------------------

  logic [NumLanes-1:0][BankW-1:0] lane_bank;
  logic [NumLanes-1:0][ RowW-1:0] lane_row;
  logic [NumLanes-1:0]            lane_pass;
  logic [NumLanes-1:0]            lane_perform;
  logic [NumLanes-1:0]            lane_take;
  logic [NumLanes-1:0]            lane_write;

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
    logic [WordW-1:0] word;
    logic [GranuleW-1:0] granule;

    assign word = lane_req[lane].word_addr[WordW-1:0];
    assign granule = word[WordW-1-:GranuleW];
    assign lane_bank[lane] = word[BankW-1:0] ^ word[2*BankW-1:BankW];
    assign lane_row[lane] = word[WordW-1:BankW];
    assign lane_pass[lane] = host_all_ctx_cfg[lane_req[lane].ctx].granule_mask[granule];
    assign lane_take[lane] = lane_valid[lane] && lane_ready[lane];
    assign lane_write[lane] = ((lane >= WbBase) && (lane < VecBase)) || (lane >= DmaWrBase);

    // Writes of a stopped context are dropped
    assign lane_perform[lane] = lane_pass[lane] &&
        !(lane_write[lane] && fault_all_stop[lane_req[lane].ctx]);
  end

  // ----------------------------------------------------------------------------
  // Bank accesses
  // ----------------------------------------------------------------------------

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    logic                    access_s1;
    logic                    write_s1;
    logic [        RowW-1:0] row_s1;
    logic [SpadWordBits-1:0] wdata_s1;
    logic [    GranuleW-1:0] granule_s1;

    assign access_s1  = scn_spad.g_bank[bank].u_bank.ram_access_s1_q;
    assign write_s1   = scn_spad.g_bank[bank].u_bank.ram_write_s1_q;
    assign row_s1     = scn_spad.g_bank[bank].u_bank.ram_row_s1_q;
    assign wdata_s1   = scn_spad.g_bank[bank].u_bank.ram_wdata_s1_q;
    assign granule_s1 = row_s1[RowW-1-:GranuleW];

    // Passing requests taken for this bank
    logic [    NumLanes-1:0] hit_s0;
    logic                    hit_s1_q;
    logic                    expect_write_s1_q;
    logic [        RowW-1:0] expect_row_s1_q;
    logic [SpadWordBits-1:0] expect_wdata_s1_q;

    always_comb begin
      for (int lane = 0; lane < int'(NumLanes); lane++) begin
        hit_s0[lane] = lane_take[lane] && lane_perform[lane] && (lane_bank[lane] == BankW'(bank));
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        hit_s1_q <= 1'b0;
      end else begin
        hit_s1_q <= |hit_s0;
      end
    end

    always_ff @(posedge clk) begin
      for (int lane = 0; lane < int'(NumLanes); lane++) begin
        if (hit_s0[lane]) begin
          expect_write_s1_q <= lane_write[lane];
          expect_row_s1_q   <= lane_row[lane];
          expect_wdata_s1_q <= lane_req[lane].wdata;
        end
      end
    end

    logic lane_access_ok;
    logic scrub_access_ok;

    assign lane_access_ok = hit_s1_q && (write_s1 == expect_write_s1_q) &&
        (row_s1 == expect_row_s1_q) && (!write_s1 || (wdata_s1 == expect_wdata_s1_q));
    assign scrub_access_ok = !hit_s1_q && write_s1 && (scrub_active_q || scrub_tail_q) &&
        scrub_mask_q[granule_s1] && (wdata_s1 == '0);

    logic                scrub_pending;
    logic [GranuleW-1:0] scrub_granule;

    assign scrub_pending = scn_spad.g_bank[bank].u_bank.scrub_pending_q;
    assign scrub_granule = scn_spad.g_bank[bank].u_bank.scrub_granule_q;

    always_ff @(posedge clk) begin
      if (rst_n) begin
        a_scrub_pending :
        assert (!scrub_pending || (scrub_active_q && scrub_mask_q[scrub_granule]));
        a_one_per_bank : assert ((hit_s0 & (hit_s0 - 1'b1)) == '0);
        a_access_granted : assert (!access_s1 || lane_access_ok || scrub_access_ok);
        a_granted_performed : assert (!hit_s1_q || access_s1);
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Failing reads return zero
  // ----------------------------------------------------------------------------

  for (genvar read_lane = 0; read_lane < NumRdLanes; read_lane++) begin : g_read
    localparam int unsigned Lane = (read_lane < STG_LANES) ? read_lane :
        (read_lane < STG_LANES + VEC_LANES) ? VecBase + read_lane - STG_LANES :
        DmaRdBase + read_lane - STG_LANES - VEC_LANES;

    logic [ReadLatency-1:0] fail_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fail_q <= '0;
      end else begin
        fail_q <= {fail_q[ReadLatency-2:0], lane_take[Lane] && !lane_pass[Lane]};
      end
    end

    always_ff @(posedge clk) begin
      if (rst_n) begin
        a_fail_reads_zero :
        assert (!(rd_valid[read_lane] && fail_q[ReadLatency-1]) || (rd_data[read_lane] == '0));
      end
    end
  end

endmodule

bind scn_spad scn_spad_formal_prop #(
    .NUM_BANKS   (NUM_BANKS),
    .BANK_WORDS  (BANK_WORDS),
    .STG_LANES   (STG_LANES),
    .WB_LANES    (WB_LANES),
    .VEC_LANES   (VEC_LANES),
    .DMA_RD_LANES(DMA_RD_LANES),
    .DMA_WR_LANES(DMA_WR_LANES)
) u_scn_spad_formal_prop (
    .clk(clk),
    .rst_n(rst_n),
    .host_all_ctx_cfg(host_all_ctx_cfg),
    .fault_all_stop(fault_all_stop),
    .lane_valid({
      dma_spad_wr_req_valid,
      dma_spad_rd_req_valid,
      vec_spad_req_valid,
      wb_spad_req_valid,
      stg_spad_req_valid
    }),
    .lane_req({dma_spad_wr_req, dma_spad_rd_req, vec_spad_req, wb_spad_req, stg_spad_req}),
    .lane_ready({
      spad_dma_wr_req_ready,
      spad_dma_rd_req_ready,
      spad_vec_req_ready,
      spad_wb_req_ready,
      spad_stg_req_ready
    }),
    .rd_valid({spad_dma_rd_rdata_valid, spad_vec_rdata_valid, spad_stg_rdata_valid}),
    .rd_data({spad_dma_rd_rdata, spad_vec_rdata, spad_stg_rdata}),
    .fault_spad_scrub_valid(fault_spad_scrub_valid),
    .fault_spad_scrub_mask(fault_spad_scrub_mask),
    .spad_fault_scrub_done(spad_fault_scrub_done)
);
