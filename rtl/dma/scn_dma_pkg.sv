// ============================================================================
// scn_dma_pkg.sv
// DMA engine local widths and burst records
// ============================================================================

package scn_dma_pkg;

  import scn_pkg::*;

  // --------------------------------------------------------------------------
  // Widths
  // --------------------------------------------------------------------------
  localparam int unsigned JobsPerCtx = 2;
  localparam int unsigned DmaJobW = CtxW + 1;
  localparam int unsigned BurstLenW = 11;
  localparam int unsigned BeatCountW = 5;
  localparam int unsigned BeatOffW = 6;
  localparam int unsigned BeatEndW = 7;
  localparam int unsigned ChunkBytes = 1024;
  localparam int unsigned PageW = MemAddrW - 12;
  localparam int unsigned WrSlots = 4;
  localparam int unsigned WrSlotW = 2;
  localparam int unsigned JobCountW = 7;
  localparam int unsigned WordCountW = 6;
  localparam int unsigned TokenW = 34;
  localparam int unsigned ByteCountW = 7;

  // --------------------------------------------------------------------------
  // Burst leaving a context walker
  // --------------------------------------------------------------------------
  // beat_base is the scratchpad byte that lines up with byte 0 of the first
  // beat, so its low four bits are the rotation of every beat of the burst.
  typedef struct packed {
    logic                  store;
    logic [DmaJobW-1:0]    job;
    logic [RingIdxW-1:0]   desc_idx;
    logic [MemAddrW-1:0]   mem_addr;
    logic [BurstLenW-1:0]  len;
    logic [SpadAddrW-1:0]  spad_addr;
    logic [SpadAddrW-1:0]  beat_base;
    logic                  row_end;
    logic                  head_seam;
    logic                  tail_seam;
    logic [BeatCountW-1:0] beats;
    logic [BeatOffW-1:0]   first_offset;
    logic [BeatEndW-1:0]   last_end;
    logic                  window_ok;
  } scn_dma_burst_t;

  // --------------------------------------------------------------------------
  // Read tag record
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic [CtxW-1:0]       ctx;
    logic                  high_prio;
    logic                  low_class;
    logic                  fetch;
    logic                  fetch_last;
    logic [DmaJobW-1:0]    job;
    logic [RingIdxW-1:0]   desc_idx;
    logic [MemAddrW-1:0]   mem_addr;
    logic [BeatCountW-1:0] beats;
    logic [BeatOffW-1:0]   first_offset;
    logic [BeatEndW-1:0]   last_end;
    logic [SpadAddrW-1:0]  beat_base;
    logic                  row_end;
    logic                  head_seam;
    logic                  tail_seam;
    logic [ReadTagW-1:0]   prev_tag;
  } scn_dma_rtag_t;

  // --------------------------------------------------------------------------
  // Store burst handed to the write path
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic [CtxW-1:0]       ctx;
    logic                  high_prio;
    logic                  low_class;
    logic [StreamIdW-1:0]  stream_id;
    logic [DmaJobW-1:0]    job;
    logic [RingIdxW-1:0]   desc_idx;
    logic [MemAddrW-1:0]   mem_addr;
    logic [BurstLenW-1:0]  len;
    logic [SpadAddrW-1:0]  spad_addr;
    logic [SpadAddrW-1:0]  beat_base;
    logic [BeatCountW-1:0] beats;
    logic [BeatOffW-1:0]   first_offset;
    logic [BeatEndW-1:0]   last_end;
    logic [WriteTagW-1:0]  tag;
  } scn_dma_store_t;

  // --------------------------------------------------------------------------
  // Write tag record
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic [CtxW-1:0]     ctx;
    logic                low_class;
    logic [DmaJobW-1:0]  job;
    logic [RingIdxW-1:0] desc_idx;
    logic [MemAddrW-1:0] mem_addr;
  } scn_dma_wtag_t;

  // --------------------------------------------------------------------------
  // Completion of a burst, reported once per tag
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic [CtxW-1:0]    ctx;
    logic               low_class;
    logic               fetch;
    logic [DmaJobW-1:0] job;
  } scn_dma_free_t;

endpackage
