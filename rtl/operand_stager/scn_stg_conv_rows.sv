// ============================================================================
// scn_stg_conv_rows.sv
// Window origins and walk setup of CONV tiles
// ============================================================================

module scn_stg_conv_rows
  import scn_pkg::*;
  import scn_stg_pkg::*;
#(
    parameter  int unsigned Rows      = ArrayRows,
    parameter  int unsigned Ports     = 4,
    localparam int unsigned Slots     = 2,
    localparam int unsigned RowIdxW   = $clog2(Rows),
    localparam int unsigned GroupRows = 8,
    localparam int unsigned Groups    = Rows / GroupRows,
    localparam int unsigned GroupW    = (Groups > 1) ? $clog2(Groups) : 1
) (
    input logic clk,
    input logic rst_n,

    // Build
    input  logic                          start_valid,
    input  logic                          start_slot,
    /* verilator lint_off UNUSEDSIGNAL */
    input  scn_tile_cmd_t                 start_cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                          build_slot,
    output logic              [Slots-1:0] table_ready,
    output scn_stg_conv_cfg_t [Slots-1:0] table_cfg,

    // Walker reads, a cycle ahead
    input  logic              [Ports-1:0]              walk_slot,
    input  logic              [Ports-1:0][RowIdxW-1:0] walk_row,
    output scn_stg_conv_row_t [Ports-1:0]              walk_entry,

    // Scale gather reads, one group of rows, a cycle ahead
    input  logic                              gather_slot,
    input  logic              [   GroupW-1:0] gather_group,
    output scn_stg_conv_row_t [GroupRows-1:0] gather_entry
);

  typedef enum logic [2:0] {
    BuildIdle,
    BuildScale,
    BuildProduct,
    BuildOrigin,
    BuildRows
  } build_state_e;

  function automatic logic [SpadAddrW-1:0] widen(input logic [CoordW-1:0] value);
    return {{(SpadAddrW - CoordW) {value[CoordW-1]}}, value};
  endfunction

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------

  build_state_e               state_q;
  logic                       slot_q;
  logic         [RowIdxW-1:0] row_q;
  logic                       rows_done;

  assign rows_done = (state_q == BuildRows) && (row_q == RowIdxW'(Rows - 1));

  // A new start restarts the build. Only the pending slot is ever built, and
  // a restart means that its earlier tile was cancelled.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= BuildIdle;
    end else if (start_valid) begin
      state_q <= BuildScale;
    end else begin
      unique case (state_q)
        BuildIdle:    state_q <= BuildIdle;
        BuildScale:   state_q <= BuildProduct;
        BuildProduct: state_q <= BuildOrigin;
        BuildOrigin:  state_q <= BuildRows;
        BuildRows:    if (rows_done) state_q <= BuildIdle;
        default:      state_q <= BuildIdle;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q <= 1'b0;
    end else if (start_valid) begin
      slot_q <= start_slot;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_q <= '0;
    end else if (state_q == BuildOrigin) begin
      row_q <= '0;
    end else if (state_q == BuildRows) begin
      row_q <= row_q + RowIdxW'(1);
    end
  end

  // --------------------------------------------------------------------------
  // Stage 1: strides, dilations and the first window
  // --------------------------------------------------------------------------

  // The kernel height only bounds the K range, which the command processor
  // has already cut
  /* verilator lint_off UNUSEDSIGNAL */
  scn_conv_geom_t geom;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           fp4;
  logic           half_blocks;

  assign geom        = start_cmd.geom;
  assign fp4         = (start_cmd.a_fmt == ELEM_E2M1);
  assign half_blocks = (start_cmd.scale_mode == SCALE_E4M3_16);

  logic              [   CoordW-1:0] iy_first_q;
  logic              [   CoordW-1:0] ix_first_q;
  logic              [ Pitch16W-1:0] step_pix16_q;
  logic              [ Pitch16W-1:0] step_row16_q;
  logic              [ Pitch16W-1:0] left_pix16_q;
  logic              [SpadAddrW-1:0] step_pix_row_q;
  logic              [  KernelW-1:0] dy_first_q;
  logic              [  KernelW-1:0] dx_first_q;
  logic              [     DimW-1:0] c_block_first_q;
  scn_stg_conv_cfg_t                 cfg_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iy_first_q      <= '0;
      ix_first_q      <= '0;
      step_pix16_q    <= '0;
      step_row16_q    <= '0;
      left_pix16_q    <= '0;
      step_pix_row_q  <= '0;
      dy_first_q      <= '0;
      dx_first_q      <= '0;
      c_block_first_q <= '0;
      cfg_q           <= '0;
    end else if (state_q == BuildScale) begin
      iy_first_q <= CoordW'(CoordW'(geom.oy_first) * geom.stride_h) - CoordW'(geom.pad_top);
      ix_first_q <= CoordW'(CoordW'(geom.ox_first) * geom.stride_w) - CoordW'(geom.pad_left);
      step_pix16_q <= Pitch16W'(geom.pixel_pitch16 * geom.stride_w);
      step_row16_q <= Pitch16W'(geom.row_pitch16 * geom.stride_h);
      left_pix16_q <= Pitch16W'(geom.pixel_pitch16 * geom.pad_left);
      step_pix_row_q <= SpadAddrW'(SpadAddrW'(geom.iw) * geom.stride_h);
      dy_first_q <= KernelW'(KernelW'(start_cmd.ky_first) * geom.dilation_h);
      dx_first_q <= KernelW'(KernelW'(start_cmd.kx_first) * geom.dilation_w);
      c_block_first_q <= half_blocks ? (start_cmd.c_first >> 4) : (start_cmd.c_first >> 5);
      cfg_q.ih <= geom.ih;
      cfg_q.iw <= geom.iw;
      cfg_q.kw <= geom.kw;
      cfg_q.dilation_h <= geom.dilation_h;
      cfg_q.dilation_w <= geom.dilation_w;
      cfg_q.ch_words <= fp4 ? (start_cmd.ch_pitch >> 5) : (start_cmd.ch_pitch >> 4);
      cfg_q.dw_pix16 <= Pitch16W'(geom.pixel_pitch16 * geom.dilation_w);
      cfg_q.dh_row16 <= Pitch16W'(geom.row_pitch16 * geom.dilation_h);
      cfg_q.c_word_first <= fp4 ? (start_cmd.c_first >> 5) : (start_cmd.c_first >> 4);
      cfg_q.kx_first <= start_cmd.kx_first;
      cfg_q.ch_blocks <= half_blocks ? (start_cmd.ch_pitch >> 4) : (start_cmd.ch_pitch >> 5);
      cfg_q.c_block_first <= half_blocks ? (start_cmd.c_first >> 4) : (start_cmd.c_first >> 5);
      cfg_q.plane_pitch16 <= start_cmd.a_scale_pitch16;
      cfg_q.dh_iw <= SpadAddrW'(SpadAddrW'(geom.iw) * geom.dilation_h);
      cfg_q.unit_scale <= half_blocks ? 8'h38 : 8'h7F;
    end else if (state_q == BuildProduct) begin
      cfg_q.dy_first       <= dy_first_q;
      cfg_q.dx_first       <= dx_first_q;
      cfg_q.kofs_row_first <= Pitch16W'(geom.row_pitch16 * dy_first_q);
      cfg_q.kofs_col_first <= Pitch16W'(geom.pixel_pitch16 * dx_first_q);
      cfg_q.plane_first16  <= Pitch16W'(start_cmd.a_scale_pitch16 * c_block_first_q);
      cfg_q.pix_row_first  <= SpadAddrW'(SpadAddrW'(geom.iw) * dy_first_q);
    end
  end

  // --------------------------------------------------------------------------
  // Stage 2: address of the first window
  // --------------------------------------------------------------------------

  // Products are kept modulo the address space, so a window origin left of or
  // above the image wraps and is corrected by the kernel offset.
  logic [ Pitch16W-1:0] row_part16_q;
  logic [ Pitch16W-1:0] col_part16_q;
  logic [SpadAddrW-1:0] pix_row_part_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_part16_q   <= '0;
      col_part16_q   <= '0;
      pix_row_part_q <= '0;
    end else if (state_q == BuildProduct) begin
      row_part16_q   <= Pitch16W'(iy_first_q[Pitch16W-1:0] * geom.row_pitch16);
      col_part16_q   <= Pitch16W'(ix_first_q[Pitch16W-1:0] * geom.pixel_pitch16);
      pix_row_part_q <= SpadAddrW'(widen(iy_first_q) * geom.iw);
    end
  end

  // --------------------------------------------------------------------------
  // Stage 3: raster walk over the tile rows
  // --------------------------------------------------------------------------

  logic [     DimW-1:0] ox_q;
  logic [   CoordW-1:0] iy_q;
  logic [   CoordW-1:0] ix_q;
  logic [ Pitch16W-1:0] row_base16_q;
  logic [ Pitch16W-1:0] origin16_q;
  logic [SpadAddrW-1:0] pix_base_q;
  logic [SpadAddrW-1:0] pix_q;
  logic                 row_wrap;
  logic [ Pitch16W-1:0] a_addr16;

  assign a_addr16 = start_cmd.a_addr[SpadAddrW-1:4];
  assign row_wrap = (ox_q == geom.ow - DimW'(1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ox_q         <= '0;
      iy_q         <= '0;
      ix_q         <= '0;
      row_base16_q <= '0;
      origin16_q   <= '0;
      pix_base_q   <= '0;
      pix_q        <= '0;
    end else if (state_q == BuildOrigin) begin
      ox_q         <= geom.ox_first;
      iy_q         <= iy_first_q;
      ix_q         <= ix_first_q;
      row_base16_q <= a_addr16 + row_part16_q - left_pix16_q;
      origin16_q   <= a_addr16 + row_part16_q + col_part16_q;
      pix_base_q   <= pix_row_part_q - SpadAddrW'(geom.pad_left);
      pix_q        <= pix_row_part_q + widen(ix_first_q);
    end else if (state_q == BuildRows) begin
      if (row_wrap) begin
        ox_q         <= '0;
        iy_q         <= iy_q + CoordW'(geom.stride_h);
        ix_q         <= -CoordW'(geom.pad_left);
        row_base16_q <= row_base16_q + step_row16_q;
        origin16_q   <= row_base16_q + step_row16_q;
        pix_base_q   <= pix_base_q + step_pix_row_q;
        pix_q        <= pix_base_q + step_pix_row_q;
      end else begin
        ox_q       <= ox_q + DimW'(1);
        ix_q       <= ix_q + CoordW'(geom.stride_w);
        origin16_q <= origin16_q + step_pix16_q;
        pix_q      <= pix_q + SpadAddrW'(geom.stride_w);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Tables
  // --------------------------------------------------------------------------

  scn_stg_conv_row_t [Slots-1:0][Rows-1:0] entry_q;
  scn_stg_conv_cfg_t [Slots-1:0]           slot_cfg_q;
  logic              [Slots-1:0]           ready_q;
  scn_stg_conv_row_t                       new_entry;

  assign new_entry = '{origin16: origin16_q, iy: iy_q, ix: ix_q, pix: pix_q};

  for (genvar x = 0; x < Slots; x++) begin : g_slot
    for (genvar r = 0; r < Rows; r++) begin : g_row
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          entry_q[x][r] <= '0;
        end else if ((state_q == BuildRows) && (slot_q == 1'(x)) && (row_q == RowIdxW'(r))) begin
          entry_q[x][r] <= new_entry;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_cfg_q[x] <= '0;
      end else if ((state_q == BuildOrigin) && (slot_q == 1'(x))) begin
        slot_cfg_q[x] <= cfg_q;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ready_q[x] <= 1'b0;
      end else if (start_valid && (start_slot == 1'(x))) begin
        ready_q[x] <= 1'b0;
      end else if (rows_done && (slot_q == 1'(x))) begin
        ready_q[x] <= 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Read ports
  // --------------------------------------------------------------------------

  // Read addresses are registered, so each reader gives the row it needs in
  // the next cycle and no path runs through this table from port to port
  logic [ Ports-1:0]              walk_slot_q;
  logic [ Ports-1:0][RowIdxW-1:0] walk_row_q;
  logic                           gather_slot_q;
  logic [GroupW-1:0]              gather_group_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_slot_q    <= '0;
      walk_row_q     <= '0;
      gather_slot_q  <= 1'b0;
      gather_group_q <= '0;
    end else begin
      walk_slot_q    <= walk_slot;
      walk_row_q     <= walk_row;
      gather_slot_q  <= gather_slot;
      gather_group_q <= gather_group;
    end
  end

  for (genvar p = 0; p < Ports; p++) begin : g_walk_read
    assign walk_entry[p] = entry_q[walk_slot_q[p]][walk_row_q[p]];
  end

  for (genvar i = 0; i < GroupRows; i++) begin : g_gather_read
    assign gather_entry[i] = entry_q[gather_slot_q][GroupRows*gather_group_q+i];
  end

  assign build_slot  = slot_q;
  assign table_ready = ready_q;
  assign table_cfg   = slot_cfg_q;

endmodule
