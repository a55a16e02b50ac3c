// ============================================================================
// scn_mac_array.sv
// Output-stationary PE grid with shadow chain and drain
// ============================================================================

module scn_mac_array
  import scn_pkg::*;
  import scn_mac_pkg::*;
#(
    parameter int unsigned ROWS  = ArrayRows,
    parameter int unsigned COLS  = ArrayCols,
    parameter int unsigned GROUP = PeGroup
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
  // value: operand register, product register, six cycles of tag delay in
  // the PE, then the five stages of normalization and the five of the add
  // in the shared path.
  localparam int unsigned PeExchangeLatency = 19;
  localparam int unsigned Groups = COLS / GROUP;

  // The chain counts from the boundary at PE[0][0] until the last PE, at skew
  // ROWS + COLS - 2, has exchanged. The pass starts two cycles after the
  // count runs out.
  localparam int unsigned ExchangeWait = ROWS + COLS - 2 + PeExchangeLatency - 2;

  // ----------------------------------------------------------------------------
  // PE grid
  // ----------------------------------------------------------------------------

  if (COLS % GROUP != 0) begin : g_cols_check
    $error("COLS must be a multiple of the PE group size");
  end

  /* verilator lint_off UNUSEDSIGNAL */
  scn_a_lane_t                   a_east         [ROWS][Groups];
  scn_b_lane_t [GROUP-1:0]       b_south        [ROWS][Groups];
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [GROUP-1:0][31:0] shadow_south   [ROWS][Groups];
  logic        [ COLS-1:0][31:0] chain_top;
  logic        [ ROWS-1:0]       drain_pe_shift;
  logic        [ COLS-1:0][31:0] pe_drain_row;

  for (genvar col = 0; col < COLS; col++) begin : g_top
    assign chain_top[col]    = stg_arr_restore_valid ? stg_arr_restore_row[col] : '0;
    assign pe_drain_row[col] = shadow_south[ROWS-1][col/GROUP][col%GROUP];
  end

  for (genvar row = 0; row < ROWS; row++) begin : g_row
    for (genvar group = 0; group < Groups; group++) begin : g_group
      scn_a_lane_t                   west_group_a;
      scn_b_lane_t [GROUP-1:0]       north_group_b;
      logic        [GROUP-1:0][31:0] north_group_shadow;

      if (group == 0) begin : g_west_edge
        assign west_group_a = stg_arr_a[row];
      end else begin : g_west_group
        assign west_group_a = a_east[row][group-1];
      end

      if (row == 0) begin : g_north_edge
        assign north_group_b      = stg_arr_b[group*GROUP+:GROUP];
        assign north_group_shadow = chain_top[group*GROUP+:GROUP];
      end else begin : g_north_group
        assign north_group_b      = b_south[row-1][group];
        assign north_group_shadow = shadow_south[row-1][group];
      end

      scn_pe_group #(
          .GROUP(GROUP)
      ) u_group (
          .clk               (clk),
          .rst_n             (rst_n),
          .west_group_a      (west_group_a),
          .north_group_b     (north_group_b),
          .group_east_a      (a_east[row][group]),
          .group_south_b     (b_south[row][group]),
          .arr_group_shift   (drain_pe_shift[row]),
          .north_group_shadow(north_group_shadow),
          .group_south_shadow(shadow_south[row][group])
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
