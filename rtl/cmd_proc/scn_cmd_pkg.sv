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

  // Compute job summary produced by the decode pipeline in load mode
  typedef struct packed {
    logic [TileIdxW-1:0]  m_last;
    logic [TileIdxW-1:0]  n_last;
    logic [KTileIdxW-1:0] k_last;
    scn_cmd_range_t       out_range;
    logic                 scale_valid;
    scn_cmd_range_t       scale_range;
    logic [JobSlots-1:0]  block_mask;
  } scn_cmd_job_load_t;

  // Incomplete compute job with its output ranges
  typedef struct packed {
    logic                valid;
    logic [RingPtrW-1:0] ptr;
    scn_cmd_range_t      out_range;
    logic                scale_valid;
    scn_cmd_range_t      scale_range;
  } scn_cmd_job_entry_t;

  // Tile position of the job that is issuing tiles
  typedef struct packed {
    logic                 valid;
    logic [RingPtrW-1:0]  ptr;
    logic [TileIdxW-1:0]  m_idx;
    logic [TileIdxW-1:0]  n_idx;
    logic [KTileIdxW-1:0] k_idx;
    logic [TileIdxW-1:0]  m_last;
    logic [TileIdxW-1:0]  n_last;
    logic [KTileIdxW-1:0] k_last;
  } scn_cmd_run_t;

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
