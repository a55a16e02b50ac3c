// ============================================================================
// scn_vec_dwconv_mac.sv
// Depthwise convolution products and row sums
// ============================================================================

module scn_vec_dwconv_mac
  import scn_pkg::*;
  import scn_vec_dwconv_pkg::*;
#(
    parameter int unsigned LANES    = VecLanes,
    parameter int unsigned RD_LANES = VecRdLanes
) (
    input logic clk,
    input logic rst_n,

    // Tile start
    input logic       job_mac_start,
    input logic [5:0] job_mac_m_valid,

    // Oldest item, its words and its pixel converted to FP32
    input  logic                                          read_mac_head_valid,
    output logic                                          mac_read_head_pop,
    /* verilator lint_off UNUSEDSIGNAL */
    input  scn_dw_item_t                                  read_mac_head,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [RD_LANES-1:0][SpadWordBits-1:0] read_mac_head_words,
    input  logic         [   LANES-1:0][       Fp32W-1:0] job_mac_pixel,

    // Output rows in tile order
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [      5:0]            job_mac_out_row,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                        mac_job_row_valid,
    input  logic                        job_mac_row_take,
    output logic [LANES-1:0][Fp32W-1:0] mac_job_row_data,

    output logic mac_job_busy
);

  localparam int unsigned MulStages = 7;
  localparam int unsigned AddStages = 5;
  localparam int unsigned AddStage = 1 + MulStages;
  localparam int unsigned SumStage = AddStage + AddStages;
  localparam int unsigned WordLanes = SpadWordBits / Fp32W;
  localparam logic [Fp32W-1:0] FpMinusZero = 32'h8000_0000;

  if (LANES * Fp32W != RD_LANES * SpadWordBits) begin : g_lane_check
    $error("scn_vec_dwconv_mac: one kernel position must take one word per read lane");
  end

  typedef struct packed {
    logic                   first_tap;
    logic                   last_tap;
    logic                   bank;
    logic [DwGroupRowW-1:0] row;
  } meta_t;

  // ----------------------------------------------------------------------------
  // Item pop
  // ----------------------------------------------------------------------------

  // The first pixel of a group waits until the rows of its bank have left,
  // because its sum overwrites them
  logic [DwBanks-1:0] bank_busy_q;
  logic               group_start;
  logic               pixel_pop;
  logic               weight_pop;

  assign group_start = !read_mac_head.weight && read_mac_head.first_tap && read_mac_head.row == '0;
  assign mac_read_head_pop = read_mac_head_valid
                          && !(group_start && bank_busy_q[read_mac_head.bank]);
  assign pixel_pop = mac_read_head_pop && !read_mac_head.weight;
  assign weight_pop = mac_read_head_pop && read_mac_head.weight;

  logic [LANES-1:0][Fp32W-1:0] weight_q;
  logic [LANES-1:0][Fp32W-1:0] pixel_s1;
  logic [LANES-1:0][Fp32W-1:0] weight_s1;

  always_ff @(posedge clk) begin
    if (weight_pop) begin
      for (int lane = 0; lane < LANES; lane++) begin
        weight_q[lane] <= read_mac_head_words[lane/WordLanes][Fp32W*(lane%WordLanes)+:Fp32W];
      end
    end
  end

  // A padded position enters as +0.0, so an infinite weight still gives NaN
  always_ff @(posedge clk) begin
    if (pixel_pop) begin
      pixel_s1  <= read_mac_head.padded ? '0 : job_mac_pixel;
      weight_s1 <= weight_q;
    end
  end

  // ----------------------------------------------------------------------------
  // Stage tags
  // ----------------------------------------------------------------------------

  logic  [SumStage:1] valid_q;
  meta_t [SumStage:1] meta_q;
  meta_t              meta_s0;

  assign meta_s0.first_tap = read_mac_head.first_tap;
  assign meta_s0.last_tap  = read_mac_head.last_tap;
  assign meta_s0.bank      = read_mac_head.bank;
  assign meta_s0.row       = read_mac_head.row;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[SumStage-1:1], pixel_pop};
    end
  end

  always_ff @(posedge clk) begin
    meta_q[1] <= meta_s0;
    for (int stage = 2; stage <= SumStage; stage++) begin
      meta_q[stage] <= meta_q[stage-1];
    end
  end

  // ----------------------------------------------------------------------------
  // Lanes
  // ----------------------------------------------------------------------------

  // Sums of the rows of two groups, one bank each. A sum is read for the
  // next kernel position at least nine items after it was written, which
  // covers the five add stages.
  logic [DwBanks-1:0][DwGroupRows-1:0][LANES-1:0][Fp32W-1:0] acc_q;
  logic [DwBanks-1:0][DwGroupRows-1:0]                       final_q;
  logic [  LANES-1:0][      Fp32W-1:0]                       product_s8;
  logic [  LANES-1:0][      Fp32W-1:0]                       addend_s8;
  logic [  LANES-1:0][      Fp32W-1:0]                       sum_s13;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    // The first kernel position adds -0.0, which leaves every product as it is
    assign addend_s8[lane] = meta_q[AddStage].first_tap ? FpMinusZero
                           : acc_q[meta_q[AddStage].bank][meta_q[AddStage].row][lane];

    scn_vec_fmul u_fmul (
        .clk           (clk),
        .fmul_enable   (1'b1),
        .fmul_a_s0     (pixel_s1[lane]),
        .fmul_b_s0     (weight_s1[lane]),
        .fmul_result_s7(product_s8[lane])
    );

    scn_vec_fadd u_fadd (
        .clk           (clk),
        .fadd_enable   (1'b1),
        .fadd_a_s0     (product_s8[lane]),
        .fadd_b_s0     (addend_s8[lane]),
        .fadd_result_s5(sum_s13[lane])
    );
  end

  always_ff @(posedge clk) begin
    if (valid_q[SumStage]) begin
      acc_q[meta_q[SumStage].bank][meta_q[SumStage].row] <= sum_s13;
    end
  end

  // ----------------------------------------------------------------------------
  // Output rows
  // ----------------------------------------------------------------------------

  // Rows of groups past m_valid were never summed and leave as zero
  logic [   DwGroupW-1:0] last_group_q;
  logic [   DwGroupW-1:0] out_group;
  logic [DwGroupRowW-1:0] out_index;
  logic                   out_live;
  logic                   out_bank;

  always_ff @(posedge clk) begin
    if (job_mac_start) begin
      last_group_q <= DwGroupW'((job_mac_m_valid - 6'd1) >> DwGroupRowW);
    end
  end

  assign out_group         = job_mac_out_row[DwGroupRowW+:DwGroupW];
  assign out_index         = job_mac_out_row[DwGroupRowW-1:0];
  assign out_bank          = out_group[0];
  assign out_live          = out_group <= last_group_q;
  assign mac_job_row_valid = !out_live || final_q[out_bank][out_index];
  assign mac_job_row_data  = out_live ? acc_q[out_bank][out_index] : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      final_q     <= '0;
      bank_busy_q <= '0;
    end else begin
      if (valid_q[SumStage] && meta_q[SumStage].last_tap) begin
        final_q[meta_q[SumStage].bank][meta_q[SumStage].row] <= 1'b1;
      end
      if (job_mac_row_take && out_live) begin
        final_q[out_bank][out_index] <= 1'b0;
      end
      if (pixel_pop && group_start) begin
        bank_busy_q[read_mac_head.bank] <= 1'b1;
      end
      if (job_mac_row_take && out_live && out_index == DwGroupRowW'(DwGroupRows - 1)) begin
        bank_busy_q[out_bank] <= 1'b0;
      end
    end
  end

  assign mac_job_busy = valid_q != '0 || bank_busy_q != '0;

endmodule
