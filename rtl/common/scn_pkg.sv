// ============================================================================
// scn_pkg.sv
// Shared widths, encodings and inter-unit structs
// ============================================================================

package scn_pkg;

  // --------------------------------------------------------------------------
  // Contexts
  // --------------------------------------------------------------------------
  localparam int unsigned NumCtx = 8;
  localparam int unsigned CtxW = 3;
  localparam int unsigned EpochW = 4;
  localparam int unsigned NumEvents = 16;
  localparam int unsigned EventW = 4;
  localparam int unsigned EventCountW = 4;
  localparam int unsigned NumWindows = 4;
  localparam int unsigned WeightW = 4;
  localparam int unsigned StreamIdW = 16;
  localparam int unsigned CounterW = 48;

  // --------------------------------------------------------------------------
  // Host port (AXI4-Lite)
  // --------------------------------------------------------------------------
  localparam int unsigned HostAddrW = 16;
  localparam int unsigned HostDataW = 32;
  localparam int unsigned HostStrbW = HostDataW / 8;
  localparam int unsigned PageAddrW = 12;

  // --------------------------------------------------------------------------
  // Memory port (AXI4)
  // --------------------------------------------------------------------------
  localparam int unsigned MemAddrW = 48;
  localparam int unsigned MemDataW = 512;
  localparam int unsigned MemStrbW = MemDataW / 8;
  localparam int unsigned MemIdW = 5;
  localparam int unsigned MemUserW = StreamIdW;
  localparam int unsigned MemLenW = 8;
  localparam int unsigned BeatBytes = MemDataW / 8;
  localparam int unsigned MaxBurstBeat = 16;
  localparam int unsigned NumReadTags = 32;
  localparam int unsigned NumWriteTags = 16;
  localparam int unsigned ReadTagW = 5;
  localparam int unsigned WriteTagW = 4;

  // AXI response codes
  localparam logic [1:0] AxiRespOkay = 2'b00;
  localparam logic [1:0] AxiRespExOkay = 2'b01;
  localparam logic [1:0] AxiRespSlvErr = 2'b10;
  localparam logic [1:0] AxiRespDecErr = 2'b11;

  // --------------------------------------------------------------------------
  // Scratchpad
  // --------------------------------------------------------------------------
  localparam int unsigned SpadAddrW = 20;
  localparam int unsigned SpadWordBits = 128;
  localparam int unsigned SpadWordB = SpadWordBits / 8;
  localparam int unsigned SpadWordAddrW = SpadAddrW - 4;
  localparam int unsigned SpadBanks = 32;
  localparam int unsigned SpadBankW = 5;
  localparam int unsigned SpadBankWords = 2048;
  localparam int unsigned SpadRowW = 11;
  localparam int unsigned GranuleW = 5;
  localparam int unsigned NumGranules = 32;
  localparam int unsigned SpadRdLatency = 4;

  // Scratchpad requester lanes
  localparam int unsigned StgRdLanes = 12;
  localparam int unsigned WbWrLanes = 8;
  localparam int unsigned VecRdLanes = 8;
  localparam int unsigned DmaRdLanes = 4;
  localparam int unsigned DmaWrLanes = 4;

  // --------------------------------------------------------------------------
  // Descriptor ring
  // --------------------------------------------------------------------------
  localparam int unsigned DescBytes = 64;
  localparam int unsigned DescBits = DescBytes * 8;
  localparam int unsigned RingIdxW = 12;
  localparam int unsigned RingPtrW = RingIdxW + 1;
  localparam int unsigned RingLog2Min = 4;
  localparam int unsigned RingLog2Max = 12;
  localparam int unsigned DescRamPerCtx = 8;
  localparam int unsigned QueueDepth = 4;

  // --------------------------------------------------------------------------
  // Compute array
  // --------------------------------------------------------------------------
  // Reduced layout builds of the whole top set these defines from the flow
  // configuration. Every other build keeps the 32 by 32 array.
