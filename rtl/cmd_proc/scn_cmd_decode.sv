// ============================================================================
// scn_cmd_decode.sv
// Descriptor check and job range pipeline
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

  localparam int unsigned Ranges = 9;
  localparam int unsigned SlotC = 2;
  localparam int unsigned SlotCs = 5;
  localparam int unsigned SlotAux = 8;
  localparam int unsigned XW = 32;
  localparam int unsigned ProductW = 2 * WordW;
  localparam int unsigned SumW = ProductW + 2;
  localparam int unsigned NumW = 18;
  localparam int unsigned QuotW = 17;

  typedef struct packed {
    logic                valid;
    logic [CtxW-1:0]     ctx;
    logic                load;
    logic [RingPtrW-1:0] ptr;
    logic                dma;
    logic                compute;
    scn_cmd_kind_e       kind;
    logic                geom;
    logic                opcode_fail;
    logic                reserved_fail;
    logic                dimension_fail;
    logic                format_fail;
    logic                align_fail;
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
  // Stage 1: field checks and padded extents
  // --------------------------------------------------------------------------

  stage_t        s1;
  logic          s1_dma;
  logic          s1_compute;
  scn_cmd_kind_e s1_kind;
  logic          s1_geom;
  logic          s1_opcode_fail;
  logic          s1_reserved_fail;
  logic          s1_dimension_fail;
  logic          s1_format_fail;
  logic          s1_align_fail;

  scn_cmd_check u_check (
      .desc_raw            (ram_decode_rdata),
      .check_is_dma        (s1_dma),
      .check_is_compute    (s1_compute),
      .check_kind          (s1_kind),
      .check_geom          (s1_geom),
      .check_opcode_fail   (s1_opcode_fail),
      .check_reserved_fail (s1_reserved_fail),
      .check_dimension_fail(s1_dimension_fail),
      .check_format_fail   (s1_format_fail),
      .check_align_fail    (s1_align_fail)
  );

  always_comb begin
    s1                = p1_q;
    s1.dma            = s1_dma;
    s1.compute        = s1_compute;
    s1.kind           = s1_kind;
    s1.geom           = s1_geom;
    s1.opcode_fail    = s1_opcode_fail;
    s1.reserved_fail  = s1_reserved_fail;
    s1.dimension_fail = s1_dimension_fail;
    s1.format_fail    = s1_format_fail;
    s1.align_fail     = s1_align_fail;
  end

  /* verilator lint_off UNUSEDSIGNAL */
  scn_desc_conv_t             s1_conv;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           [QuotW-1:0] s1_sum_h;
  logic           [QuotW-1:0] s1_sum_w;
  logic           [     11:0] s1_ocp32;
  logic           [      5:0] s1_kstep32;

  // CONV and the DWCONV subop keep their image and kernel at the same place
  assign s1_conv = scn_desc_conv_t'(ram_decode_rdata);
  assign s1_sum_h   = QuotW'(s1_conv.ih) + QuotW'(s1_conv.pad.pad_top)
                    + QuotW'(s1_conv.pad.pad_bottom);
  assign s1_sum_w   = QuotW'(s1_conv.iw) + QuotW'(s1_conv.pad.pad_left)
                    + QuotW'(s1_conv.pad.pad_right);
  assign s1_ocp32 = 12'((s1_conv.oc - DimW'(1)) >> 5) + 12'd1;
  assign s1_kstep32 = (s1_conv.fmt.a_fmt == ELEM_E2M1) ? 6'd16 : 6'd8;

  stage_t                p2_q;
  logic   [DescBits-1:0] p2_desc_q;
  logic   [   QuotW-1:0] p2_sum_h_q;
  logic   [   QuotW-1:0] p2_sum_w_q;
  logic   [        11:0] p2_ocp32_q;
  logic   [         5:0] p2_kstep32_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p2_q <= '0;
    end else begin
      p2_q.valid <= s1.valid;
      if (s1.valid) begin
        p2_q <= s1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s1.valid) begin
      p2_desc_q    <= ram_decode_rdata;
      p2_sum_h_q   <= s1_sum_h;
      p2_sum_w_q   <= s1_sum_w;
      p2_ocp32_q   <= s1_ocp32;
      p2_kstep32_q <= s1_kstep32;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 2: kernel extents and group products
  // --------------------------------------------------------------------------

  /* verilator lint_off UNUSEDSIGNAL */
  scn_desc_conv_t p2_conv;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [11:0] p2_short;

  logic [31:0] p2_gocp;
  logic [31:0] p2_gocp_m1;
  logic [27:0] p2_groups_ocp32;
  logic [27:0] p2_groups_m1_ocp32;

  assign p2_conv            = scn_desc_conv_t'(p2_desc_q);

  // Group products in runs of 32 channels, saturated past 32 bits
  assign p2_groups_ocp32    = 28'(p2_conv.groups) * 28'(p2_ocp32_q);
  assign p2_groups_m1_ocp32 = 28'(p2_conv.groups - DimW'(1)) * 28'(p2_ocp32_q);
  assign p2_gocp            = |p2_groups_ocp32[27:27] ? '1 : {p2_groups_ocp32[26:0], 5'd0};
  assign p2_gocp_m1         = |p2_groups_m1_ocp32[27:27] ? '1 : {p2_groups_m1_ocp32[26:0], 5'd0};
  assign p2_short           = short_divide(p2_kstep32_q, p2_conv.ch_pitch >> 5);

  stage_t                p3_q;
  logic   [DescBits-1:0] p3_desc_q;
  logic   [   QuotW-1:0] p3_sum_h_q;
  logic   [   QuotW-1:0] p3_sum_w_q;
  logic   [        11:0] p3_ext_h_m1_q;
  logic   [        11:0] p3_ext_w_m1_q;
  logic   [        15:0] p3_khkw_q;
  logic   [        31:0] p3_gchp_q;
  logic   [        31:0] p3_gocp_q;
  logic   [        31:0] p3_gocp_m1_q;
  logic   [        31:0] p3_ihiw_q;
  logic   [    DimW-1:0] p3_oc_m1_q;
  logic   [    DimW-1:0] p3_ocp_q;
  logic   [         5:0] p3_pos_step_q;
  logic   [         5:0] p3_c_step32_q;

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
      p3_desc_q     <= p2_desc_q;
      p3_sum_h_q    <= p2_sum_h_q;
      p3_sum_w_q    <= p2_sum_w_q;
      p3_ext_h_m1_q <= 12'(p2_conv.kernel.dilation_h) * 12'(p2_conv.kernel.kh - 8'd1);
      p3_ext_w_m1_q <= 12'(p2_conv.kernel.dilation_w) * 12'(p2_conv.kernel.kw - 8'd1);
      p3_khkw_q     <= p2_conv.kernel.kh * p2_conv.kernel.kw;
      p3_gchp_q     <= p2_conv.groups * p2_conv.ch_pitch;
      p3_gocp_q     <= p2_gocp;
      p3_gocp_m1_q  <= p2_gocp_m1;
      p3_ihiw_q     <= p2_conv.ih * p2_conv.iw;
      p3_oc_m1_q    <= p2_conv.oc - DimW'(1);
      p3_ocp_q      <= DimW'({p2_ocp32_q, 5'd0});
      p3_pos_step_q <= p2_short[11:6];
      p3_c_step32_q <= p2_short[5:0];
    end
  end

  // --------------------------------------------------------------------------
  // Stage 3: padded extents, K and kernel steps
  // --------------------------------------------------------------------------

  /* verilator lint_off UNUSEDSIGNAL */
  scn_desc_conv_t        p3_conv;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                  p3_pad_fail;
  logic           [11:0] p3_kx0;
  logic           [11:0] p3_kx1;

  assign p3_conv = scn_desc_conv_t'(p3_desc_q);
  assign p3_pad_fail = 12'(p3_conv.pad.pad_top) > p3_ext_h_m1_q
                     || 12'(p3_conv.pad.pad_bottom) > p3_ext_h_m1_q
                     || 12'(p3_conv.pad.pad_left) > p3_ext_w_m1_q
                     || 12'(p3_conv.pad.pad_right) > p3_ext_w_m1_q;
  assign p3_kx0 = short_divide(p3_pos_step_q, DimW'(p3_conv.kernel.kw));
  assign p3_kx1 = short_divide(p3_pos_step_q + 6'd1, DimW'(p3_conv.kernel.kw));

  stage_t                     p4_q;
  logic   [DescBits-1:0]      p4_desc_q;
  logic   [    NumW-1:0]      p4_num_h_q;
  logic   [    NumW-1:0]      p4_num_w_q;
  logic                       p4_pad_fail_q;
  logic   [        31:0]      p4_k_full_q;
  logic   [        31:0]      p4_weight_rows_m1_q;
  logic   [        15:0]      p4_khkw_q;
  logic   [        31:0]      p4_gchp_q;
  logic   [        31:0]      p4_gocp_q;
  logic   [        31:0]      p4_ihiw_q;
  logic   [    DimW-1:0]      p4_ocp_q;
  logic   [         5:0]      p4_c_step32_q;
  logic   [         1:0][5:0] p4_kx_step_q;
  logic   [         1:0][5:0] p4_ky_step_q;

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

  // The numerator of the output size is the padded size minus the kernel
  // extent, negative when the padded image is smaller than the kernel
  always_ff @(posedge clk) begin
    if (p3_q.valid) begin
      p4_desc_q           <= p3_desc_q;
      p4_num_h_q          <= NumW'(p3_sum_h_q) + ~NumW'(p3_ext_h_m1_q);
      p4_num_w_q          <= NumW'(p3_sum_w_q) + ~NumW'(p3_ext_w_m1_q);
      p4_pad_fail_q       <= p3_pad_fail;
      p4_k_full_q         <= p3_khkw_q * p3_conv.ch_pitch;
      p4_weight_rows_m1_q <= p3_gocp_m1_q + 32'(p3_oc_m1_q);
      p4_khkw_q           <= p3_khkw_q;
      p4_gchp_q           <= p3_gchp_q;
      p4_gocp_q           <= p3_gocp_q;
      p4_ihiw_q           <= p3_ihiw_q;
      p4_ocp_q            <= p3_ocp_q;
      p4_c_step32_q       <= p3_c_step32_q;
      p4_kx_step_q[0]     <= p3_kx0[5:0];
      p4_kx_step_q[1]     <= p3_kx1[5:0];
      p4_ky_step_q[0]     <= p3_kx0[11:6];
      p4_ky_step_q[1]     <= p3_kx1[11:6];
    end
  end

  // --------------------------------------------------------------------------
  // Stages 4 and 5: output size by long division over the stride
  // --------------------------------------------------------------------------

  // Each step is a five-bit compare and subtract, nine steps in the first
  // stage and eight in the second
  function automatic logic [QuotW+3:0] divide_steps(
      input logic [QuotW-1:0] dividend, input logic [QuotW-1:0] quotient_in,
      input logic [3:0] rest_in, input logic [3:0] divisor, input int first, input int last);
    logic [4:0] part;
    logic [3:0] rest;
    logic [QuotW-1:0] quotient;
    rest = rest_in;
    quotient = quotient_in;
    for (int b = QuotW - 1; b >= 0; b--) begin
      if (b <= first && b >= last) begin
        part = {rest, dividend[b]};
        if (part >= {1'b0, divisor}) begin
          part = part - {1'b0, divisor};
          quotient[b] = 1'b1;
        end
        rest = part[3:0];
      end
    end
    return {quotient, rest};
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  scn_desc_conv_t p4_conv;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [QuotW+3:0] p4_div_h;
  logic [QuotW+3:0] p4_div_w;

  assign p4_conv  = scn_desc_conv_t'(p4_desc_q);
  assign p4_div_h = divide_steps(p4_num_h_q[QuotW-1:0], '0, '0, p4_conv.kernel.stride_h, 16, 8);
  assign p4_div_w = divide_steps(p4_num_w_q[QuotW-1:0], '0, '0, p4_conv.kernel.stride_w, 16, 8);

  stage_t                     p5_q;
  logic   [DescBits-1:0]      p5_desc_q;
  logic   [    NumW-1:0]      p5_num_h_q;
  logic   [    NumW-1:0]      p5_num_w_q;
  logic   [   QuotW+3:0]      p5_div_h_q;
  logic   [   QuotW+3:0]      p5_div_w_q;
  logic                       p5_pad_fail_q;
  logic   [        31:0]      p5_k_full_q;
  logic   [        31:0]      p5_weight_rows_m1_q;
  logic   [        15:0]      p5_khkw_q;
  logic   [        31:0]      p5_gchp_q;
  logic   [        31:0]      p5_gocp_q;
  logic   [        31:0]      p5_ihiw_q;
  logic   [    DimW-1:0]      p5_ocp_q;
  logic   [         5:0]      p5_c_step32_q;
  logic   [         1:0][5:0] p5_kx_step_q;
  logic   [         1:0][5:0] p5_ky_step_q;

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
      p5_desc_q           <= p4_desc_q;
      p5_num_h_q          <= p4_num_h_q;
      p5_num_w_q          <= p4_num_w_q;
      p5_div_h_q          <= p4_div_h;
      p5_div_w_q          <= p4_div_w;
      p5_pad_fail_q       <= p4_pad_fail_q;
      p5_k_full_q         <= p4_k_full_q;
      p5_weight_rows_m1_q <= p4_weight_rows_m1_q;
      p5_khkw_q           <= p4_khkw_q;
      p5_gchp_q           <= p4_gchp_q;
      p5_gocp_q           <= p4_gocp_q;
      p5_ihiw_q           <= p4_ihiw_q;
      p5_ocp_q            <= p4_ocp_q;
      p5_c_step32_q       <= p4_c_step32_q;
      p5_kx_step_q        <= p4_kx_step_q;
      p5_ky_step_q        <= p4_ky_step_q;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  scn_desc_conv_t p5_conv;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */
  logic [QuotW+3:0] p5_div_h;
  logic [QuotW+3:0] p5_div_w;
  /* verilator lint_on UNUSEDSIGNAL */

  assign p5_conv = scn_desc_conv_t'(p5_desc_q);
  assign p5_div_h = divide_steps(
      p5_num_h_q[QuotW-1:0], p5_div_h_q[QuotW+3:4], p5_div_h_q[3:0], p5_conv.kernel.stride_h, 7, 0
  );
  assign p5_div_w = divide_steps(
      p5_num_w_q[QuotW-1:0], p5_div_w_q[QuotW+3:4], p5_div_w_q[3:0], p5_conv.kernel.stride_w, 7, 0
  );

  stage_t                     p6_q;
  logic   [DescBits-1:0]      p6_desc_q;
  logic   [   QuotW-1:0]      p6_oh_m1_q;
  logic   [   QuotW-1:0]      p6_ow_m1_q;
  logic                       p6_small_fail_q;
  logic                       p6_pad_fail_q;
  logic   [        31:0]      p6_k_full_q;
  logic   [        31:0]      p6_weight_rows_m1_q;
  logic   [        15:0]      p6_khkw_q;
  logic   [        31:0]      p6_gchp_q;
  logic   [        31:0]      p6_gocp_q;
  logic   [        31:0]      p6_ihiw_q;
  logic   [    DimW-1:0]      p6_ocp_q;
  logic   [         5:0]      p6_c_step32_q;
  logic   [         1:0][5:0] p6_kx_step_q;
  logic   [         1:0][5:0] p6_ky_step_q;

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
      p6_desc_q           <= p5_desc_q;
      p6_oh_m1_q          <= p5_div_h[QuotW+3:4];
      p6_ow_m1_q          <= p5_div_w[QuotW+3:4];
      p6_small_fail_q     <= p5_num_h_q[NumW-1] || p5_num_w_q[NumW-1];
      p6_pad_fail_q       <= p5_pad_fail_q;
      p6_k_full_q         <= p5_k_full_q;
      p6_weight_rows_m1_q <= p5_weight_rows_m1_q;
      p6_khkw_q           <= p5_khkw_q;
      p6_gchp_q           <= p5_gchp_q;
      p6_gocp_q           <= p5_gocp_q;
      p6_ihiw_q           <= p5_ihiw_q;
      p6_ocp_q            <= p5_ocp_q;
      p6_c_step32_q       <= p5_c_step32_q;
      p6_kx_step_q        <= p5_kx_step_q;
      p6_ky_step_q        <= p5_ky_step_q;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 6: output rows and columns
  // --------------------------------------------------------------------------

  stage_t                     p7_q;
  logic   [DescBits-1:0]      p7_desc_q;
  logic   [    NumW-1:0]      p7_oh_q;
  logic   [    NumW-1:0]      p7_ow_q;
  logic                       p7_small_fail_q;
  logic                       p7_pad_fail_q;
  logic   [        31:0]      p7_k_full_q;
  logic   [        31:0]      p7_weight_rows_m1_q;
  logic   [        15:0]      p7_khkw_q;
  logic   [        31:0]      p7_gchp_q;
  logic   [        31:0]      p7_gocp_q;
  logic   [        31:0]      p7_ihiw_q;
  logic   [    DimW-1:0]      p7_ocp_q;
  logic   [         5:0]      p7_c_step32_q;
  logic   [         1:0][5:0] p7_kx_step_q;
  logic   [         1:0][5:0] p7_ky_step_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p7_q <= '0;
    end else begin
      p7_q.valid <= p6_q.valid;
      if (p6_q.valid) begin
        p7_q <= p6_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (p6_q.valid) begin
      p7_desc_q           <= p6_desc_q;
      p7_oh_q             <= NumW'(p6_oh_m1_q) + NumW'(1);
      p7_ow_q             <= NumW'(p6_ow_m1_q) + NumW'(1);
      p7_small_fail_q     <= p6_small_fail_q;
      p7_pad_fail_q       <= p6_pad_fail_q;
      p7_k_full_q         <= p6_k_full_q;
      p7_weight_rows_m1_q <= p6_weight_rows_m1_q;
      p7_khkw_q           <= p6_khkw_q;
      p7_gchp_q           <= p6_gchp_q;
      p7_gocp_q           <= p6_gocp_q;
      p7_ihiw_q           <= p6_ihiw_q;
      p7_ocp_q            <= p6_ocp_q;
      p7_c_step32_q       <= p6_c_step32_q;
      p7_kx_step_q        <= p6_kx_step_q;
      p7_ky_step_q        <= p6_ky_step_q;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 7: M and the row step of the output pixel
  // --------------------------------------------------------------------------

  logic [DimW-1:0] p7_ow_sat;
  logic [    11:0] p7_row_step;

  assign p7_ow_sat   = |p7_ow_q[NumW-1:DimW] ? '1 : p7_ow_q[DimW-1:0];
  assign p7_row_step = short_divide(6'd32, p7_ow_sat);

  stage_t                     p8_q;
  logic   [DescBits-1:0]      p8_desc_q;
  logic   [        31:0]      p8_m_full_q;
  logic                       p8_m_big_q;
  logic   [    DimW-1:0]      p8_ow_q;
  logic   [         5:0]      p8_ox_step_q;
  logic   [         5:0]      p8_oy_step_q;
  logic                       p8_small_fail_q;
  logic                       p8_pad_fail_q;
  logic   [        31:0]      p8_k_full_q;
  logic   [        31:0]      p8_weight_rows_m1_q;
  logic   [        15:0]      p8_khkw_q;
  logic   [        31:0]      p8_gchp_q;
  logic   [        31:0]      p8_gocp_q;
  logic   [        31:0]      p8_ihiw_q;
  logic   [    DimW-1:0]      p8_ocp_q;
  logic   [         5:0]      p8_c_step32_q;
  logic   [         1:0][5:0] p8_kx_step_q;
  logic   [         1:0][5:0] p8_ky_step_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p8_q <= '0;
    end else begin
      p8_q.valid <= p7_q.valid;
      if (p7_q.valid) begin
        p8_q <= p7_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (p7_q.valid) begin
      p8_desc_q           <= p7_desc_q;
      p8_m_full_q         <= p7_oh_q[DimW-1:0] * p7_ow_q[DimW-1:0];
      p8_m_big_q          <= |p7_oh_q[NumW-1:DimW] || |p7_ow_q[NumW-1:DimW];
      p8_ow_q             <= p7_ow_sat;
      p8_ox_step_q        <= p7_row_step[5:0];
      p8_oy_step_q        <= p7_row_step[11:6];
      p8_small_fail_q     <= p7_small_fail_q;
      p8_pad_fail_q       <= p7_pad_fail_q;
      p8_k_full_q         <= p7_k_full_q;
      p8_weight_rows_m1_q <= p7_weight_rows_m1_q;
      p8_khkw_q           <= p7_khkw_q;
      p8_gchp_q           <= p7_gchp_q;
      p8_gocp_q           <= p7_gocp_q;
      p8_ihiw_q           <= p7_ihiw_q;
      p8_ocp_q            <= p7_ocp_q;
      p8_c_step32_q       <= p7_c_step32_q;
      p8_kx_step_q        <= p7_kx_step_q;
      p8_ky_step_q        <= p7_ky_step_q;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 8: range operands, scale pitches and job shape
  // --------------------------------------------------------------------------

  logic                                      p8_m_big;
  logic                                      p8_late_dim_fail;
  logic              [Ranges-1:0]            s8_used;
  logic              [Ranges-1:0]            s8_input;
  logic              [Ranges-1:0][WordW-1:0] s8_lo;
  logic              [Ranges-1:0][   XW-1:0] s8_x1;
  logic              [Ranges-1:0][WordW-1:0] s8_y1;
  logic              [Ranges-1:0][   XW-1:0] s8_x2;
  logic              [Ranges-1:0][WordW-1:0] s8_y2;
  logic              [Ranges-1:0][ SumW-1:0] s8_ext;
  logic                                      s8_pitch_fail;
  scn_cmd_job_load_t                         s8_job;

  assign p8_m_big = p8_m_big_q || |p8_m_full_q[31:DimW];
  assign p8_late_dim_fail = p8_q.geom && (p8_small_fail_q || p8_pad_fail_q || p8_m_big
                                          || (p8_q.kind == KIND_CONV
                                              && |p8_k_full_q[31:DimW]));

  scn_cmd_ranges #(
      .Ranges(Ranges),
      .XW    (XW),
      .ExtW  (SumW)
  ) u_ranges (
      .desc_raw            (p8_desc_q),
      .range_is_dma        (p8_q.dma),
      .range_is_compute    (p8_q.compute),
      .range_kind          (p8_q.kind),
      .range_m_count       (p8_m_full_q[DimW-1:0]),
      .range_k_full        (p8_k_full_q),
      .range_gchp          (p8_gchp_q),
      .range_gocp          (p8_gocp_q),
      .range_weight_rows_m1(p8_weight_rows_m1_q),
      .range_ihiw          (p8_ihiw_q),
      .range_khkw          (p8_khkw_q),
      .range_ocp           (p8_ocp_q),
      .range_ow            (p8_ow_q),
      .range_ox_step       (p8_ox_step_q),
      .range_oy_step       (p8_oy_step_q),
      .range_c_step32      (p8_c_step32_q),
      .range_kx_step       (p8_kx_step_q),
      .range_ky_step       (p8_ky_step_q),
      .range_used          (s8_used),
      .range_input         (s8_input),
      .range_lo            (s8_lo),
      .range_x1            (s8_x1),
      .range_y1            (s8_y1),
      .range_x2            (s8_x2),
      .range_y2            (s8_y2),
      .range_ext           (s8_ext),
      .range_pitch_fail    (s8_pitch_fail),
      .range_job           (s8_job)
  );

  stage_t                                    p9_q;
  logic              [Ranges-1:0]            p9_used_q;
  logic              [Ranges-1:0]            p9_input_q;
  logic              [Ranges-1:0][WordW-1:0] p9_lo_q;
  logic              [Ranges-1:0][   XW-1:0] p9_x1_q;
  logic              [Ranges-1:0][WordW-1:0] p9_y1_q;
  logic              [Ranges-1:0][   XW-1:0] p9_x2_q;
  logic              [Ranges-1:0][WordW-1:0] p9_y2_q;
  logic              [Ranges-1:0][ SumW-1:0] p9_ext_q;
  logic                                      p9_pitch_fail_q;
  scn_cmd_job_load_t                         p9_job_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p9_q <= '0;
    end else begin
      p9_q.valid <= p8_q.valid;
      if (p8_q.valid) begin
        p9_q                <= p8_q;
        p9_q.dimension_fail <= p8_q.dimension_fail || p8_late_dim_fail;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (p8_q.valid) begin
      p9_used_q       <= s8_used;
      p9_input_q      <= s8_input;
      p9_lo_q         <= s8_lo;
      p9_x1_q         <= s8_x1;
      p9_y1_q         <= s8_y1;
      p9_x2_q         <= s8_x2;
      p9_y2_q         <= s8_y2;
      p9_ext_q        <= s8_ext;
      p9_pitch_fail_q <= s8_pitch_fail;
      p9_job_q        <= s8_job;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 9: multiplies
  // --------------------------------------------------------------------------

  // A count past 16 bits with a non-zero pitch spans more than the
  // scratchpad, so it fails without a wider product
  logic [Ranges-1:0] p9_big;

  always_comb begin
    for (int r = 0; r < Ranges; r++) begin
      p9_big[r] = p9_used_q[r] && ((|p9_x1_q[r][XW-1:WordW] && |p9_y1_q[r])
                                   || (|p9_x2_q[r][XW-1:WordW] && |p9_y2_q[r]));
    end
  end

  stage_t                                       p10_q;
  logic              [Ranges-1:0]               p10_used_q;
  logic              [Ranges-1:0]               p10_input_q;
  logic              [Ranges-1:0][   WordW-1:0] p10_lo_q;
  logic              [Ranges-1:0][ProductW-1:0] p10_prod1_q;
  logic              [Ranges-1:0][ProductW-1:0] p10_prod2_q;
  logic              [Ranges-1:0][    SumW-1:0] p10_ext_q;
  logic                                         p10_big_q;
  logic                                         p10_pitch_fail_q;
  scn_cmd_job_load_t                            p10_job_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p10_q <= '0;
    end else begin
      p10_q.valid <= p9_q.valid;
      if (p9_q.valid) begin
        p10_q <= p9_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (p9_q.valid) begin
      p10_used_q       <= p9_used_q;
      p10_input_q      <= p9_input_q;
      p10_lo_q         <= p9_lo_q;
      p10_ext_q        <= p9_ext_q;
      p10_big_q        <= |p9_big;
      p10_pitch_fail_q <= p9_pitch_fail_q;
      p10_job_q        <= p9_job_q;
      for (int r = 0; r < Ranges; r++) begin
        p10_prod1_q[r] <= p9_x1_q[r][WordW-1:0] * p9_y1_q[r];
        p10_prod2_q[r] <= p9_x2_q[r][WordW-1:0] * p9_y2_q[r];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stage 10: first adds
  // --------------------------------------------------------------------------

  stage_t                                    p11_q;
  logic              [Ranges-1:0]            p11_used_q;
  logic              [Ranges-1:0]            p11_input_q;
  logic              [Ranges-1:0][WordW-1:0] p11_lo_q;
  logic              [Ranges-1:0][ SumW-1:0] p11_sum_q;
  logic              [Ranges-1:0][ SumW-1:0] p11_rest_q;
  logic                                      p11_big_q;
  logic                                      p11_pitch_fail_q;
  scn_cmd_job_load_t                         p11_job_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p11_q <= '0;
    end else begin
      p11_q.valid <= p10_q.valid;
      if (p10_q.valid) begin
        p11_q <= p10_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (p10_q.valid) begin
      p11_used_q       <= p10_used_q;
      p11_input_q      <= p10_input_q;
      p11_lo_q         <= p10_lo_q;
      p11_big_q        <= p10_big_q;
      p11_pitch_fail_q <= p10_pitch_fail_q;
      p11_job_q        <= p10_job_q;
      for (int r = 0; r < Ranges; r++) begin
        p11_sum_q[r]  <= SumW'(p10_lo_q[r]) + SumW'(p10_prod1_q[r]);
        p11_rest_q[r] <= p10_ext_q[r] + SumW'(p10_prod2_q[r]);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stage 11: range end
  // --------------------------------------------------------------------------

  stage_t                                    p12_q;
  logic              [Ranges-1:0]            p12_used_q;
  logic              [Ranges-1:0]            p12_input_q;
  logic              [Ranges-1:0][WordW-1:0] p12_lo_q;
  logic              [Ranges-1:0][ SumW-1:0] p12_hi_q;
  logic                                      p12_big_q;
  logic                                      p12_pitch_fail_q;
  scn_cmd_job_load_t                         p12_job_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p12_q <= '0;
    end else begin
      p12_q.valid <= p11_q.valid;
      if (p11_q.valid) begin
        p12_q <= p11_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (p11_q.valid) begin
      p12_used_q       <= p11_used_q;
      p12_input_q      <= p11_input_q;
      p12_lo_q         <= p11_lo_q;
      p12_big_q        <= p11_big_q;
      p12_pitch_fail_q <= p11_pitch_fail_q;
      p12_job_q        <= p11_job_q;
      for (int r = 0; r < Ranges; r++) begin
        p12_hi_q[r] <= p11_sum_q[r] + p11_rest_q[r];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stage 12: partition and overlap
  // --------------------------------------------------------------------------

  logic               [NumGranules-1:0] granule_mask;
  logic               [     Ranges-1:0] range_fail;
  logic               [   JobSlots-1:0] block_mask;
  scn_cmd_job_entry_t [   JobSlots-1:0] job_table;

  assign granule_mask = host_all_ctx_cfg[p12_q.ctx].granule_mask;
  assign job_table    = ctx_decode_job_table[p12_q.ctx];

  function automatic logic meets(input logic [WordW-1:0] lo, input logic [WordW-1:0] hi,
                                 input scn_cmd_range_t other);
    return lo <= other.hi && other.lo <= hi;
  endfunction

  always_comb begin
    for (int r = 0; r < Ranges; r++) begin
      logic [   GranuleW-1:0] first;
      logic [   GranuleW-1:0] last;
      logic [NumGranules-1:0] touched;
      logic                   overflow;
      first         = p12_lo_q[r][WordW-1:WordW-GranuleW];
      last          = p12_hi_q[r][WordW-1:WordW-GranuleW];
      overflow      = |p12_hi_q[r][SumW-1:WordW];
      touched       = ({NumGranules{1'b1}} << first) & ({NumGranules{1'b1}} >> (5'd31 - last));
      range_fail[r] = p12_used_q[r] && (overflow || |(touched & ~granule_mask));
    end

    for (int e = 0; e < JobSlots; e++) begin
      block_mask[e] = 1'b0;
      for (int r = 0; r < Ranges; r++) begin
        if (p12_input_q[r] && job_table[e].valid) begin
          if (meets(
                  p12_lo_q[r], p12_hi_q[r][WordW-1:0], job_table[e].out_range
              ) || (job_table[e].scale_valid && meets(
                  p12_lo_q[r], p12_hi_q[r][WordW-1:0], job_table[e].scale_range
              )) || (job_table[e].aux_valid && meets(
                  p12_lo_q[r], p12_hi_q[r][WordW-1:0], job_table[e].aux_range
              ))) begin
            block_mask[e] = 1'b1;
          end
        end
      end
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  stage_t            p13_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic              p13_partition_fail_q;
  logic              p13_pitch_fail_q;
  scn_cmd_job_load_t p13_job_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p13_q <= '0;
    end else begin
      p13_q.valid <= p12_q.valid;
      if (p12_q.valid) begin
        p13_q <= p12_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (p12_q.valid) begin
      p13_partition_fail_q     <= |range_fail || p12_big_q;
      p13_pitch_fail_q         <= p12_pitch_fail_q;
      p13_job_q                <= p12_job_q;
      p13_job_q.out_range.lo   <= p12_lo_q[SlotC];
      p13_job_q.out_range.hi   <= p12_hi_q[SlotC][WordW-1:0];
      p13_job_q.scale_valid    <= p12_used_q[SlotCs];
      p13_job_q.scale_range.lo <= p12_lo_q[SlotCs];
      p13_job_q.scale_range.hi <= p12_hi_q[SlotCs][WordW-1:0];
      p13_job_q.aux_valid      <= p12_used_q[SlotAux];
      p13_job_q.aux_range.lo   <= p12_lo_q[SlotAux];
      p13_job_q.aux_range.hi   <= p12_hi_q[SlotAux][WordW-1:0];
      p13_job_q.block_mask     <= block_mask;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 13: result
  // --------------------------------------------------------------------------

  scn_malformed_e result_code;

  always_comb begin
    result_code = scn_malformed_e'(8'd0);
    if (p13_q.opcode_fail) begin
      result_code = MAL_OPCODE;
    end else if (p13_q.reserved_fail) begin
      result_code = MAL_RESERVED;
    end else if (p13_q.dimension_fail) begin
      result_code = MAL_DIMENSION;
    end else if (p13_q.format_fail) begin
      result_code = MAL_FORMAT;
    end else if (p13_q.align_fail) begin
      result_code = MAL_ALIGN;
    end else if (p13_partition_fail_q) begin
      result_code = MAL_PARTITION;
    end else if (p13_pitch_fail_q) begin
      result_code = MAL_SCALE_PITCH;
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
      decode_ctx_result_valid <= p13_q.valid;
      if (p13_q.valid) begin
        decode_ctx_result_ctx  <= p13_q.ctx;
        decode_ctx_result_load <= p13_q.load;
        decode_ctx_result_ptr  <= p13_q.ptr;
        decode_ctx_result_pass <= p13_q.load || result_code == scn_malformed_e'(8'd0);
        decode_ctx_result_code <= result_code;
        decode_ctx_result_job  <= p13_job_q;
      end
    end
  end

endmodule
