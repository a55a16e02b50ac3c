// ============================================================================
// scn_cmd_ranges.sv
// Scratchpad ranges, scale pitches and job shape per opcode
// ============================================================================

module scn_cmd_ranges
  import scn_pkg::*;
  import scn_cmd_pkg::*;
#(
    parameter int unsigned Ranges = 9,
    parameter int unsigned XW     = 32,
    parameter int unsigned ExtW   = 34
) (
    input  logic              [DescBits-1:0]            desc_raw,
    input  logic                                        range_is_dma,
    input  logic                                        range_is_compute,
    input  scn_cmd_kind_e                               range_kind,
    input  logic              [    DimW-1:0]            range_m_count,
    input  logic              [        31:0]            range_k_full,
    input  logic              [        31:0]            range_gchp,
    input  logic              [        31:0]            range_gocp,
    input  logic              [        31:0]            range_weight_rows_m1,
    input  logic              [        31:0]            range_ihiw,
    input  logic              [        15:0]            range_khkw,
    input  logic              [    DimW-1:0]            range_ocp,
    input  logic              [    DimW-1:0]            range_ow,
    input  logic              [         5:0]            range_ox_step,
    input  logic              [         5:0]            range_oy_step,
    input  logic              [         5:0]            range_c_step32,
    input  logic              [         1:0][      5:0] range_kx_step,
    input  logic              [         1:0][      5:0] range_ky_step,
    output logic              [  Ranges-1:0]            range_used,
    output logic              [  Ranges-1:0]            range_input,
    output logic              [  Ranges-1:0][WordW-1:0] range_lo,
    output logic              [  Ranges-1:0][   XW-1:0] range_x1,
    output logic              [  Ranges-1:0][WordW-1:0] range_y1,
    output logic              [  Ranges-1:0][   XW-1:0] range_x2,
    output logic              [  Ranges-1:0][WordW-1:0] range_y2,
    output logic              [  Ranges-1:0][ ExtW-1:0] range_ext,
    output logic                                        range_pitch_fail,
    output scn_cmd_job_load_t                           range_job
);

  localparam int unsigned SlotA = 0;
  localparam int unsigned SlotB = 1;
  localparam int unsigned SlotC = 2;
  localparam int unsigned SlotAs = 3;
  localparam int unsigned SlotBs = 4;
  localparam int unsigned SlotCs = 5;
  localparam int unsigned SlotBias = 6;
  localparam int unsigned SlotCol = 7;
  localparam int unsigned SlotAux = 8;

  // --------------------------------------------------------------------------
  // Views
  // --------------------------------------------------------------------------

  /* verilator lint_off UNUSEDSIGNAL */
  scn_desc_dma_t  dma;
  scn_desc_gemm_t gemm;
  scn_desc_conv_t conv;
  scn_desc_attn_t attn;
  scn_desc_vec_t  vec;
  /* verilator lint_on UNUSEDSIGNAL */

  assign dma  = scn_desc_dma_t'(desc_raw);
  assign gemm = scn_desc_gemm_t'(desc_raw);
  assign conv = scn_desc_conv_t'(desc_raw);
  assign attn = scn_desc_attn_t'(desc_raw);
  assign vec  = scn_desc_vec_t'(desc_raw);

  // Output row words of 32 lanes in a format, minus one
  function automatic logic [ExtW-1:0] out_words_m1(input logic [3:0] fmt,
                                                   input logic [TileIdxW-1:0] runs_m1);
    case (fmt)
      4'(OUT_FP32):                 return ExtW'({runs_m1, 3'b111});
      4'(OUT_MXFP4), 4'(OUT_NVFP4): return ExtW'(runs_m1);
      default:                      return ExtW'({runs_m1, 1'b1});
    endcase
  endfunction

  // --------------------------------------------------------------------------
  // GEMM and DMA
  // --------------------------------------------------------------------------

  logic [    DimW-1:0] g_m_m1;
  logic [    DimW-1:0] g_n_m1;
  logic [    DimW-1:0] g_k_m1;
  logic [TileIdxW-1:0] g_mt_m1;
  logic [TileIdxW-1:0] g_nt_m1;
  logic [    DimW-1:0] g_k_blocks_m1;
  logic                g_a_e2m1;
  logic                g_b_e2m1;
  logic                g_scaled;
  logic                g_out_scaled;

  assign g_m_m1        = gemm.m - DimW'(1);
  assign g_n_m1        = gemm.n - DimW'(1);
  assign g_k_m1        = gemm.k - DimW'(1);
  assign g_mt_m1       = TileIdxW'(g_m_m1 >> 5);
  assign g_nt_m1       = TileIdxW'(g_n_m1 >> 5);
  assign g_a_e2m1      = gemm.fmt.a_fmt == ELEM_E2M1;
  assign g_b_e2m1      = gemm.fmt.b_fmt == ELEM_E2M1;
  assign g_scaled      = gemm.fmt.scale_mode != SCALE_NONE;
  assign g_out_scaled  = gemm.fmt.out_fmt >= OUT_MXFP8_E4;
  assign g_k_blocks_m1 = (gemm.fmt.scale_mode == SCALE_E4M3_16) ? (g_k_m1 >> 4) : (g_k_m1 >> 5);

  // --------------------------------------------------------------------------
  // CONV
  // --------------------------------------------------------------------------

  logic                c_e2m1;
  logic [         4:0] c_bs_shift;
  logic [TileIdxW-1:0] c_mt_m1;
  logic [    DimW-1:0] c_m_m1;
  logic [    ExtW-1:0] c_out_ext;

  assign c_e2m1     = conv.fmt.a_fmt == ELEM_E2M1;
  assign c_bs_shift = (conv.fmt.scale_mode == SCALE_E4M3_16) ? 5'd4 : 5'd5;
  assign c_m_m1     = range_m_count - DimW'(1);
  assign c_mt_m1    = TileIdxW'(c_m_m1 >> 5);

  always_comb begin
    case (conv.fmt.out_fmt)
      OUT_FP32:             c_out_ext = ExtW'(range_gocp >> 2) - ExtW'(1);
      OUT_MXFP4, OUT_NVFP4: c_out_ext = ExtW'(range_gocp >> 5) - ExtW'(1);
      default:              c_out_ext = ExtW'(range_gocp >> 4) - ExtW'(1);
    endcase
  end

  // --------------------------------------------------------------------------
  // ATTN
  // --------------------------------------------------------------------------

  logic [TileIdxW-1:0] a_qt_m1;
  logic [TileIdxW-1:0] a_kt_m1;
  logic [    DimW-1:0] a_d_blocks_m1;
  logic [    ExtW-1:0] a_out_ext;
  logic                a_q_e2m1;
  logic                a_k_e2m1;

  assign a_qt_m1       = TileIdxW'((attn.lq - DimW'(1)) >> 5);
  assign a_kt_m1       = TileIdxW'((attn.lk - DimW'(1)) >> 5);
  assign a_d_blocks_m1 = (attn.d >> 5) - DimW'(1);
  assign a_q_e2m1      = attn.fmt.q_fmt == ELEM_E2M1;
  assign a_k_e2m1      = attn.fmt.k_fmt == ELEM_E2M1;

  always_comb begin
    case (attn.fmt.out_fmt)
      OUT_FP32:             a_out_ext = ExtW'(attn.d >> 2) - ExtW'(1);
      OUT_MXFP4, OUT_NVFP4: a_out_ext = ExtW'(attn.d >> 5) - ExtW'(1);
      default:              a_out_ext = ExtW'(attn.d >> 4) - ExtW'(1);
    endcase
  end

  // --------------------------------------------------------------------------
  // VECTOR
  // --------------------------------------------------------------------------

  logic                v_dwconv;
  logic [    DimW-1:0] v_lanes;
  logic [TileIdxW-1:0] v_runs_m1;
  logic [    DimW-1:0] v_rows_out_m1;
  logic [TileIdxW-1:0] v_rt_m1;
  logic [TileIdxW-1:0] v_in_rt_m1;
  logic [    ExtW-1:0] v_in_ext;
  logic                v_in_scaled;
  logic                v_out_scaled;
  logic                v_param_op;

  assign v_dwconv      = vec.hdr.subop == 8'(VOP_DWCONV);
  assign v_lanes       = v_dwconv ? vec.channels : vec.cols;
  assign v_runs_m1     = TileIdxW'((v_lanes - DimW'(1)) >> 5);
  assign v_rows_out_m1 = v_dwconv ? c_m_m1 : vec.rows - DimW'(1);
  assign v_rt_m1       = TileIdxW'(v_rows_out_m1 >> 5);
  assign v_in_rt_m1    = TileIdxW'((vec.rows - DimW'(1)) >> 5);
  assign v_in_scaled   = vec.fmt.in_fmt != 4'(OUT_FP32);
  assign v_out_scaled  = vec.fmt.out_fmt >= 4'(OUT_MXFP8_E4);
  assign v_param_op    = vec.hdr.subop == 8'(VOP_ELEMENTWISE) || v_dwconv;
  assign v_in_ext      = out_words_m1(vec.fmt.in_fmt, v_runs_m1);

  // --------------------------------------------------------------------------
  // Range operands
  // --------------------------------------------------------------------------

  always_comb begin
    range_used       = '0;
    range_lo         = '0;
    range_x1         = '0;
    range_y1         = '0;
    range_x2         = '0;
    range_y2         = '0;
    range_ext        = '0;
    range_pitch_fail = 1'b0;

    if (range_is_dma) begin
      range_used[SlotA] = 1'b1;
      range_lo[SlotA]   = dma.spad_addr[SpadAddrW-1:4];
      range_x1[SlotA]   = XW'(dma.planes - DimW'(1));
      range_y1[SlotA]   = dma.spad_plane_stride[SpadAddrW-1:4];
      range_x2[SlotA]   = XW'(dma.rows - DimW'(1));
      range_y2[SlotA]   = dma.spad_row_stride[SpadAddrW-1:4];
      range_ext[SlotA]  = ExtW'(20'(dma.row_bytes - 20'd1) >> 4);
    end else if (range_is_compute) begin
      case (range_kind)
        KIND_GEMM: begin
          range_used[SlotA] = 1'b1;
          range_lo[SlotA] = gemm.a_addr[SpadAddrW-1:4];
          range_x1[SlotA] = XW'(g_m_m1);
          range_y1[SlotA] = gemm.a_pitch16;
          range_ext[SlotA] = ExtW'(DimW'(g_a_e2m1 ? (g_k_m1 >> 5) : (g_k_m1 >> 4)));

          range_used[SlotB] = 1'b1;
          range_lo[SlotB] = gemm.b_addr[SpadAddrW-1:4];
          range_x1[SlotB] = XW'(gemm.fmt.b_kn ? g_k_m1 : g_n_m1);
          range_y1[SlotB] = gemm.b_pitch16;
          range_ext[SlotB]     = gemm.fmt.b_kn
                               ? ExtW'(DimW'(g_b_e2m1 ? (g_n_m1 >> 5) : (g_n_m1 >> 4)))
                               : ExtW'(DimW'(g_b_e2m1 ? (g_k_m1 >> 5) : (g_k_m1 >> 4)));

          range_used[SlotC] = 1'b1;
          range_lo[SlotC] = gemm.out_addr[SpadAddrW-1:4];
          range_x1[SlotC] = XW'(g_m_m1);
          range_y1[SlotC] = gemm.out_pitch16;
          range_ext[SlotC] = out_words_m1(gemm.fmt.out_fmt, g_nt_m1);

          range_used[SlotAs] = g_scaled;
          range_lo[SlotAs] = gemm.a_scale_addr[SpadAddrW-1:4];
          range_x1[SlotAs] = XW'(g_k_blocks_m1);
          range_y1[SlotAs] = gemm.a_scale_pitch16;
          range_ext[SlotAs] = ExtW'({g_mt_m1, 1'b1});

          range_used[SlotBs] = g_scaled;
          range_lo[SlotBs] = gemm.b_scale_addr[SpadAddrW-1:4];
          range_x1[SlotBs] = XW'(g_k_blocks_m1);
          range_y1[SlotBs] = gemm.b_scale_pitch16;
          range_ext[SlotBs] = ExtW'({g_nt_m1, 1'b1});

          range_used[SlotCs] = g_out_scaled;
          range_lo[SlotCs] = gemm.out_scale_addr[SpadAddrW-1:4];
          range_x1[SlotCs] = (gemm.fmt.out_fmt == OUT_NVFP4) ? XW'({g_nt_m1, 1'b1}) : XW'(g_nt_m1);
          range_y1[SlotCs] = gemm.a_scale_pitch16;
          range_ext[SlotCs] = ExtW'({g_mt_m1, 1'b1});

          range_used[SlotBias] = gemm.fmt.bias_en;
          range_lo[SlotBias] = gemm.bias_addr[SpadAddrW-1:4];
          range_ext[SlotBias] = ExtW'({g_nt_m1, 3'b111});

          range_used[SlotCol] = gemm.fmt.col_scale_en;
          range_lo[SlotCol] = gemm.w14[SpadAddrW-1:4];
          range_ext[SlotCol] = ExtW'({g_nt_m1, 3'b111});

          // The scale run of a tile is 32 bytes, two words per row tile
          range_pitch_fail = ((g_scaled || g_out_scaled)
                              && gemm.a_scale_pitch16 <= WordW'({g_mt_m1, 1'b1}))
                           || (g_scaled && gemm.b_scale_pitch16 <= WordW'({g_nt_m1, 1'b1}));
        end

        KIND_CONV: begin
          range_used[SlotA] = 1'b1;
          range_lo[SlotA] = conv.in.addr16;
          range_x1[SlotA] = XW'(conv.ih - DimW'(1));
          range_y1[SlotA] = conv.in.pitch16;
          range_x2[SlotA] = XW'(conv.iw - DimW'(1));
          range_y2[SlotA] = conv.in_pixel_pitch16;
          range_ext[SlotA] = ExtW'(range_gchp >> (c_e2m1 ? 5 : 4)) - ExtW'(1);

          range_used[SlotB] = 1'b1;
          range_lo[SlotB] = conv.weight.addr16;
          range_x1[SlotB] = range_weight_rows_m1;
          range_y1[SlotB] = conv.weight.pitch16;
          range_ext[SlotB] = ExtW'(range_k_full >> (c_e2m1 ? 5 : 4)) - ExtW'(1);

          range_used[SlotC] = 1'b1;
          range_lo[SlotC] = conv.out.addr16;
          range_x1[SlotC] = XW'(c_m_m1);
          range_y1[SlotC] = conv.out.pitch16;
          range_ext[SlotC] = c_out_ext;

          range_used[SlotAs] = conv.fmt.scale_mode != SCALE_NONE;
          range_lo[SlotAs] = conv.in_scale.addr16;
          range_x1[SlotAs] = (range_gchp >> c_bs_shift) - XW'(1);
          range_y1[SlotAs] = conv.in_scale.pitch16;
          range_ext[SlotAs] = ExtW'(32'(range_ihiw - 32'd1) >> 4);

          range_used[SlotBs] = conv.fmt.scale_mode != SCALE_NONE;
          range_lo[SlotBs] = conv.w_scale.addr16;
          range_x1[SlotBs] = (range_k_full >> c_bs_shift) - XW'(1);
          range_y1[SlotBs] = conv.w_scale.pitch16;
          range_ext[SlotBs] = ExtW'(range_gocp >> 4) - ExtW'(1);

          range_used[SlotCs] = conv.fmt.out_fmt >= OUT_MXFP8_E4;
          range_lo[SlotCs] = conv.out_scale.addr16;
          range_x1[SlotCs] = (range_gocp >> ((conv.fmt.out_fmt == OUT_NVFP4) ? 4 : 5)) - XW'(1);
          range_y1[SlotCs] = conv.out_scale.pitch16;
          range_ext[SlotCs] = ExtW'({c_mt_m1, 1'b1});

          range_used[SlotBias] = conv.fmt.bias_en;
          range_lo[SlotBias] = conv.bias_addr16;
          range_ext[SlotBias] = ExtW'(range_gocp >> 2) - ExtW'(1);

          range_used[SlotCol] = conv.fmt.col_scale_en;
          range_lo[SlotCol] = conv.col_scale_addr16;
          range_ext[SlotCol] = ExtW'(range_gocp >> 2) - ExtW'(1);

          range_pitch_fail = (conv.fmt.scale_mode != SCALE_NONE
                              && ({conv.in_scale.pitch16, 4'd0} < 20'(range_ihiw)
                                  || |range_ihiw[31:20]
                                  || {conv.w_scale.pitch16, 4'd0} < 20'(range_gocp)
                                  || |range_gocp[31:20]))
                           || (conv.fmt.out_fmt >= OUT_MXFP8_E4
                               && conv.out_scale.pitch16 <= WordW'({c_mt_m1, 1'b1}));
        end

        KIND_ATTN: begin
          range_used[SlotA] = 1'b1;
          range_lo[SlotA] = attn.q.addr16;
          range_x1[SlotA] = XW'(attn.lq - DimW'(1));
          range_y1[SlotA] = attn.q.pitch16;
          range_ext[SlotA] = ExtW'(attn.d >> (a_q_e2m1 ? 5 : 4)) - ExtW'(1);

          range_used[SlotB] = 1'b1;
          range_lo[SlotB] = attn.k.addr16;
          range_x1[SlotB] = XW'(attn.lk - DimW'(1));
          range_y1[SlotB] = attn.k.pitch16;
          range_ext[SlotB] = ExtW'(attn.d >> (a_k_e2m1 ? 5 : 4)) - ExtW'(1);

          range_used[SlotC] = 1'b1;
          range_lo[SlotC] = attn.out.addr16;
          range_x1[SlotC] = XW'(attn.lq - DimW'(1));
          range_y1[SlotC] = attn.out.pitch16;
          range_ext[SlotC] = a_out_ext;

          range_used[SlotAs] = 1'b1;
          range_lo[SlotAs] = attn.q_scale.addr16;
          range_x1[SlotAs] = XW'(a_d_blocks_m1);
          range_y1[SlotAs] = attn.q_scale.pitch16;
          range_ext[SlotAs] = ExtW'({a_qt_m1, 1'b1});

          range_used[SlotBs] = 1'b1;
          range_lo[SlotBs] = attn.k_scale.addr16;
          range_x1[SlotBs] = XW'(a_d_blocks_m1);
          range_y1[SlotBs] = attn.k_scale.pitch16;
          range_ext[SlotBs] = ExtW'({a_kt_m1, 1'b1});

          range_used[SlotCs] = attn.fmt.out_fmt >= OUT_MXFP8_E4;
          range_lo[SlotCs] = attn.out_scale.addr16;
          range_x1[SlotCs]     = XW'(DimW'(attn.d >> ((attn.fmt.out_fmt == OUT_NVFP4) ? 4 : 5))
                                     - DimW'(1));
          range_y1[SlotCs] = attn.out_scale.pitch16;
          range_ext[SlotCs] = ExtW'({a_qt_m1, 1'b1});

          range_used[SlotBias] = 1'b1;
          range_lo[SlotBias] = attn.v.addr16;
          range_x1[SlotBias] = XW'(attn.lk - DimW'(1));
          range_y1[SlotBias] = attn.v.pitch16;
          range_ext[SlotBias] = ExtW'(attn.d >> 4) - ExtW'(1);

          range_used[SlotCol] = 1'b1;
          range_lo[SlotCol] = attn.v_scale.addr16;
          range_x1[SlotCol] = XW'(a_kt_m1);
          range_y1[SlotCol] = attn.v_scale.pitch16;
          range_ext[SlotCol] = ExtW'(attn.d >> 4) - ExtW'(1);

          // Scratch area of 0x800 + 128 x D bytes
          range_used[SlotAux] = 1'b1;
          range_lo[SlotAux] = attn.scratch_addr16;
          range_ext[SlotAux] = ExtW'({attn.d, 3'b000}) + ExtW'(127);

          range_pitch_fail = attn.q_scale.pitch16 <= WordW'({a_qt_m1, 1'b1})
                           || attn.k_scale.pitch16 <= WordW'({a_kt_m1, 1'b1})
                           || {attn.v_scale.pitch16, 4'd0} < 20'(attn.d)
                           || (attn.fmt.out_fmt >= OUT_MXFP8_E4
                               && attn.out_scale.pitch16 <= WordW'({a_qt_m1, 1'b1}));
        end

        default: begin
          range_used[SlotA] = 1'b1;
          range_lo[SlotA] = vec.in.addr16;
          range_x1[SlotA] = XW'(vec.rows - DimW'(1));
          range_y1[SlotA] = vec.in.pitch16;
          range_x2[SlotA] = v_dwconv ? XW'(vec.cols - DimW'(1)) : '0;
          range_y2[SlotA] = v_dwconv ? vec.in_pixel_pitch16 : '0;
          range_ext[SlotA] = v_in_ext;

          // Kernels of KH x KW x CP FP32 values, eight words per run and position
          range_used[SlotB] = v_dwconv;
          range_lo[SlotB] = vec.w_addr16;
          range_x1[SlotB] = XW'(range_khkw - 16'd1);
          range_y1[SlotB] = WordW'({v_runs_m1, 3'b000}) + WordW'(8);
          range_ext[SlotB] = ExtW'({v_runs_m1, 3'b111});

          range_used[SlotC] = 1'b1;
          range_lo[SlotC] = vec.out.addr16;
          range_x1[SlotC] = XW'(v_rows_out_m1);
          range_y1[SlotC] = vec.out.pitch16;
          range_ext[SlotC] = out_words_m1(vec.fmt.out_fmt, v_runs_m1);

          range_used[SlotAs] = v_in_scaled;
          range_lo[SlotAs] = vec.in_scale.addr16;
          range_x1[SlotAs] = XW'(v_runs_m1);
          range_y1[SlotAs] = vec.in_scale.pitch16;
          range_ext[SlotAs]    = v_dwconv ? ExtW'(32'(range_ihiw - 32'd1) >> 4)
                                          : ExtW'({v_in_rt_m1, 1'b1});

          range_used[SlotCs] = v_out_scaled;
          range_lo[SlotCs] = vec.out_scale.addr16;
          range_x1[SlotCs]     = (vec.fmt.out_fmt == 4'(OUT_NVFP4)) ? XW'({v_runs_m1, 1'b1})
                                                                    : XW'(v_runs_m1);
          range_y1[SlotCs] = vec.out_scale.pitch16;
          range_ext[SlotCs] = ExtW'({v_rt_m1, 1'b1});

          range_used[SlotBias] = (v_param_op && vec.fmt.scale_en)
                               || vec.hdr.subop == 8'(VOP_LAYERNORM);
          range_lo[SlotBias] = vec.param_a_addr16;
          range_ext[SlotBias] = ExtW'({v_runs_m1, 3'b111});

          range_used[SlotCol]  = (v_param_op && vec.fmt.bias_en)
                               || vec.hdr.subop == 8'(VOP_LAYERNORM);
          range_lo[SlotCol] = vec.param_b_addr16;
          range_ext[SlotCol] = ExtW'({v_runs_m1, 3'b111});

          range_pitch_fail = (v_in_scaled
                              && (v_dwconv ? ({vec.in_scale.pitch16, 4'd0} < 20'(range_ihiw)
                                              || |range_ihiw[31:20])
                                           : vec.in_scale.pitch16 <= WordW'({v_in_rt_m1, 1'b1})))
                           || (v_out_scaled && vec.out_scale.pitch16 <= WordW'({v_rt_m1, 1'b1}));
        end
      endcase
    end
  end

  // Inputs for the overlap rule. The ATTN scratch area is both read and
  // written by the job.
  always_comb begin
    range_input = range_used;
    range_input[SlotC] = 1'b0;
    range_input[SlotCs] = 1'b0;
  end

  // --------------------------------------------------------------------------
  // Job shape
  // --------------------------------------------------------------------------

  logic [TileIdxW-1:0] conv_nt_m1;
  logic [    DimW-1:0] conv_k_m1;
  logic [    DimW-1:0] chp;

  assign conv_nt_m1 = TileIdxW'((conv.oc - DimW'(1)) >> 5);
  assign conv_k_m1 = range_k_full[DimW-1:0] - DimW'(1);
  assign chp = (range_kind == KIND_CONV) ? conv.ch_pitch : DimW'({v_runs_m1, 5'd0}) + DimW'(32);

  always_comb begin
    range_job              = '0;
    range_job.kind         = range_kind;
    range_job.step.m       = range_m_count;
    range_job.step.k       = range_k_full[DimW-1:0];
    range_job.step.ow      = range_ow;
    range_job.step.ox_step = DimW'(range_ox_step);
    range_job.step.oy_step = DimW'(range_oy_step);
    range_job.step.ox_wrap = range_ow - DimW'(range_ox_step);
    range_job.step.chp     = chp;
    range_job.step.ocp     = range_ocp;
    range_job.step.c_step  = DimW'({range_c_step32, 5'd0});
    range_job.step.c_wrap  = conv.ch_pitch - DimW'({range_c_step32, 5'd0});
    for (int i = 0; i < 2; i++) begin
      range_job.step.kx_step[i] = 8'(range_kx_step[i]);
      range_job.step.kx_wrap[i] = conv.kernel.kw - 8'(range_kx_step[i]);
      range_job.step.ky_step[i] = 8'(range_ky_step[i]);
    end

    case (range_kind)
      KIND_GEMM: begin
        range_job.m_last = g_mt_m1;
        range_job.n_last = g_nt_m1;
        range_job.k_last = KTileIdxW'(g_a_e2m1 ? (g_k_m1 >> 9) : (g_k_m1 >> 8));
      end
      KIND_CONV: begin
        range_job.m_last = c_mt_m1;
        range_job.n_last = conv_nt_m1;
        range_job.k_last = KTileIdxW'(c_e2m1 ? (conv_k_m1 >> 9) : (conv_k_m1 >> 8));
        range_job.g_last = conv.groups - DimW'(1);
      end
      KIND_ATTN: begin
        range_job.m_last = a_qt_m1;
        range_job.n_last = a_kt_m1;
        range_job.k_last = KTileIdxW'(a_q_e2m1 ? ((attn.d - DimW'(1)) >> 9)
                                                : ((attn.d - DimW'(1)) >> 8));
        range_job.j_last = TileIdxW'(a_d_blocks_m1);
      end
      default: begin
        range_job.m_last = v_rt_m1;
        range_job.n_last = v_runs_m1;
      end
    endcase
  end

endmodule
