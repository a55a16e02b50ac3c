// ============================================================================
// scn_cmd_decode.sv
// Descriptor check and compute job range pipeline
// ============================================================================

module scn_cmd_decode
  import scn_pkg::*;
  import scn_cmd_pkg::*;
(
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  scn_ctx_cfg_t       [  NumCtx-1:0]               host_all_ctx_cfg,
    input  logic               [  NumCtx-1:0]               ctx_decode_check_req,
    input  logic               [  NumCtx-1:0][RingPtrW-1:0] ctx_decode_check_ptr,
    input  logic               [  NumCtx-1:0]               ctx_decode_load_req,
    input  logic               [  NumCtx-1:0][RingPtrW-1:0] ctx_decode_load_ptr,
    input  scn_cmd_job_entry_t [  NumCtx-1:0][JobSlots-1:0] ctx_decode_job_table,
    output logic               [  NumCtx-1:0]               decode_ctx_check_gnt,
    output logic               [  NumCtx-1:0]               decode_ctx_load_gnt,
    output logic                                            decode_ram_read_req,
    output logic               [RamAddrW-1:0]               decode_ram_read_addr,
    input  logic                                            ram_decode_read_gnt,
    input  logic               [DescBits-1:0]               ram_decode_rdata,
    output logic                                            decode_ctx_result_valid,
    output logic               [    CtxW-1:0]               decode_ctx_result_ctx,
    output logic                                            decode_ctx_result_load,
    output logic               [RingPtrW-1:0]               decode_ctx_result_ptr,
    output logic                                            decode_ctx_result_pass,
    output scn_malformed_e                                  decode_ctx_result_code,
    output scn_cmd_job_load_t                               decode_ctx_result_job
);

  // --------------------------------------------------------------------------
  // Range slots
  // --------------------------------------------------------------------------

  localparam int unsigned Ranges = 8;
  localparam int unsigned RangeA = 0;
  localparam int unsigned RangeB = 1;
  localparam int unsigned RangeC = 2;
  localparam int unsigned RangeAs = 3;
  localparam int unsigned RangeBs = 4;
  localparam int unsigned RangeCs = 5;
  localparam int unsigned RangeBias = 6;
  localparam int unsigned RangeCol = 7;
  localparam int unsigned ProductW = 2 * WordW;
  localparam int unsigned SumW = ProductW + 2;
  localparam logic [Ranges-1:0] InputRanges = Ranges'((1 << RangeA) | (1 << RangeB)
      | (1 << RangeAs) | (1 << RangeBs) | (1 << RangeBias) | (1 << RangeCol));

  typedef struct packed {
    logic                 valid;
    logic [CtxW-1:0]      ctx;
    logic                 load;
    logic [RingPtrW-1:0]  ptr;
    logic                 dma;
    scn_malformed_e       code;
    logic                 scale_check;
    logic [TileIdxW-1:0]  m_last;
    logic [TileIdxW-1:0]  n_last;
    logic [KTileIdxW-1:0] k_last;
  } stage_t;

  // --------------------------------------------------------------------------
  // Selection
  // --------------------------------------------------------------------------

  logic [  NumCtx-1:0] arb_req;
  logic [  NumCtx-1:0] arb_grant;
  logic [    CtxW-1:0] arb_index;
  logic                arb_valid;
  logic                select;
  logic                sel_valid_q;
  logic [    CtxW-1:0] sel_ctx_q;
  logic                sel_load_q;
  logic [RingPtrW-1:0] sel_ptr_q;

  assign arb_req = ctx_decode_check_req | ctx_decode_load_req;
  assign select  = arb_valid && (!sel_valid_q || ram_decode_read_gnt);

  scn_rr_arb #(
      .N(NumCtx)
  ) u_decode_arb (
      .clk         (clk),
      .rst_n       (rst_n),
      .req         (arb_req),
      .grant_accept(select),
      .grant       (arb_grant),
      .grant_index (arb_index),
      .grant_valid (arb_valid)
  );

  assign decode_ctx_load_gnt  = select ? (arb_grant & ctx_decode_load_req) : '0;
  assign decode_ctx_check_gnt = select ? (arb_grant & ~ctx_decode_load_req) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_valid_q <= 1'b0;
      sel_ctx_q   <= '0;
      sel_load_q  <= 1'b0;
      sel_ptr_q   <= '0;
    end else begin
      if (select) begin
        sel_valid_q <= 1'b1;
        sel_ctx_q <= arb_index;
        sel_load_q <= ctx_decode_load_req[arb_index];
        sel_ptr_q   <= ctx_decode_load_req[arb_index] ? ctx_decode_load_ptr[arb_index]
                                                      : ctx_decode_check_ptr[arb_index];
      end else if (ram_decode_read_gnt) begin
        sel_valid_q <= 1'b0;
      end
    end
  end

  assign decode_ram_read_req  = sel_valid_q;
  assign decode_ram_read_addr = {sel_ctx_q, sel_ptr_q[SlotW-1:0]};

  /* verilator lint_off UNUSEDSIGNAL */
  stage_t p1_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_q <= '0;
    end else begin
      p1_q.valid <= sel_valid_q && ram_decode_read_gnt;
      if (sel_valid_q && ram_decode_read_gnt) begin
        p1_q.ctx  <= sel_ctx_q;
        p1_q.load <= sel_load_q;
        p1_q.ptr  <= sel_ptr_q;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stage 1: field checks and multiplier operands
  // --------------------------------------------------------------------------

  scn_desc_gemm_t       gemm;
  /* verilator lint_off UNUSEDSIGNAL */
  scn_desc_dma_t        dma;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */
  scn_desc_hdr_t        hdr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           [3:0] opcode;
  logic           [2:0] a_fmt;
  logic           [2:0] b_fmt;
  logic           [1:0] scale_mode;
  logic           [3:0] out_fmt;

  assign gemm       = scn_desc_gemm_t'(ram_decode_rdata);
  assign dma        = scn_desc_dma_t'(ram_decode_rdata);
  assign hdr        = gemm.hdr;
  assign opcode     = hdr.opcode;
  assign a_fmt      = gemm.fmt.a_fmt;
  assign b_fmt      = gemm.fmt.b_fmt;
  assign scale_mode = gemm.fmt.scale_mode;
  assign out_fmt    = gemm.fmt.out_fmt;

  logic is_dma;
  logic is_gemm;
  logic bad_opcode;
  logic has_scales;
  logic out_scales;
  logic reserved_fail;
  logic dimension_fail;
  logic format_ok;
  logic align_fail;
  logic int8_pair;
  logic fp8_pair;
  logic fp4_pair;
  logic a_e2m1;
  logic b_e2m1;

  assign is_dma = opcode == OP_DMA_LOAD || opcode == OP_DMA_STORE;
  assign is_gemm = opcode == OP_GEMM;
  assign bad_opcode = opcode > OP_GEMM;
  assign has_scales = scale_mode != SCALE_NONE;
  assign out_scales = out_fmt >= OUT_MXFP8_E4;
  assign a_e2m1 = a_fmt == ELEM_E2M1;
  assign b_e2m1 = b_fmt == ELEM_E2M1;

  assign int8_pair = a_fmt == ELEM_INT8 && b_fmt == ELEM_INT8 && scale_mode == SCALE_NONE;
  assign fp8_pair  = (a_fmt == ELEM_E4M3 || a_fmt == ELEM_E5M2)
                   && (b_fmt == ELEM_E4M3 || b_fmt == ELEM_E5M2) && scale_mode == SCALE_E8M0_32;
  assign fp4_pair  = a_e2m1 && b_e2m1
                   && (scale_mode == SCALE_E8M0_32 || scale_mode == SCALE_E4M3_16);
  assign format_ok = (int8_pair || fp8_pair || fp4_pair) && out_fmt <= OUT_NVFP4
                   && (!gemm.fmt.col_scale_en || int8_pair);

  always_comb begin
    reserved_fail = |hdr.reserved || |hdr.subop;
    if (is_dma) begin
      reserved_fail = reserved_fail || |dma.reserved_w15_w10 || |dma.reserved_w9
                    || |dma.reserved_w8 || |dma.reserved_w4 || |dma.reserved_w3
                    || |dma.reserved_w2;
    end
    if (is_gemm) begin
      reserved_fail = reserved_fail || |gemm.fmt.reserved || |gemm.reserved_w3
                    || |gemm.reserved_w4 || |gemm.reserved_w5 || |gemm.reserved_w6
                    || |gemm.reserved_w8 || |gemm.reserved_w9 || |gemm.reserved_w10
                    || |gemm.reserved_w11 || |gemm.reserved_w13
                    || (scale_mode != SCALE_E4M3_16 && |gemm.tensor_scale_b)
                    || (scale_mode != SCALE_E4M3_16 && gemm.fmt.col_scale_en
                        && |gemm.w14[31:SpadAddrW]);
    end

    dimension_fail = 1'b0;
    if (is_dma) begin
      dimension_fail = dma.row_bytes == '0 || dma.rows == '0 || dma.planes == '0;
    end
    if (is_gemm) begin
      dimension_fail = gemm.m == '0 || gemm.n == '0 || gemm.k == '0;
    end

    align_fail = 1'b0;
    if (is_dma) begin
      align_fail = |dma.spad_addr[3:0] || |dma.spad_row_stride[3:0] || |dma.spad_plane_stride[3:0];
    end
    if (is_gemm) begin
      align_fail = |gemm.a_addr[3:0] || |gemm.b_addr[3:0] || |gemm.out_addr[3:0]
                 || (has_scales && (|gemm.a_scale_addr[3:0] || |gemm.b_scale_addr[3:0]))
                 || (out_scales && |gemm.out_scale_addr[3:0])
                 || (gemm.fmt.bias_en && |gemm.bias_addr[3:0])
                 || (gemm.fmt.col_scale_en && |gemm.w14[3:0]);
    end
  end

  // Extents are kept minus one, so ceilings become plain shifts of dim - 1
  logic [    DimW-1:0] m_m1;
  logic [    DimW-1:0] n_m1;
  logic [    DimW-1:0] k_m1;
  logic [TileIdxW-1:0] mt_m1;
  logic [TileIdxW-1:0] nt_m1;
  logic [    DimW-1:0] rows_m1;
  logic [    DimW-1:0] planes_m1;
  logic [   WordW-1:0] row_words_m1;
  logic [    DimW-1:0] k_blocks_m1;
  logic [   WordW-1:0] a_k_words_m1;
  logic [   WordW-1:0] b_k_words_m1;
  logic [   WordW-1:0] b_n_words_m1;
  logic [   WordW-1:0] out_words_m1;
  logic [   WordW-1:0] out_blocks_m1;
  logic [        19:0] row_bytes_m1;

  assign m_m1          = gemm.m - DimW'(1);
  assign n_m1          = gemm.n - DimW'(1);
  assign k_m1          = gemm.k - DimW'(1);
  assign mt_m1         = TileIdxW'(m_m1 >> 5);
  assign nt_m1         = TileIdxW'(n_m1 >> 5);
  assign rows_m1       = dma.rows - DimW'(1);
  assign planes_m1     = dma.planes - DimW'(1);
  assign row_bytes_m1  = dma.row_bytes - 20'd1;
  assign row_words_m1  = WordW'(row_bytes_m1 >> 4);
  assign k_blocks_m1   = (scale_mode == SCALE_E4M3_16) ? (k_m1 >> 4) : (k_m1 >> 5);
  assign a_k_words_m1  = a_e2m1 ? (k_m1 >> 5) : (k_m1 >> 4);
  assign b_k_words_m1  = b_e2m1 ? (k_m1 >> 5) : (k_m1 >> 4);
  assign b_n_words_m1  = b_e2m1 ? (n_m1 >> 5) : (n_m1 >> 4);
  assign out_blocks_m1 = (out_fmt == OUT_NVFP4) ? WordW'({nt_m1, 1'b1}) : WordW'(nt_m1);

  always_comb begin
    case (out_fmt)
      OUT_FP32:             out_words_m1 = WordW'({nt_m1, 3'b111});
      OUT_MXFP4, OUT_NVFP4: out_words_m1 = WordW'(nt_m1);
      default:              out_words_m1 = WordW'({nt_m1, 1'b1});
    endcase
  end

  logic           [Ranges-1:0]            s1_used;
  logic           [Ranges-1:0][WordW-1:0] s1_lo;
  logic           [Ranges-1:0][WordW-1:0] s1_x;
  logic           [Ranges-1:0][WordW-1:0] s1_y;
  logic           [Ranges-1:0][WordW-1:0] s1_ext;
  scn_malformed_e                         s1_code;

  always_comb begin
    s1_used = '0;
    s1_lo   = '0;
    s1_x    = '0;
    s1_y    = '0;
    s1_ext  = '0;

    if (is_dma) begin
      s1_used[RangeA] = 1'b1;
      s1_lo[RangeA]   = dma.spad_addr[SpadAddrW-1:4];
      s1_x[RangeA]    = planes_m1;
      s1_y[RangeA]    = dma.spad_plane_stride[SpadAddrW-1:4];
      s1_ext[RangeA]  = row_words_m1;
      s1_x[RangeB]    = rows_m1;
      s1_y[RangeB]    = dma.spad_row_stride[SpadAddrW-1:4];
    end

    if (is_gemm) begin
      s1_used[RangeA]    = 1'b1;
      s1_lo[RangeA]      = gemm.a_addr[SpadAddrW-1:4];
      s1_x[RangeA]       = m_m1;
      s1_y[RangeA]       = gemm.a_pitch16;
      s1_ext[RangeA]     = a_k_words_m1;

      s1_used[RangeB]    = 1'b1;
      s1_lo[RangeB]      = gemm.b_addr[SpadAddrW-1:4];
      s1_x[RangeB]       = gemm.fmt.b_kn ? k_m1 : n_m1;
      s1_y[RangeB]       = gemm.b_pitch16;
      s1_ext[RangeB]     = gemm.fmt.b_kn ? b_n_words_m1 : b_k_words_m1;

      s1_used[RangeC]    = 1'b1;
      s1_lo[RangeC]      = gemm.out_addr[SpadAddrW-1:4];
      s1_x[RangeC]       = m_m1;
      s1_y[RangeC]       = gemm.out_pitch16;
      s1_ext[RangeC]     = out_words_m1;

      s1_used[RangeAs]   = has_scales;
      s1_lo[RangeAs]     = gemm.a_scale_addr[SpadAddrW-1:4];
      s1_x[RangeAs]      = k_blocks_m1;
      s1_y[RangeAs]      = gemm.a_scale_pitch16;
      s1_ext[RangeAs]    = WordW'({mt_m1, 1'b1});

      s1_used[RangeBs]   = has_scales;
      s1_lo[RangeBs]     = gemm.b_scale_addr[SpadAddrW-1:4];
      s1_x[RangeBs]      = k_blocks_m1;
      s1_y[RangeBs]      = gemm.b_scale_pitch16;
      s1_ext[RangeBs]    = WordW'({nt_m1, 1'b1});

      s1_used[RangeCs]   = out_scales;
      s1_lo[RangeCs]     = gemm.out_scale_addr[SpadAddrW-1:4];
      s1_x[RangeCs]      = out_blocks_m1;
      s1_y[RangeCs]      = gemm.a_scale_pitch16;
      s1_ext[RangeCs]    = WordW'({mt_m1, 1'b1});

      s1_used[RangeBias] = gemm.fmt.bias_en;
      s1_lo[RangeBias]   = gemm.bias_addr[SpadAddrW-1:4];
      s1_ext[RangeBias]  = WordW'({nt_m1, 3'b111});

      s1_used[RangeCol]  = gemm.fmt.col_scale_en;
      s1_lo[RangeCol]    = gemm.w14[SpadAddrW-1:4];
      s1_ext[RangeCol]   = WordW'({nt_m1, 3'b111});
    end

    s1_code = scn_malformed_e'(8'd0);
    if (bad_opcode) begin
      s1_code = MAL_OPCODE;
    end else if (reserved_fail) begin
      s1_code = MAL_RESERVED;
    end else if (dimension_fail) begin
      s1_code = MAL_DIMENSION;
    end else if (is_gemm && !format_ok) begin
      s1_code = MAL_FORMAT;
    end else if (align_fail) begin
      s1_code = MAL_ALIGN;
    end
  end

  stage_t                         p2_q;
  logic   [Ranges-1:0]            p2_used_q;
  logic   [Ranges-1:0][WordW-1:0] p2_lo_q;
  logic   [Ranges-1:0][WordW-1:0] p2_x_q;
  logic   [Ranges-1:0][WordW-1:0] p2_y_q;
  logic   [Ranges-1:0][WordW-1:0] p2_ext_q;
  logic   [ WordW-1:0]            p2_a_pitch_q;
  logic   [ WordW-1:0]            p2_b_pitch_q;
  logic                           p2_b_scaled_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p2_q <= '0;
    end else begin
      p2_q.valid <= p1_q.valid;
      if (p1_q.valid) begin
        p2_q.ctx         <= p1_q.ctx;
        p2_q.load        <= p1_q.load;
        p2_q.ptr         <= p1_q.ptr;
        p2_q.dma         <= is_dma;
        p2_q.code        <= s1_code;
        p2_q.scale_check <= is_gemm && (has_scales || out_scales);
        p2_q.m_last      <= mt_m1;
        p2_q.n_last      <= nt_m1;
        p2_q.k_last      <= KTileIdxW'(a_e2m1 ? (k_m1 >> 9) : (k_m1 >> 8));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (p1_q.valid) begin
      p2_used_q     <= s1_used;
      p2_lo_q       <= s1_lo;
      p2_x_q        <= s1_x;
      p2_y_q        <= s1_y;
      p2_ext_q      <= s1_ext;
      p2_a_pitch_q  <= gemm.a_scale_pitch16;
      p2_b_pitch_q  <= gemm.b_scale_pitch16;
      p2_b_scaled_q <= is_gemm && has_scales;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 2: multiplies and scale pitch
  // --------------------------------------------------------------------------

  stage_t                            p3_q;
  logic   [Ranges-1:0]               p3_used_q;
  logic   [Ranges-1:0][   WordW-1:0] p3_lo_q;
  logic   [Ranges-1:0][ProductW-1:0] p3_prod_q;
  logic   [Ranges-1:0][   WordW-1:0] p3_ext_q;
  logic                              p3_pitch_fail_q;
  logic                              pitch_fail;

  // Pitch in words must reach twice the 32-row tile count, which is the
  // extent of the padded scale run minus one plus one
  assign pitch_fail = (p2_q.scale_check && p2_a_pitch_q <= WordW'({p2_q.m_last, 1'b1}))
                    || (p2_b_scaled_q && p2_b_pitch_q <= WordW'({p2_q.n_last, 1'b1}));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p3_q <= '0;
    end else begin
      p3_q.valid <= p2_q.valid;
      if (p2_q.valid) begin
        p3_q <= p2_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (p2_q.valid) begin
      p3_used_q       <= p2_used_q;
      p3_lo_q         <= p2_lo_q;
      p3_ext_q        <= p2_ext_q;
      p3_pitch_fail_q <= pitch_fail;
      for (int r = 0; r < Ranges; r++) begin
        p3_prod_q[r] <= p2_x_q[r] * p2_y_q[r];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stage 3: first add
  // --------------------------------------------------------------------------

  stage_t                         p4_q;
  logic   [Ranges-1:0]            p4_used_q;
  logic   [Ranges-1:0][WordW-1:0] p4_lo_q;
  logic   [Ranges-1:0][ SumW-1:0] p4_sum_q;
  logic   [Ranges-1:0][ SumW-1:0] p4_rest_q;
  logic                           p4_pitch_fail_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p4_q <= '0;
    end else begin
      p4_q.valid <= p3_q.valid;
      if (p3_q.valid) begin
        p4_q <= p3_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (p3_q.valid) begin
      p4_used_q       <= p3_used_q;
      p4_lo_q         <= p3_lo_q;
      p4_pitch_fail_q <= p3_pitch_fail_q;
      for (int r = 0; r < Ranges; r++) begin
        p4_sum_q[r]  <= SumW'(p3_lo_q[r]) + SumW'(p3_prod_q[r]);
        p4_rest_q[r] <= SumW'(p3_ext_q[r]);
      end
      // The row stride product of a DMA descriptor rides in range B
      if (p3_q.dma) begin
        p4_rest_q[RangeA] <= SumW'(p3_ext_q[RangeA]) + SumW'(p3_prod_q[RangeB]);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stage 4: range end
  // --------------------------------------------------------------------------

  stage_t                         p5_q;
  logic   [Ranges-1:0]            p5_used_q;
  logic   [Ranges-1:0][WordW-1:0] p5_lo_q;
  logic   [Ranges-1:0][ SumW-1:0] p5_hi_q;
  logic                           p5_pitch_fail_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p5_q <= '0;
    end else begin
      p5_q.valid <= p4_q.valid;
      if (p4_q.valid) begin
        p5_q <= p4_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (p4_q.valid) begin
      p5_used_q       <= p4_used_q;
      p5_lo_q         <= p4_lo_q;
      p5_pitch_fail_q <= p4_pitch_fail_q;
      for (int r = 0; r < Ranges; r++) begin
        p5_hi_q[r] <= p4_sum_q[r] + p4_rest_q[r];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stage 5: partition and overlap
  // --------------------------------------------------------------------------

  logic               [NumGranules-1:0] granule_mask;
  logic               [     Ranges-1:0] range_fail;
  logic               [   JobSlots-1:0] block_mask;
  scn_cmd_job_entry_t [   JobSlots-1:0] job_table;

  assign granule_mask = host_all_ctx_cfg[p5_q.ctx].granule_mask;
  assign job_table    = ctx_decode_job_table[p5_q.ctx];

  always_comb begin
    for (int r = 0; r < Ranges; r++) begin
      logic [   GranuleW-1:0] first;
      logic [   GranuleW-1:0] last;
      logic [NumGranules-1:0] touched;
      logic                   overflow;
      first         = p5_lo_q[r][WordW-1:WordW-GranuleW];
      last          = p5_hi_q[r][WordW-1:WordW-GranuleW];
      overflow      = |p5_hi_q[r][SumW-1:WordW];
      touched       = ({NumGranules{1'b1}} << first) & ({NumGranules{1'b1}} >> (5'd31 - last));
      range_fail[r] = p5_used_q[r] && (overflow || |(touched & ~granule_mask));
    end

    for (int e = 0; e < JobSlots; e++) begin
      block_mask[e] = 1'b0;
      for (int r = 0; r < Ranges; r++) begin
        if (InputRanges[r] && p5_used_q[r] && job_table[e].valid) begin
          if (p5_lo_q[r] <= job_table[e].out_range.hi
              && job_table[e].out_range.lo <= p5_hi_q[r][WordW-1:0]) begin
            block_mask[e] = 1'b1;
          end
          if (job_table[e].scale_valid && p5_lo_q[r] <= job_table[e].scale_range.hi
              && job_table[e].scale_range.lo <= p5_hi_q[r][WordW-1:0]) begin
            block_mask[e] = 1'b1;
          end
        end
      end
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  stage_t            p6_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic              p6_partition_fail_q;
  logic              p6_pitch_fail_q;
  scn_cmd_job_load_t p6_job_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p6_q <= '0;
    end else begin
      p6_q.valid <= p5_q.valid;
      if (p5_q.valid) begin
        p6_q <= p5_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (p5_q.valid) begin
      p6_partition_fail_q     <= |range_fail;
      p6_pitch_fail_q         <= p5_pitch_fail_q;
      p6_job_q.m_last         <= p5_q.m_last;
      p6_job_q.n_last         <= p5_q.n_last;
      p6_job_q.k_last         <= p5_q.k_last;
      p6_job_q.out_range.lo   <= p5_lo_q[RangeC];
      p6_job_q.out_range.hi   <= p5_hi_q[RangeC][WordW-1:0];
      p6_job_q.scale_valid    <= p5_used_q[RangeCs];
      p6_job_q.scale_range.lo <= p5_lo_q[RangeCs];
      p6_job_q.scale_range.hi <= p5_hi_q[RangeCs][WordW-1:0];
      p6_job_q.block_mask     <= block_mask;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 6: result
  // --------------------------------------------------------------------------

  scn_malformed_e result_code;

  always_comb begin
    result_code = p6_q.code;
    if (result_code == scn_malformed_e'(8'd0)) begin
      if (p6_partition_fail_q) begin
        result_code = MAL_PARTITION;
      end else if (p6_pitch_fail_q) begin
        result_code = MAL_SCALE_PITCH;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decode_ctx_result_valid <= 1'b0;
      decode_ctx_result_ctx   <= '0;
      decode_ctx_result_load  <= 1'b0;
      decode_ctx_result_ptr   <= '0;
      decode_ctx_result_pass  <= 1'b0;
      decode_ctx_result_code  <= scn_malformed_e'(8'd0);
      decode_ctx_result_job   <= '0;
    end else begin
      decode_ctx_result_valid <= p6_q.valid;
      if (p6_q.valid) begin
        decode_ctx_result_ctx  <= p6_q.ctx;
        decode_ctx_result_load <= p6_q.load;
        decode_ctx_result_ptr  <= p6_q.ptr;
        decode_ctx_result_pass <= p6_q.load || result_code == scn_malformed_e'(8'd0);
        decode_ctx_result_code <= result_code;
        decode_ctx_result_job  <= p6_job_q;
      end
    end
  end

endmodule