`ifdef SCN_ARRAY_ROWS
  localparam int unsigned ArrayRows = `SCN_ARRAY_ROWS;
`else
  localparam int unsigned ArrayRows = 32;
`endif
`ifdef SCN_ARRAY_COLS
  localparam int unsigned ArrayCols = `SCN_ARRAY_COLS;
`else
  localparam int unsigned ArrayCols = 32;
`endif
  localparam int unsigned VecLanes = 32;
  localparam int unsigned TileKMax = 512;
  localparam int unsigned TileCyclesMax = 256;
  localparam int unsigned TileCyclesW = $clog2(TileCyclesMax + 1);
  localparam int unsigned TileKW = 10;
  localparam int unsigned DimW = 16;
  localparam int unsigned Pitch16W = 16;
  localparam int unsigned Fp32W = 32;
  localparam int unsigned SaveAreaB = 4096;
  localparam int unsigned JobIdW = RingIdxW;

  // --------------------------------------------------------------------------
  // Opcodes and formats
  // --------------------------------------------------------------------------
  typedef enum logic [3:0] {
    OP_NOP       = 4'd0,
    OP_DMA_LOAD  = 4'd1,
    OP_DMA_STORE = 4'd2,
    OP_GEMM      = 4'd3,
    OP_CONV      = 4'd4,
    OP_ATTN      = 4'd5,
    OP_VECTOR    = 4'd6
  } scn_opcode_e;

  typedef enum logic [2:0] {
    ELEM_INT8 = 3'd0,
    ELEM_E4M3 = 3'd1,
    ELEM_E5M2 = 3'd2,
    ELEM_E2M1 = 3'd3
  } scn_elem_fmt_e;

  typedef enum logic [1:0] {
    SCALE_NONE    = 2'd0,
    SCALE_E8M0_32 = 2'd1,
    SCALE_E4M3_16 = 2'd2
  } scn_scale_mode_e;

  typedef enum logic [3:0] {
    OUT_FP32     = 4'd0,
    OUT_INT8     = 4'd1,
    OUT_MXFP8_E4 = 4'd2,
    OUT_MXFP8_E5 = 4'd3,
    OUT_MXFP4    = 4'd4,
    OUT_NVFP4    = 4'd5
  } scn_out_fmt_e;

  // Epilogue of an output block
  typedef enum logic [1:0] {
    EPI_GEMM      = 2'd0,
    EPI_ATTN_S    = 2'd1,
    EPI_ATTN_PV   = 2'd2,
    EPI_ATTN_LAST = 2'd3
  } scn_epi_op_e;

  // VECTOR subops, as the descriptor header encodes them
  typedef enum logic [2:0] {
    VOP_ELEMENTWISE = 3'd1,
    VOP_SOFTMAX     = 3'd2,
    VOP_LAYERNORM   = 3'd3,
    VOP_DWCONV      = 3'd4
  } scn_vec_op_e;

  // --------------------------------------------------------------------------
  // Context state and faults
  // --------------------------------------------------------------------------
  typedef enum logic [2:0] {
    CTX_DISABLED  = 3'd0,
    CTX_SCRUBBING = 3'd1,
    CTX_ACTIVE    = 3'd2,
    CTX_FAULTED   = 3'd3,
    CTX_RESETTING = 3'd4
  } scn_ctx_state_e;

  typedef enum logic [3:0] {
    FAULT_NONE      = 4'd0,
    FAULT_WINDOW    = 4'd1,
    FAULT_PARTITION = 4'd2,
    FAULT_MALFORMED = 4'd3,
    FAULT_WATCHDOG  = 4'd4,
    FAULT_SLVERR    = 4'd5,
    FAULT_DECERR    = 4'd6
  } scn_fault_cause_e;

  typedef enum logic [3:0] {
    UNIT_HOST   = 4'd1,
    UNIT_CMD    = 4'd2,
    UNIT_SCHED  = 4'd3,
    UNIT_DMA    = 4'd4,
    UNIT_SPAD   = 4'd5,
    UNIT_STAGER = 4'd6,
    UNIT_ARRAY  = 4'd7,
    UNIT_VECTOR = 4'd8,
    UNIT_QUANT  = 4'd9,
    UNIT_FAULT  = 4'd10
  } scn_unit_e;

  // Malformed-descriptor detail codes, reported in the syndrome address field
  typedef enum logic [7:0] {
    MAL_OPCODE      = 8'd1,
    MAL_RESERVED    = 8'd2,
    MAL_DIMENSION   = 8'd3,
    MAL_FORMAT      = 8'd4,
    MAL_ALIGN       = 8'd5,
    MAL_EVENT       = 8'd6,
    MAL_PARTITION   = 8'd7,
    MAL_SCALE_PITCH = 8'd8,
    MAL_OVERRUN     = 8'd9,
    MAL_EVENT_OVF   = 8'd10
  } scn_malformed_e;

  typedef struct packed {
    logic [CtxW-1:0]     ctx;
    scn_fault_cause_e    cause;
    scn_unit_e           unit;
    logic [RingIdxW-1:0] desc_idx;
    logic [MemAddrW-1:0] addr;
  } scn_fault_t;

  // --------------------------------------------------------------------------
  // Configuration held by the host interface
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic                 read_en;
    logic                 write_en;
    logic [MemAddrW-13:0] base_page;
    logic [MemAddrW-13:0] limit_page;
  } scn_window_t;

  typedef struct packed {
    logic                         enable;
    logic                         high_prio;
    logic [WeightW-1:0]           weight;
    logic [NumGranules-1:0]       granule_mask;
    logic [StreamIdW-1:0]         stream_id;
    logic [31:0]                  wdog_limit;
    logic [15:0]                  tb_rate;
    logic [23:0]                  tb_depth;
    logic [31:0]                  hp_budget;
    scn_window_t [NumWindows-1:0] window;
    logic [MemAddrW-1:0]          ring_base;
    logic [3:0]                   ring_log2;
    logic [SpadAddrW-1:0]         save_base;
  } scn_ctx_cfg_t;

  typedef struct packed {
    logic [15:0] quantum;
    logic [5:0]  lp_read_tags;
    logic [4:0]  lp_write_tags;
    logic [31:0] hp_window;
  } scn_glb_cfg_t;

  localparam logic [15:0] QuantumReset = 16'd256;
  localparam logic [5:0] LpReadTagsReset = 6'd14;
  localparam logic [4:0] LpWriteTagsReset = 5'd4;
  localparam logic [31:0] HpWindowReset = 32'd100000;
  localparam logic [31:0] HpBudgetReset = 32'd50000;

  // --------------------------------------------------------------------------
  // Descriptor layout (little-endian words, word 0 at bits [31:0])
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic [7:0]        subop;
    logic [7:0]        reserved;
    logic [EventW-1:0] signal_event;
    logic [EventW-1:0] wait_event;
    logic              signal_en;
    logic              wait_en;
    logic              irq;
    logic              fence;
    scn_opcode_e       opcode;
  } scn_desc_hdr_t;

  typedef struct packed {
    logic [5:0][31:0]     reserved_w15_w10;
    logic [11:0]          reserved_w9;
    logic [SpadAddrW-1:0] spad_plane_stride;
    logic [11:0]          reserved_w8;
    logic [SpadAddrW-1:0] spad_row_stride;
    logic [31:0]          mem_plane_stride;
    logic [31:0]          mem_row_stride;
    logic [15:0]          planes;
    logic [15:0]          rows;
    logic [11:0]          reserved_w4;
    logic [19:0]          row_bytes;
    logic [11:0]          reserved_w3;
    logic [SpadAddrW-1:0] spad_addr;
    logic [15:0]          reserved_w2;
    logic [15:0]          mem_addr_hi;
    logic [31:0]          mem_addr_lo;
    scn_desc_hdr_t        hdr;
  } scn_desc_dma_t;

  typedef struct packed {
    logic [14:0]     reserved;
    logic            gelu;
    logic            relu;
    logic            col_scale_en;
    logic            bias_en;
    logic            b_kn;
    scn_out_fmt_e    out_fmt;
    scn_scale_mode_e scale_mode;
    scn_elem_fmt_e   b_fmt;
    scn_elem_fmt_e   a_fmt;
  } scn_gemm_fmt_t;

  // Word 14 is the column-scale address for INT8 and tensor scale A for
  // scale mode E4M3_16; word 15 is tensor scale B in that mode.
  typedef struct packed {
    logic [31:0]          tensor_scale_b;
    logic [31:0]          w14;
    logic [11:0]          reserved_w13;
    logic [SpadAddrW-1:0] bias_addr;
    logic [Pitch16W-1:0]  b_scale_pitch16;
    logic [Pitch16W-1:0]  a_scale_pitch16;
    logic [11:0]          reserved_w11;
    logic [SpadAddrW-1:0] out_scale_addr;
    logic [11:0]          reserved_w10;
    logic [SpadAddrW-1:0] b_scale_addr;
    logic [11:0]          reserved_w9;
    logic [SpadAddrW-1:0] a_scale_addr;
    logic [15:0]          reserved_w8;
    logic [Pitch16W-1:0]  out_pitch16;
    logic [Pitch16W-1:0]  b_pitch16;
    logic [Pitch16W-1:0]  a_pitch16;
    logic [11:0]          reserved_w6;
    logic [SpadAddrW-1:0] out_addr;
    logic [11:0]          reserved_w5;
    logic [SpadAddrW-1:0] b_addr;
    logic [11:0]          reserved_w4;
    logic [SpadAddrW-1:0] a_addr;
    logic [15:0]          reserved_w3;
    logic [DimW-1:0]      k;
    logic [DimW-1:0]      n;
    logic [DimW-1:0]      m;
    scn_gemm_fmt_t        fmt;
    scn_desc_hdr_t        hdr;
  } scn_desc_gemm_t;

  // CONV word 4 and word 5, also the DWCONV geometry of a VECTOR descriptor
  typedef struct packed {
    logic [3:0] dilation_w;
    logic [3:0] dilation_h;
    logic [3:0] stride_w;
    logic [3:0] stride_h;
    logic [7:0] kw;
    logic [7:0] kh;
  } scn_desc_kernel_t;

  typedef struct packed {
    logic [7:0] pad_right;
    logic [7:0] pad_left;
    logic [7:0] pad_bottom;
    logic [7:0] pad_top;
  } scn_desc_pad_t;

  // Scratchpad tensor word of CONV, ATTN and VECTOR: 16-byte units
  typedef struct packed {
    logic [Pitch16W-1:0] pitch16;
    logic [15:0]         addr16;
  } scn_desc_tensor_t;

  // CONV word 1 is laid out as GEMM word 1 with b_kn reserved
  typedef struct packed {
    logic [31:0]      tensor_scale_w;
    logic [31:0]      tensor_scale_in;
    logic [15:0]      col_scale_addr16;
    logic [15:0]      bias_addr16;
    scn_desc_tensor_t out_scale;
    scn_desc_tensor_t w_scale;
    scn_desc_tensor_t in_scale;
    scn_desc_tensor_t out;
    scn_desc_tensor_t weight;
    scn_desc_tensor_t in;
    logic [15:0]      in_pixel_pitch16;
    logic [15:0]      ch_pitch;
    scn_desc_pad_t    pad;
    scn_desc_kernel_t kernel;
    logic [15:0]      groups;
    logic [15:0]      oc;
    logic [15:0]      iw;
    logic [15:0]      ih;
    scn_gemm_fmt_t    fmt;
    scn_desc_hdr_t    hdr;
  } scn_desc_conv_t;

  typedef struct packed {
    logic [16:0]     reserved;
    scn_elem_fmt_e   v_fmt;
    scn_out_fmt_e    out_fmt;
    scn_scale_mode_e scale_mode;
    scn_elem_fmt_e   k_fmt;
    scn_elem_fmt_e   q_fmt;
  } scn_attn_fmt_t;

  typedef struct packed {
    logic [1:0][31:0] reserved_w15_w14;
    logic [15:0]      reserved_w13;
    logic [15:0]      scratch_addr16;
    logic [31:0]      softmax_scale;
    scn_desc_tensor_t out_scale;
    scn_desc_tensor_t v_scale;
    scn_desc_tensor_t k_scale;
    scn_desc_tensor_t q_scale;
    scn_desc_tensor_t out;
    scn_desc_tensor_t v;
    scn_desc_tensor_t k;
    scn_desc_tensor_t q;
    logic [15:0]      reserved_w3;
    logic [15:0]      d;
    logic [15:0]      lk;
    logic [15:0]      lq;
    scn_attn_fmt_t    fmt;
    scn_desc_hdr_t    hdr;
  } scn_desc_attn_t;

  typedef struct packed {
    logic [14:0] reserved_hi;
    logic        gelu;
    logic        relu;
    logic        scale_en;
    logic        bias_en;
    logic        reserved_12;
    logic [3:0]  out_fmt;
    logic [3:0]  reserved_lo;
    logic [3:0]  in_fmt;
  } scn_vec_fmt_t;

  typedef struct packed {
    logic [2:0][31:0] reserved_w15_w13;
    logic [31:0]      eps;
    logic [15:0]      in_pixel_pitch16;
    logic [15:0]      w_addr16;
    logic [15:0]      param_b_addr16;
    logic [15:0]      param_a_addr16;
    scn_desc_tensor_t out_scale;
    scn_desc_tensor_t in_scale;
    scn_desc_tensor_t out;
    scn_desc_tensor_t in;
    scn_desc_pad_t    pad;
    scn_desc_kernel_t kernel;
    logic [15:0]      reserved_w3;
    logic [15:0]      channels;
    logic [15:0]      cols;
    logic [15:0]      rows;
    scn_vec_fmt_t     fmt;
    scn_desc_hdr_t    hdr;
  } scn_desc_vec_t;

  // --------------------------------------------------------------------------
  // Command processor to DMA engine
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic [CtxW-1:0]     ctx;
    logic [MemAddrW-1:0] addr;
    logic [4:0]          beats;
  } scn_fetch_req_t;

  typedef struct packed {
    logic [CtxW-1:0]     ctx;
    logic                last;
    logic                error;
    logic [DescBits-1:0] data;
  } scn_fetch_rsp_t;

  typedef struct packed {
    logic [CtxW-1:0]      ctx;
    logic [EpochW-1:0]    epoch;
    logic                 high_prio;
    logic                 store;
    logic [RingIdxW-1:0]  desc_idx;
    logic [MemAddrW-1:0]  mem_addr;
    logic [SpadAddrW-1:0] spad_addr;
    logic [19:0]          row_bytes;
    logic [15:0]          rows;
    logic [15:0]          planes;
    logic [31:0]          mem_row_stride;
    logic [31:0]          mem_plane_stride;
    logic [SpadAddrW-1:0] spad_row_stride;
    logic [SpadAddrW-1:0] spad_plane_stride;
  } scn_dma_cmd_t;

  typedef struct packed {
    logic [CtxW-1:0]     ctx;
    logic [RingIdxW-1:0] desc_idx;
  } scn_dma_done_t;

  // --------------------------------------------------------------------------
  // Scratchpad request lane
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic [CtxW-1:0]          ctx;
    logic                     high_prio;
    logic                     write;
    logic [SpadWordAddrW-1:0] word_addr;
    logic [SpadWordBits-1:0]  wdata;
  } scn_spad_req_t;

  // --------------------------------------------------------------------------
  // Attention state of an output block
  // --------------------------------------------------------------------------
  // scratch_addr is the byte address of the job's scratch area. o_addr and
  // o_pitch16 locate row 0 of the resident FP32 output block for the tile's
  // 32 columns of D. keys_valid is L, the keys of the key tile (1 to 32).
  typedef struct packed {
    scn_epi_op_e          op;
    logic                 first_key;
    logic [5:0]           keys_valid;
    logic [Fp32W-1:0]     softmax_scale;
    logic [SpadAddrW-1:0] scratch_addr;
    logic [SpadAddrW-1:0] o_addr;
    logic [Pitch16W-1:0]  o_pitch16;
  } scn_attn_info_t;

  // --------------------------------------------------------------------------
  // Output block description, carried with every drained row
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic [CtxW-1:0]      ctx;
    logic [EpochW-1:0]    epoch;
    logic                 high_prio;
    logic                 save;
    logic                 int_acc;
    logic [JobIdW-1:0]    job_id;
    logic                 last_block;
    scn_out_fmt_e         out_fmt;
    logic                 bias_en;
    logic                 col_scale_en;
    logic                 relu;
    logic                 gelu;
    logic [5:0]           m_valid;
    logic [5:0]           n_valid;
    logic [SpadAddrW-1:0] out_addr;
    logic [Pitch16W-1:0]  out_pitch16;
    logic [SpadAddrW-1:0] out_scale_addr;
    logic [SpadAddrW-1:0] bias_addr;
    logic [SpadAddrW-1:0] col_scale_addr;
    scn_attn_info_t       attn;
    // Pitch of the output scale runs, used by output format 5 for its
    // second run of 16-column scales
    logic [Pitch16W-1:0]  out_scale_pitch16;
  } scn_blk_info_t;

  typedef struct packed {
    scn_blk_info_t                   info;
    logic [4:0]                      row;
    logic                            last_row;
    logic [ArrayCols-1:0][Fp32W-1:0] data;
  } scn_acc_row_t;

  // --------------------------------------------------------------------------
  // Convolution window geometry, shared by im2col and DWCONV
  // --------------------------------------------------------------------------
  // oy_first and ox_first give the output pixel of tile row 0. Later rows
  // step through the output image in raster order, so no unit divides.
  typedef struct packed {
    logic [DimW-1:0]     ih;
    logic [DimW-1:0]     iw;
    logic [DimW-1:0]     ow;
    logic [7:0]          kh;
    logic [7:0]          kw;
    logic [3:0]          stride_h;
    logic [3:0]          stride_w;
    logic [3:0]          dilation_h;
    logic [3:0]          dilation_w;
    logic [7:0]          pad_top;
    logic [7:0]          pad_left;
    logic [Pitch16W-1:0] row_pitch16;
    logic [Pitch16W-1:0] pixel_pitch16;
    logic [DimW-1:0]     oy_first;
    logic [DimW-1:0]     ox_first;
  } scn_conv_geom_t;

  // --------------------------------------------------------------------------
  // Tile command, command processor to operand stager
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic [CtxW-1:0]      ctx;
    logic [EpochW-1:0]    epoch;
    logic                 high_prio;
    scn_elem_fmt_e        a_fmt;
    scn_elem_fmt_e        b_fmt;
    scn_scale_mode_e      scale_mode;
    logic                 b_kn;
    logic [SpadAddrW-1:0] a_addr;
    logic [Pitch16W-1:0]  a_pitch16;
    logic [SpadAddrW-1:0] b_addr;
    logic [Pitch16W-1:0]  b_pitch16;
    logic [TileKW-1:0]    k_len;
    logic [SpadAddrW-1:0] a_scale_addr;
    logic [Pitch16W-1:0]  a_scale_pitch16;
    logic [SpadAddrW-1:0] b_scale_addr;
    logic [Pitch16W-1:0]  b_scale_pitch16;
    logic [31:0]          tensor_scale_a;
    logic [31:0]          tensor_scale_b;
    logic                 first_k;
    logic                 last_k;
    logic [SpadAddrW-1:0] save_addr;
    logic                 conv;
    scn_conv_geom_t       geom;
    logic [DimW-1:0]      ch_pitch;
    logic [7:0]           ky_first;
    logic [7:0]           kx_first;
    logic [DimW-1:0]      c_first;
    scn_blk_info_t        blk;
  } scn_tile_cmd_t;

  // --------------------------------------------------------------------------
  // Vector job tile, command processor to vector unit
  // --------------------------------------------------------------------------
  // A tile is 32 rows (DWCONV: 32 output pixels) by one run of 32 lanes.
  // in_addr, in_scale_addr, param_a_addr and param_b_addr already point at
  // the tile's first row and run. The output side, context and job are in
  // blk, as for an array block.
  typedef struct packed {
    scn_vec_op_e          op;
    logic [3:0]           in_fmt;
    logic [SpadAddrW-1:0] in_addr;
    logic [Pitch16W-1:0]  in_pitch16;
    logic [SpadAddrW-1:0] in_scale_addr;
    logic [Pitch16W-1:0]  in_scale_pitch16;
    logic [5:0]           cols_valid;
    logic [SpadAddrW-1:0] param_a_addr;
    logic [SpadAddrW-1:0] param_b_addr;
    logic                 scale_en;
    logic [Fp32W-1:0]     eps;
    scn_conv_geom_t       geom;
    logic [SpadAddrW-1:0] w_addr;
    logic [DimW-1:0]      channel_pitch;
    scn_blk_info_t        blk;
  } scn_vec_cmd_t;

  // Four-lane chunk of a SOFTMAX or LAYERNORM row inside the vector unit.
  // chunk k holds lanes 4k to 4k+3, and lanes at or past count are excluded.
  typedef struct packed {
    logic             valid;
    logic [2:0]       chunk;
    logic [4:0]       row;
    logic             last_row;
    logic [5:0]       count;
    logic [Fp32W-1:0] eps;
  } scn_vec_chunk_tag_t;

  // --------------------------------------------------------------------------
  // Operand lanes, stager to array edge
  // --------------------------------------------------------------------------
  // data holds one 8-bit element in [7:0] or four E2M1 nibbles, element j
  // in bits [4j+3:4j].
  // boundary marks the first wavefront of a block. restore then loads the
  // accumulators from the shadow chain instead of zero.
  typedef struct packed {
    logic            valid;
    logic            span_start;
    logic            half_start;
    logic            boundary;
    logic            restore;
    scn_elem_fmt_e   fmt;
    scn_scale_mode_e scale_mode;
    logic [15:0]     data;
    logic [7:0]      scale;
  } scn_a_lane_t;

  // B lanes carry the block scale already multiplied by both tensor scales
  // in scale mode E4M3_16, as an exact 52-bit significand and exponent.
  typedef struct packed {
    logic            valid;
    logic            span_start;
    logic            half_start;
    logic            boundary;
    scn_elem_fmt_e   fmt;
    scn_scale_mode_e scale_mode;
    logic [15:0]     data;
    logic [7:0]      scale;
    logic            scale_nan;
    logic            scale_sign;
    logic [10:0]     scale_exp;
    logic [51:0]     scale_sig;
  } scn_b_lane_t;

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------
  function automatic logic [SpadBankW-1:0] spad_bank(input logic [SpadWordAddrW-1:0] word_addr);
    return word_addr[4:0] ^ word_addr[9:5];
  endfunction

  function automatic logic [SpadRowW-1:0] spad_row(input logic [SpadWordAddrW-1:0] word_addr);
    return word_addr[15:5];
  endfunction

  function automatic logic [GranuleW-1:0] spad_granule(input logic [SpadWordAddrW-1:0] word_addr);
    return word_addr[15:11];
  endfunction

endpackage
