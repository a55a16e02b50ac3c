// ============================================================================
// scn_cmd_check.sv
// Descriptor field checks ahead of the range pipeline
// ============================================================================

module scn_cmd_check
  import scn_pkg::*;
  import scn_cmd_pkg::*;
(
    input  logic          [DescBits-1:0] desc_raw,
    output logic                         check_is_dma,
    output logic                         check_is_compute,
    output scn_cmd_kind_e                check_kind,
    output logic                         check_geom,
    output logic                         check_opcode_fail,
    output logic                         check_reserved_fail,
    output logic                         check_dimension_fail,
    output logic                         check_format_fail,
    output logic                         check_align_fail
);

  // --------------------------------------------------------------------------
  // Views
  // --------------------------------------------------------------------------

  /* verilator lint_off UNUSEDSIGNAL */
  scn_desc_hdr_t  hdr;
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
  assign hdr  = gemm.hdr;

  logic is_dma;
  logic is_gemm;
  logic is_conv;
  logic is_attn;
  logic is_vec;
  logic vec_dwconv;
  logic vec_one_run;

  assign is_dma           = hdr.opcode == OP_DMA_LOAD || hdr.opcode == OP_DMA_STORE;
  assign is_gemm          = hdr.opcode == OP_GEMM;
  assign is_conv          = hdr.opcode == OP_CONV;
  assign is_attn          = hdr.opcode == OP_ATTN;
  assign is_vec           = hdr.opcode == OP_VECTOR;
  assign vec_dwconv       = is_vec && vec.hdr.subop == 8'(VOP_DWCONV);
  assign vec_one_run      = vec.hdr.subop == 8'(VOP_SOFTMAX) || vec.hdr.subop == 8'(VOP_LAYERNORM);

  assign check_is_dma     = is_dma;
  assign check_is_compute = is_gemm || is_conv || is_attn || is_vec;
  assign check_geom       = is_conv || vec_dwconv;

  always_comb begin
    check_kind = KIND_GEMM;
    if (is_conv) begin
      check_kind = KIND_CONV;
    end else if (is_attn) begin
      check_kind = KIND_ATTN;
    end else if (is_vec) begin
      check_kind = KIND_VECTOR;
    end
  end

  // --------------------------------------------------------------------------
  // Format pairs
  // --------------------------------------------------------------------------

  function automatic logic pair_ok(input scn_elem_fmt_e a, input scn_elem_fmt_e b,
                                   input scn_scale_mode_e mode);
    logic int8_pair;
    logic fp8_pair;
    logic fp4_pair;
    int8_pair = a == ELEM_INT8 && b == ELEM_INT8 && mode == SCALE_NONE;
    fp8_pair  = (a == ELEM_E4M3 || a == ELEM_E5M2) && (b == ELEM_E4M3 || b == ELEM_E5M2)
              && mode == SCALE_E8M0_32;
    fp4_pair = a == ELEM_E2M1 && b == ELEM_E2M1 && (mode == SCALE_E8M0_32 || mode == SCALE_E4M3_16);
    return int8_pair || fp8_pair || fp4_pair;
  endfunction

  logic gemm_format_ok;
  logic conv_format_ok;
  logic attn_format_ok;
  logic vec_format_ok;

  assign gemm_format_ok = pair_ok(
      gemm.fmt.a_fmt, gemm.fmt.b_fmt, gemm.fmt.scale_mode
  ) && gemm.fmt.out_fmt <= OUT_NVFP4 && (!gemm.fmt.col_scale_en || gemm.fmt.a_fmt == ELEM_INT8);
  assign conv_format_ok = pair_ok(
      conv.fmt.a_fmt, conv.fmt.b_fmt, conv.fmt.scale_mode
  ) && conv.fmt.out_fmt <= OUT_NVFP4 && (!conv.fmt.col_scale_en || conv.fmt.a_fmt == ELEM_INT8) &&
      !(conv.fmt.relu && conv.fmt.gelu);
  assign attn_format_ok = attn.fmt.scale_mode == SCALE_E8M0_32 && pair_ok(
      attn.fmt.q_fmt, attn.fmt.k_fmt, attn.fmt.scale_mode
  ) && (attn.fmt.v_fmt == ELEM_E4M3 || attn.fmt.v_fmt == ELEM_E5M2) &&
      attn.fmt.out_fmt <= OUT_NVFP4;
  assign vec_format_ok  = (vec.fmt.in_fmt == 4'(OUT_FP32) || vec.fmt.in_fmt == 4'(OUT_MXFP8_E4)
                           || vec.fmt.in_fmt == 4'(OUT_MXFP8_E5) || vec.fmt.in_fmt == 4'(OUT_MXFP4))
                        && vec.fmt.out_fmt <= 4'(OUT_NVFP4) && !(vec.fmt.relu && vec.fmt.gelu);

  // --------------------------------------------------------------------------
  // Checks in detail-code order
  // --------------------------------------------------------------------------

  logic geom_zero;

  // The kernel, stride and dilation fields sit at the same place in CONV
  // and in a DWCONV VECTOR descriptor
  assign geom_zero = conv.ih == '0 || conv.iw == '0 || conv.kernel.kh == '0
                   || conv.kernel.kw == '0 || conv.kernel.stride_h == '0
                   || conv.kernel.stride_w == '0 || conv.kernel.dilation_h == '0
                   || conv.kernel.dilation_w == '0;

  always_comb begin
    check_opcode_fail = hdr.opcode > OP_VECTOR
                      || (is_vec && (vec.hdr.subop == 8'd0 || vec.hdr.subop > 8'(VOP_DWCONV)));

    check_reserved_fail = |hdr.reserved || (!is_vec && |hdr.subop);
    if (is_dma) begin
      check_reserved_fail = check_reserved_fail || |dma.reserved_w15_w10 || |dma.reserved_w9
                          || |dma.reserved_w8 || |dma.reserved_w4 || |dma.reserved_w3
                          || |dma.reserved_w2;
    end
    if (is_gemm) begin
      check_reserved_fail = check_reserved_fail || |gemm.fmt.reserved || |gemm.reserved_w3
                          || |gemm.reserved_w4 || |gemm.reserved_w5 || |gemm.reserved_w6
                          || |gemm.reserved_w8 || |gemm.reserved_w9 || |gemm.reserved_w10
                          || |gemm.reserved_w11 || |gemm.reserved_w13
                          || (gemm.fmt.scale_mode != SCALE_E4M3_16 && |gemm.tensor_scale_b)
                          || (gemm.fmt.scale_mode != SCALE_E4M3_16 && gemm.fmt.col_scale_en
                              && |gemm.w14[31:SpadAddrW]);
    end
    if (is_conv) begin
      check_reserved_fail = check_reserved_fail || |conv.fmt.reserved || conv.fmt.b_kn
                          || (conv.fmt.scale_mode != SCALE_E4M3_16
                              && (|conv.tensor_scale_in || |conv.tensor_scale_w));
    end
    if (is_attn) begin
      check_reserved_fail = check_reserved_fail || |attn.fmt.reserved || |attn.reserved_w3
                          || |attn.reserved_w13 || |attn.reserved_w15_w14;
    end
    if (is_vec) begin
      check_reserved_fail = check_reserved_fail || |vec.fmt.reserved_hi || vec.fmt.reserved_12
                          || |vec.fmt.reserved_lo || |vec.reserved_w3 || |vec.reserved_w15_w13;
    end

    // Padding, extents and the sizes of M and K follow in the range pipeline
    check_dimension_fail = 1'b0;
    if (is_dma) begin
      check_dimension_fail = dma.row_bytes == '0 || dma.rows == '0 || dma.planes == '0;
    end
    if (is_gemm) begin
      check_dimension_fail = gemm.m == '0 || gemm.n == '0 || gemm.k == '0;
    end
    if (is_conv) begin
      check_dimension_fail = geom_zero || conv.oc == '0 || conv.groups == '0 || conv.ch_pitch == '0;
    end
    if (is_attn) begin
      check_dimension_fail = attn.lq == '0 || attn.lk == '0 || attn.d == '0 || |attn.d[4:0];
    end
    if (is_vec) begin
      check_dimension_fail = vec.rows == '0 || vec.cols == '0
                           || (vec_one_run && vec.cols > 16'd32)
                           || (vec_dwconv && (geom_zero || vec.channels == '0));
    end

    check_format_fail = (is_gemm && !gemm_format_ok) || (is_conv && !conv_format_ok)
                      || (is_attn && !attn_format_ok) || (is_vec && !vec_format_ok);

    check_align_fail = 1'b0;
    if (is_dma) begin
      check_align_fail = |dma.spad_addr[3:0] || |dma.spad_row_stride[3:0]
                       || |dma.spad_plane_stride[3:0];
    end
    if (is_gemm) begin
      check_align_fail = |gemm.a_addr[3:0] || |gemm.b_addr[3:0] || |gemm.out_addr[3:0]
                       || (gemm.fmt.scale_mode != SCALE_NONE
                           && (|gemm.a_scale_addr[3:0] || |gemm.b_scale_addr[3:0]))
                       || (gemm.fmt.out_fmt >= OUT_MXFP8_E4 && |gemm.out_scale_addr[3:0])
                       || (gemm.fmt.bias_en && |gemm.bias_addr[3:0])
                       || (gemm.fmt.col_scale_en && |gemm.w14[3:0]);
    end
    if (is_conv) begin
      check_align_fail = |conv.ch_pitch[4:0];
    end
  end

endmodule
