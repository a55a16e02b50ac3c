// ============================================================================
// scn_mac_array.sv
// Output-stationary PE grid with shadow chain and drain
// ============================================================================

module scn_mac_array
  import scn_pkg::*;
#(
    parameter int unsigned ROWS = ArrayRows,
    parameter int unsigned COLS = ArrayCols
) (
    input logic clk,
    input logic rst_n,

    // Skewed operands from the stager
    input  scn_a_lane_t   [ROWS-1:0] stg_arr_a,
    input  scn_b_lane_t   [COLS-1:0] stg_arr_b,
    input  logic                     stg_arr_blk_valid,
    input  scn_blk_info_t            stg_arr_blk,
    output logic                     arr_stg_chain_ready,

    // Restore rows
    input  logic                       stg_arr_restore_valid,
    input  logic [COLS-1:0][Fp32W-1:0] stg_arr_restore_row,
    output logic                       arr_stg_restore_ready,

    // Finished and partial rows
    output logic         arr_vec_row_valid,
    input  logic         arr_vec_row_ready,
    output scn_acc_row_t arr_vec_row,
    output logic         arr_quant_save_valid,
    input  logic         arr_quant_save_ready,
    output scn_acc_row_t arr_quant_save,

    // Context state
    output logic [NumCtx-1:0]             arr_fault_busy,
    // The block description already carries its epoch, so the array drops
    // nothing and leaves the epoch to the write-back.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [NumCtx-1:0][EpochW-1:0] fault_all_epoch
    /* verilator lint_on UNUSEDSIGNAL */
);

  // ----------------------------------------------------------------------------
  // Timing
  // ----------------------------------------------------------------------------

  // Cycles from an operand at a PE input to the shadow holding the exchanged
  // value: operand register, product register, five cycles of tag delay, the
  // five stages of the span sum and normalization and the five of the add.
  localparam int unsigned PeExchangeLatency = 18;

  // The chain counts from the boundary at PE[0][0] until the last PE, at skew
  // ROWS + COLS - 2, has exchanged. The pass starts two cycles after the
  // count runs out.
  localparam int unsigned ExchangeWait = ROWS + COLS - 2 + PeExchangeLatency - 2;

  // ----------------------------------------------------------------------------
  // PE grid
  // ----------------------------------------------------------------------------

  /* verilator lint_off UNUSEDSIGNAL */
  scn_a_lane_t                  a_east         [ROWS] [COLS];
  scn_b_lane_t                  b_south        [ROWS] [COLS];
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [    31:0]       shadow_south   [ROWS] [COLS];
  logic        [    31:0]       chain_top      [COLS];
  logic        [ROWS-1:0]       drain_pe_shift;
  logic        [COLS-1:0][31:0] pe_drain_row;

  for (genvar col = 0; col < COLS; col++) begin : g_top
    assign chain_top[col]    = stg_arr_restore_valid ? stg_arr_restore_row[col] : '0;
    assign pe_drain_row[col] = shadow_south[ROWS-1][col];
  end

  for (genvar row = 0; row < ROWS; row++) begin : g_row
    for (genvar col = 0; col < COLS; col++) begin : g_col
      scn_a_lane_t west_pe_a;
      scn_b_lane_t north_pe_b;
      logic [31:0] north_pe_shadow;

      if (col == 0) begin : g_west_edge
        assign west_pe_a = stg_arr_a[row];
      end else begin : g_west_pe
        assign west_pe_a = a_east[row][col-1];
      end

      if (row == 0) begin : g_north_edge
        assign north_pe_b      = stg_arr_b[col];
        assign north_pe_shadow = chain_top[col];
      end else begin : g_north_pe
        assign north_pe_b      = b_south[row-1][col];
        assign north_pe_shadow = shadow_south[row-1][col];
      end

      scn_pe u_pe (
          .clk            (clk),
          .rst_n          (rst_n),
          .west_pe_a      (west_pe_a),
          .north_pe_b     (north_pe_b),
          .pe_east_a      (a_east[row][col]),
          .pe_south_b     (b_south[row][col]),
          .arr_pe_shift   (drain_pe_shift[row]),
          .north_pe_shadow(north_pe_shadow),
          .pe_south_shadow(shadow_south[row][col])
      );
    end
  end

  // ----------------------------------------------------------------------------
  // Chain control and drain buffer
  // ----------------------------------------------------------------------------

  scn_mac_drain #(
      .ROWS         (ROWS),
      .COLS         (COLS),
      .EXCHANGE_WAIT(ExchangeWait)
  ) u_drain (
      .clk                  (clk),
      .rst_n                (rst_n),
      .stg_arr_boundary     (stg_arr_a[0].boundary),
      .stg_arr_blk_valid    (stg_arr_blk_valid),
      .stg_arr_blk          (stg_arr_blk),
      .arr_stg_chain_ready  (arr_stg_chain_ready),
      .stg_arr_restore_valid(stg_arr_restore_valid),
      .arr_stg_restore_ready(arr_stg_restore_ready),
      .drain_pe_shift       (drain_pe_shift),
      .pe_drain_row         (pe_drain_row),
      .arr_vec_row_valid    (arr_vec_row_valid),
      .arr_vec_row_ready    (arr_vec_row_ready),
      .arr_vec_row          (arr_vec_row),
      .arr_quant_save_valid (arr_quant_save_valid),
      .arr_quant_save_ready (arr_quant_save_ready),
      .arr_quant_save       (arr_quant_save),
      .arr_fault_busy       (arr_fault_busy)
  );

endmodule
