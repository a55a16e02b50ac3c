// ============================================================================
// scn_cmd_pkg.sv
// Command processor internal types
// ============================================================================

package scn_cmd_pkg;

  import scn_pkg::*;

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  localparam int unsigned SlotW = 3;
  localparam int unsigned RamWords = NumCtx * DescRamPerCtx;
  localparam int unsigned RamAddrW = CtxW + SlotW;
  localparam int unsigned JobSlots = 4;
  localparam int unsigned JobSlotW = 2;
  localparam int unsigned QueueW = 2;
  localparam int unsigned QueueCntW = 3;
  localparam int unsigned TileIdxW = 11;
  localparam int unsigned KTileIdxW = 8;
  localparam int unsigned WordW = SpadWordAddrW;
  localparam int unsigned DmaCountW = 4;
  localparam int unsigned GroupW = 24;

  // --------------------------------------------------------------------------
  // Types
  // --------------------------------------------------------------------------

  // Scratchpad range in 16-byte words, both ends included
  typedef struct packed {
    logic [WordW-1:0] lo;
    logic [WordW-1:0] hi;
  } scn_cmd_range_t;

  // Low half of the descriptor header, kept per descriptor slot
  typedef struct packed {
    logic [EventW-1:0] signal_event;
    logic [EventW-1:0] wait_event;
    logic              signal_en;
    logic              wait_en;
    logic              irq;
    logic              fence;
    logic [3:0]        opcode;
  } scn_cmd_slot_hdr_t;

  typedef enum logic [1:0] {
    KIND_GEMM   = 2'd0,
    KIND_CONV   = 2'd1,
    KIND_ATTN   = 2'd2,
    KIND_VECTOR = 2'd3
  } scn_cmd_kind_e;

  // Stepping constants of a CONV or DWCONV job. The output pixel of tile
  // row 0 moves by 32 pixels per row tile, and the K start of a CONV tile by
  // one K range, so both steps are split into a quotient and a remainder once
  // per job and later applied with single adds.
  typedef struct packed {
    logic [DimW-1:0] m;
    logic [DimW-1:0] k;
    logic [DimW-1:0] ow;
    logic [DimW-1:0] ox_step;
    logic [DimW-1:0] oy_step;
    logic [DimW-1:0] ox_wrap;
    logic [DimW-1:0] chp;
    logic [DimW-1:0] ocp;
    logic [DimW-1:0] c_step;
    logic [DimW-1:0] c_wrap;
    logic [1:0][7:0] kx_step;
    logic [1:0][7:0] kx_wrap;
    logic [1:0][7:0] ky_step;
  } scn_cmd_step_t;

  // Compute job summary produced by the decode pipeline in load mode
  typedef struct packed {
    scn_cmd_kind_e        kind;
    logic [TileIdxW-1:0]  m_last;
    logic [TileIdxW-1:0]  n_last;
    logic [KTileIdxW-1:0] k_last;
    logic [DimW-1:0]      g_last;
    logic [TileIdxW-1:0]  j_last;
    scn_cmd_step_t        step;
    scn_cmd_range_t       out_range;
    logic                 scale_valid;
    scn_cmd_range_t       scale_range;
    logic                 aux_valid;
    scn_cmd_range_t       aux_range;
    logic [JobSlots-1:0]  block_mask;
  } scn_cmd_job_load_t;

  // Incomplete compute job with its output ranges
  typedef struct packed {
    logic                valid;
    logic [RingPtrW-1:0] ptr;
    scn_cmd_range_t      out_range;
    logic                scale_valid;
    scn_cmd_range_t      scale_range;
    logic                aux_valid;
    scn_cmd_range_t      aux_range;
  } scn_cmd_job_entry_t;

  // Tile position of the job that is issuing tiles. GEMM runs m, n, k with
  // k innermost, CONV adds the group outside m, ATTN runs the S ranges k
  // and then the PV columns j per key tile n, and VECTOR runs rows m outside
  // lane runs n.
  typedef struct packed {
    logic                 valid;
    logic [RingPtrW-1:0]  ptr;
    scn_cmd_kind_e        kind;
    logic [TileIdxW-1:0]  m_idx;
    logic [TileIdxW-1:0]  n_idx;
    logic [KTileIdxW-1:0] k_idx;
    logic [TileIdxW-1:0]  m_last;
    logic [TileIdxW-1:0]  n_last;
    logic [KTileIdxW-1:0] k_last;
    logic [DimW-1:0]      g_idx;
    logic [DimW-1:0]      g_last;
    logic [TileIdxW-1:0]  j_idx;
    logic [TileIdxW-1:0]  j_last;
    logic                 pv;
    logic [DimW-1:0]      oy;
    logic [DimW-1:0]      ox;
    logic [7:0]           ky;
    logic [7:0]           kx;
    logic [DimW-1:0]      c;
    logic [GroupW-1:0]    g_chp;
    logic [GroupW-1:0]    g_ocp;
    logic [GroupW-1:0]    col;
    scn_cmd_step_t        step;
  } scn_cmd_run_t;

  // --------------------------------------------------------------------------
  // Small quotients
  // --------------------------------------------------------------------------

  // Restoring division of a six-bit dividend, one quotient bit per step. A
  // divisor past 63 leaves the dividend as the remainder. The chain is six
  // seven-bit subtracts, shorter than one 32-bit add.
  function automatic logic [11:0] short_divide(input logic [5:0] dividend,
                                               input logic [DimW-1:0] divisor);
    logic [5:0] rest;
    logic [6:0] part;
    logic [5:0] quotient;
    if (|divisor[DimW-1:6]) begin
      return {6'd0, dividend};
    end
    rest = '0;
    quotient = '0;
    for (int b = 5; b >= 0; b--) begin
      part = {rest[5:0], dividend[b]};
      if (part >= {1'b0, divisor[5:0]}) begin
        rest = 6'(part - {1'b0, divisor[5:0]});
        quotient[b] = 1'b1;
      end else begin
        rest = part[5:0];
      end
    end
    return {quotient, rest};
  endfunction

  // --------------------------------------------------------------------------
  // Ring pointer helpers
  // --------------------------------------------------------------------------

  function automatic logic [3:0] ring_log2_clamp(input logic [3:0] ring_log2);
    if (ring_log2 < 4'(RingLog2Min)) begin
      return 4'(RingLog2Min);
    end
    if (ring_log2 > 4'(RingLog2Max)) begin
      return 4'(RingLog2Max);
    end
    return ring_log2;
  endfunction

  // Pointers count modulo twice the ring size
  function automatic logic [RingPtrW-1:0] ring_ptr_mask(input logic [3:0] ring_log2);
    return ~({RingPtrW{1'b1}} << (ring_log2_clamp(ring_log2) + 4'd1));
  endfunction

  function automatic logic [RingPtrW-1:0] ring_size(input logic [3:0] ring_log2);
    return RingPtrW'(1) << ring_log2_clamp(ring_log2);
  endfunction

  function automatic logic [RingIdxW-1:0] ring_index(input logic [RingPtrW-1:0] ptr,
                                                     input logic [3:0] ring_log2);
    logic [RingPtrW-1:0] index_mask;
    index_mask = ring_ptr_mask(ring_log2) >> 1;
    return RingIdxW'(ptr & index_mask);
  endfunction

endpackage
