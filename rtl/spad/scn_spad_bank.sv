// ============================================================================
// scn_spad_bank.sv
// One scratchpad bank with its scrub cursor
// ============================================================================

module scn_spad_bank
  import scn_pkg::*;
#(
    parameter  int unsigned NUM_LANES         = 36,
    parameter  int unsigned BANK_WORDS        = SpadBankWords,
    parameter  int unsigned AGE_LIMIT         = 8,
    localparam int unsigned ROW_WIDTH         = $clog2(BANK_WORDS),
    localparam int unsigned GRANULE_ROW_WIDTH = ROW_WIDTH - GranuleW
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic [     NUM_LANES:0]                   arb_bank_grant_s0,
    input  logic [   NUM_LANES-1:0]                   lane_bank_pass_s0,
    input  logic [   NUM_LANES-1:0]                   lane_bank_write_s0,
    input  logic [   NUM_LANES-1:0][   ROW_WIDTH-1:0] lane_bank_row_s0,
    input  logic [   NUM_LANES-1:0][SpadWordBits-1:0] lane_bank_wdata_s0,
    input  logic                                      scrub_bank_start,
    input  logic [ NumGranules-1:0]                   scrub_bank_mask,
    input  logic [    GranuleW-1:0]                   scrub_bank_granule,
    output logic                                      bank_scrub_busy,
    output logic                                      bank_arb_scrub_aged,
    output logic [SpadWordBits-1:0]                   bank_lane_rdata_s3
);

  localparam int unsigned NumReq = NUM_LANES + 1;
  localparam int unsigned ScrubReq = NUM_LANES;
  localparam int unsigned AgeW = $clog2(AGE_LIMIT + 1);

  if (GRANULE_ROW_WIDTH < 1) begin : g_depth_check
    $error("scn_spad_bank: BANK_WORDS must hold more than one row per granule");
  end

  // ----------------------------------------------------------------------------
  // Scrub cursor
  // ----------------------------------------------------------------------------

  logic                         scrub_pending_q;
  logic [         GranuleW-1:0] scrub_granule_q;
  logic [GRANULE_ROW_WIDTH-1:0] scrub_row_q;
  logic [             AgeW-1:0] scrub_wait_q;
  logic [             AgeW-1:0] scrub_wait_d;
  logic                         scrub_aged_q;
  logic                         scrub_grant_s0;
  logic                         scrub_last_row;
  logic [      NumGranules-1:0] scrub_later;
  logic                         scrub_next_valid;
  logic [         GranuleW-1:0] scrub_next_granule;
  logic                         scrub_granule_enable;
  logic                         scrub_row_enable;

  assign scrub_last_row = &scrub_row_q;

  always_comb begin
    for (int g = 0; g < int'(NumGranules); g++) begin
      scrub_later[g] = scrub_bank_mask[g] && (GranuleW'(g) > scrub_granule_q);
    end
  end

  always_comb begin
    scrub_next_granule = '0;
    for (int g = int'(NumGranules) - 1; g >= 0; g--) begin
      if (scrub_later[g]) begin
        scrub_next_granule = GranuleW'(g);
      end
    end
  end

  assign scrub_next_valid     = |scrub_later;
  assign scrub_granule_enable = scrub_bank_start | (scrub_grant_s0 & scrub_last_row);
  assign scrub_row_enable     = scrub_bank_start | scrub_grant_s0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_pending_q <= 1'b0;
    end else if (scrub_bank_start) begin
      scrub_pending_q <= 1'b1;
    end else if (scrub_grant_s0 && scrub_last_row && !scrub_next_valid) begin
      scrub_pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_granule_q <= '0;
    end else if (scrub_granule_enable) begin
      scrub_granule_q <= scrub_bank_start ? scrub_bank_granule : scrub_next_granule;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_row_q <= '0;
    end else if (scrub_row_enable) begin
      scrub_row_q <= scrub_bank_start ? '0 : scrub_row_q + GRANULE_ROW_WIDTH'(1);
    end
  end

  // Scrub age
  always_comb begin
    scrub_wait_d = '0;
    if (scrub_pending_q && !scrub_grant_s0) begin
      scrub_wait_d = (scrub_wait_q == AgeW'(AGE_LIMIT)) ? scrub_wait_q : scrub_wait_q + AgeW'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_wait_q <= '0;
      scrub_aged_q <= 1'b0;
    end else begin
      scrub_wait_q <= scrub_wait_d;
      scrub_aged_q <= (scrub_wait_d == AgeW'(AGE_LIMIT));
    end
  end

  assign bank_scrub_busy     = scrub_pending_q;
  assign bank_arb_scrub_aged = scrub_aged_q;

  // ----------------------------------------------------------------------------
  // Grant
  // ----------------------------------------------------------------------------

  // A request that fails its granule check takes its grant but no RAM cycle
  logic [NumReq-1:0] grant_s0;
  logic [NumReq-1:0] perform_s0;
  logic [NumReq-1:0] write_s0;

  assign grant_s0       = arb_bank_grant_s0;
  assign perform_s0     = grant_s0 & {1'b1, lane_bank_pass_s0};
  assign write_s0       = {1'b1, lane_bank_write_s0};
  assign scrub_grant_s0 = grant_s0[ScrubReq];

  // ----------------------------------------------------------------------------
  // RAM request register
  // ----------------------------------------------------------------------------

  logic                    access_s0;
  logic                    write_grant_s0;
  logic [   ROW_WIDTH-1:0] row_s0;
  logic [SpadWordBits-1:0] wdata_s0;
  logic                    ram_access_s1_q;
  logic                    ram_write_s1_q;
  logic [   ROW_WIDTH-1:0] ram_row_s1_q;
  logic [SpadWordBits-1:0] ram_wdata_s1_q;

  assign access_s0      = |perform_s0;
  assign write_grant_s0 = |(perform_s0 & write_s0);

  // The scrub writes zero, so it adds nothing to the data mux
  always_comb begin
    row_s0   = scrub_grant_s0 ? {scrub_granule_q, scrub_row_q} : '0;
    wdata_s0 = '0;
    for (int lane = 0; lane < int'(NUM_LANES); lane++) begin
      row_s0 = row_s0 | (grant_s0[lane] ? lane_bank_row_s0[lane] : '0);
      wdata_s0 = wdata_s0 | ((grant_s0[lane] && lane_bank_write_s0[lane]) ?
          lane_bank_wdata_s0[lane] : '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_access_s1_q <= 1'b0;
      ram_write_s1_q  <= 1'b0;
    end else begin
      ram_access_s1_q <= access_s0;
      ram_write_s1_q  <= write_grant_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (access_s0) begin
      ram_row_s1_q <= row_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (write_grant_s0) begin
      ram_wdata_s1_q <= wdata_s0;
    end
  end

  // ----------------------------------------------------------------------------
  // RAM
  // ----------------------------------------------------------------------------

  logic [SpadWordBits-1:0] ram_rdata_s2;
  logic                    ram_read_s2_q;
  logic [SpadWordBits-1:0] bank_rdata_s3_q;

  scn_sram_sp #(
      .WORDS(BANK_WORDS),
      .WIDTH(SpadWordBits)
  ) u_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .ce   (ram_access_s1_q),
      .we   (ram_write_s1_q),
      .addr (ram_row_s1_q),
      .wdata(ram_wdata_s1_q),
      .rdata(ram_rdata_s2)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_read_s2_q <= 1'b0;
    end else begin
      ram_read_s2_q <= ram_access_s1_q & ~ram_write_s1_q;
    end
  end

  // Read data is registered next to the bank before it crosses to the lanes
  always_ff @(posedge clk) begin
    if (ram_read_s2_q) begin
      bank_rdata_s3_q <= ram_rdata_s2;
    end
  end

  assign bank_lane_rdata_s3 = bank_rdata_s3_q;

endmodule
