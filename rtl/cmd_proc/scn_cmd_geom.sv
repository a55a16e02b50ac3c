// ============================================================================
// scn_cmd_geom.sv
// Window output size and group products of a descriptor
// ============================================================================

module scn_cmd_geom
  import scn_pkg::*;
  import scn_cmd_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  scn_cmd_check_stage_t                geom_in_stage,
    input  logic                 [DescBits-1:0] geom_in_desc,
    output scn_cmd_check_stage_t                geom_out_stage,
    output logic                 [DescBits-1:0] geom_out_desc,
    output scn_cmd_geom_t                       geom_out
);

  localparam int unsigned NumW = 18;
  localparam int unsigned QuotW = 17;
  localparam int unsigned Stages = 7;

  // Values carried down the stages, each stage filling in its own
  typedef struct packed {
    logic [DescBits-1:0] desc;
    logic [QuotW-1:0]    sum_h;
    logic [QuotW-1:0]    sum_w;
    logic [11:0]         ocp32;
    logic [5:0]          kstep32;
    logic [11:0]         ext_h_m1;
    logic [11:0]         ext_w_m1;
    logic [31:0]         gocp_m1;
    logic [DimW-1:0]     oc_m1;
    logic [5:0]          pos_step;
    logic [NumW-1:0]     num_h;
    logic [NumW-1:0]     num_w;
    logic [QuotW-1:0]    quot_h;
    logic [QuotW-1:0]    quot_w;
    logic [3:0]          rest_h;
    logic [3:0]          rest_w;
    logic [NumW-1:0]     oh;
    logic [NumW-1:0]     ow;
    scn_cmd_geom_t       out;
  } carry_t;

  scn_cmd_check_stage_t [  Stages:1] stage_q;
  carry_t               [  Stages:1] carry_q;
  carry_t               [Stages-1:0] carry;

  // CONV and the DWCONV subop keep their image and kernel at the same place
  /* verilator lint_off UNUSEDSIGNAL */
  scn_desc_conv_t       [  Stages:0] conv;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int s = 0; s <= Stages; s++) begin
      conv[s] = scn_desc_conv_t'((s == 0) ? geom_in_desc : carry_q[s].desc);
    end
  end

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

  // --------------------------------------------------------------------------
  // Stage logic
  // --------------------------------------------------------------------------

  logic [11:0] short_kstep;
  logic [11:0] short_kx0;
  logic [11:0] short_kx1;
  logic [11:0] short_row;
  logic [27:0] groups_ocp32;
  logic [27:0] groups_m1_ocp32;
  logic [QuotW+3:0] div_h_hi;
  logic [QuotW+3:0] div_w_hi;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [QuotW+3:0] div_h_lo;
  logic [QuotW+3:0] div_w_lo;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [DimW-1:0] ow_sat;

  assign short_kstep = short_divide(carry_q[1].kstep32, conv[1].ch_pitch >> 5);
  assign short_kx0 = short_divide(carry_q[2].pos_step, DimW'(conv[2].kernel.kw));
  assign short_kx1 = short_divide(carry_q[2].pos_step + 6'd1, DimW'(conv[2].kernel.kw));
  assign groups_ocp32 = 28'(conv[1].groups) * 28'(carry_q[1].ocp32);
  assign groups_m1_ocp32 = 28'(conv[1].groups - DimW'(1)) * 28'(carry_q[1].ocp32);
  assign div_h_hi = divide_steps(
      carry_q[3].num_h[QuotW-1:0], '0, '0, conv[3].kernel.stride_h, 16, 8
  );
  assign div_w_hi = divide_steps(
      carry_q[3].num_w[QuotW-1:0], '0, '0, conv[3].kernel.stride_w, 16, 8
  );
  assign div_h_lo = divide_steps(
      carry_q[4].num_h[QuotW-1:0],
      carry_q[4].quot_h,
      carry_q[4].rest_h,
      conv[4].kernel.stride_h,
      7,
      0
  );
  assign div_w_lo = divide_steps(
      carry_q[4].num_w[QuotW-1:0],
      carry_q[4].quot_w,
      carry_q[4].rest_w,
      conv[4].kernel.stride_w,
      7,
      0
  );
  assign ow_sat = |carry_q[6].ow[NumW-1:DimW] ? '1 : carry_q[6].ow[DimW-1:0];
  assign short_row = short_divide(6'd32, ow_sat);

  always_comb begin
    carry = '0;

    // Padded sizes and the run count of the output channels
    carry[0].desc = geom_in_desc;
    carry[0].sum_h   = QuotW'(conv[0].ih) + QuotW'(conv[0].pad.pad_top)
                     + QuotW'(conv[0].pad.pad_bottom);
    carry[0].sum_w   = QuotW'(conv[0].iw) + QuotW'(conv[0].pad.pad_left)
                     + QuotW'(conv[0].pad.pad_right);
    carry[0].ocp32 = 12'((conv[0].oc - DimW'(1)) >> 5) + 12'd1;
    carry[0].kstep32 = (conv[0].fmt.a_fmt == ELEM_E2M1) ? 6'd16 : 6'd8;

    // Kernel extents and group products, saturated past 32 bits
    carry[1] = carry_q[1];
    carry[1].ext_h_m1 = 12'(conv[1].kernel.dilation_h) * 12'(conv[1].kernel.kh - 8'd1);
    carry[1].ext_w_m1 = 12'(conv[1].kernel.dilation_w) * 12'(conv[1].kernel.kw - 8'd1);
    carry[1].out.khkw = conv[1].kernel.kh * conv[1].kernel.kw;
    carry[1].out.gchp = conv[1].groups * conv[1].ch_pitch;
    carry[1].out.gocp = groups_ocp32[27] ? '1 : {groups_ocp32[26:0], 5'd0};
    carry[1].gocp_m1 = groups_m1_ocp32[27] ? '1 : {groups_m1_ocp32[26:0], 5'd0};
    carry[1].out.ihiw = conv[1].ih * conv[1].iw;
    carry[1].oc_m1 = conv[1].oc - DimW'(1);
    carry[1].out.ocp = DimW'({carry_q[1].ocp32, 5'd0});
    carry[1].pos_step = short_kstep[11:6];
    carry[1].out.c_step32 = short_kstep[5:0];

    // The numerator of the output size is the padded size minus the kernel
    // extent, negative when the padded image is smaller than the kernel
    carry[2] = carry_q[2];
    carry[2].num_h = NumW'(carry_q[2].sum_h) + ~NumW'(carry_q[2].ext_h_m1);
    carry[2].num_w = NumW'(carry_q[2].sum_w) + ~NumW'(carry_q[2].ext_w_m1);
    carry[2].out.pad_fail = 12'(conv[2].pad.pad_top) > carry_q[2].ext_h_m1
                          || 12'(conv[2].pad.pad_bottom) > carry_q[2].ext_h_m1
                          || 12'(conv[2].pad.pad_left) > carry_q[2].ext_w_m1
                          || 12'(conv[2].pad.pad_right) > carry_q[2].ext_w_m1;
    carry[2].out.k_full = carry_q[2].out.khkw * conv[2].ch_pitch;
    carry[2].out.weight_rows_m1 = carry_q[2].gocp_m1 + 32'(carry_q[2].oc_m1);
    carry[2].out.kx_step[0] = short_kx0[5:0];
    carry[2].out.kx_step[1] = short_kx1[5:0];
    carry[2].out.ky_step[0] = short_kx0[11:6];
    carry[2].out.ky_step[1] = short_kx1[11:6];

    // Output size over two stages of long division
    carry[3] = carry_q[3];
    carry[3].quot_h = div_h_hi[QuotW+3:4];
    carry[3].rest_h = div_h_hi[3:0];
    carry[3].quot_w = div_w_hi[QuotW+3:4];
    carry[3].rest_w = div_w_hi[3:0];

    carry[4] = carry_q[4];
    carry[4].quot_h = div_h_lo[QuotW+3:4];
    carry[4].quot_w = div_w_lo[QuotW+3:4];
    carry[4].out.small_fail = carry_q[4].num_h[NumW-1] || carry_q[4].num_w[NumW-1];

    carry[5] = carry_q[5];
    carry[5].oh = NumW'(carry_q[5].quot_h) + NumW'(1);
    carry[5].ow = NumW'(carry_q[5].quot_w) + NumW'(1);

    // M and the step of the output pixel over one row tile
    carry[6] = carry_q[6];
    carry[6].out.m_full = carry_q[6].oh[DimW-1:0] * carry_q[6].ow[DimW-1:0];
    carry[6].out.m_big = |carry_q[6].oh[NumW-1:DimW] || |carry_q[6].ow[NumW-1:DimW];
    carry[6].out.ow = ow_sat;
    carry[6].out.ox_step = short_row[5:0];
    carry[6].out.oy_step = short_row[11:6];
  end

  // --------------------------------------------------------------------------
  // Stage registers
  // --------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q <= '0;
    end else begin
      for (int s = 1; s <= Stages; s++) begin
        stage_q[s].valid <= (s == 1) ? geom_in_stage.valid : stage_q[s-1].valid;
        if ((s == 1) ? geom_in_stage.valid : stage_q[s-1].valid) begin
          stage_q[s] <= (s == 1) ? geom_in_stage : stage_q[s-1];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 1; s <= Stages; s++) begin
      if ((s == 1) ? geom_in_stage.valid : stage_q[s-1].valid) begin
        carry_q[s] <= carry[s-1];
      end
    end
  end

  assign geom_out_stage = stage_q[Stages];
  assign geom_out_desc  = carry_q[Stages].desc;
  assign geom_out       = carry_q[Stages].out;

endmodule
