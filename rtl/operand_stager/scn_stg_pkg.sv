// ============================================================================
// scn_stg_pkg.sv
// Operand stager slot and im2col types
// ============================================================================

package scn_stg_pkg;
  import scn_pkg::*;

  // Signed input row or column of a window origin, and a kernel offset
  localparam int unsigned CoordW = 18;
  localparam int unsigned KernelW = 12;

  // --------------------------------------------------------------------------
  // Tile slots
  // --------------------------------------------------------------------------
  localparam int unsigned StgSlots = 2;
  localparam int unsigned StgCountW = 10;
  localparam int unsigned StgCycleW = TileKW;

  // Walk figures of a slot, decoded when its tile is accepted
  typedef struct packed {
    logic [StgCycleW-1:0] last_cycle;
    logic [5:0]           row_words;
    logic [5:0]           scale_blocks;
    logic [SpadAddrW-1:0] a_pitch;
    logic [SpadAddrW-1:0] a_pitch3;
    logic [SpadAddrW-1:0] b_pitch;
    logic [SpadAddrW-1:0] b_pitch3;
  } scn_stg_slot_info_t;

  // Fields of a slot that the wave sequencer reads
  typedef struct packed {
    scn_elem_fmt_e        a_fmt;
    scn_elem_fmt_e        b_fmt;
    scn_scale_mode_e      scale_mode;
    logic                 b_kn;
    logic [TileKW-1:0]    k_len;
    logic [5:0]           m_valid;
    logic [5:0]           n_valid;
    logic [StgCycleW-1:0] last_cycle;
    logic [5:0]           row_words;
    logic [5:0]           scale_blocks;
  } scn_stg_wave_cfg_t;

  // --------------------------------------------------------------------------
  // Per-tile im2col walk, built once per CONV tile
  // --------------------------------------------------------------------------
  // Offsets in 16-byte units start at the tile's K start (ky_first, kx_first,
  // c_first). Scale offsets are in bytes.
  typedef struct packed {
    logic [DimW-1:0]      ih;
    logic [DimW-1:0]      iw;
    logic [7:0]           kw;
    logic [3:0]           dilation_h;
    logic [3:0]           dilation_w;
    logic [DimW-1:0]      ch_words;
    logic [Pitch16W-1:0]  dw_pix16;
    logic [Pitch16W-1:0]  dh_row16;
    logic [DimW-1:0]      c_word_first;
    logic [7:0]           kx_first;
    logic [KernelW-1:0]   dy_first;
    logic [KernelW-1:0]   dx_first;
    logic [Pitch16W-1:0]  kofs_row_first;
    logic [Pitch16W-1:0]  kofs_col_first;
    logic [DimW-1:0]      ch_blocks;
    logic [DimW-1:0]      c_block_first;
    logic [Pitch16W-1:0]  plane_first16;
    logic [Pitch16W-1:0]  plane_pitch16;
    logic [SpadAddrW-1:0] dh_iw;
    logic [SpadAddrW-1:0] pix_row_first;
    logic [7:0]           unit_scale;
  } scn_stg_conv_cfg_t;

  // --------------------------------------------------------------------------
  // Window origin of one tile row
  // --------------------------------------------------------------------------
  // origin16 is the word address of channel 0 at input pixel (iy, ix), iy and
  // ix are two's complement, and pix is iy x IW + ix modulo the address space.
  typedef struct packed {
    logic [Pitch16W-1:0]  origin16;
    logic [CoordW-1:0]    iy;
    logic [CoordW-1:0]    ix;
    logic [SpadAddrW-1:0] pix;
  } scn_stg_conv_row_t;

  // Input pixel (iy + dy, ix + dx) lies inside the image
  function automatic logic conv_inside(input logic [CoordW-1:0] iy, input logic [CoordW-1:0] ix,
                                       input logic [KernelW-1:0] dy, input logic [KernelW-1:0] dx,
                                       input logic [DimW-1:0] ih, input logic [DimW-1:0] iw);
    logic [CoordW-1:0] y;
    logic [CoordW-1:0] x;
    y = iy + CoordW'(dy);
    x = ix + CoordW'(dx);
    return !y[CoordW-1] && !x[CoordW-1] && (y < CoordW'(ih)) && (x < CoordW'(iw));
  endfunction

endpackage
