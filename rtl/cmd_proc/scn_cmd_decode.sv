// ============================================================================
// scn_cmd_decode.sv
// Descriptor check and job range pipeline
// ============================================================================

module scn_cmd_decode
  import scn_pkg::*;
  import scn_cmd_pkg::*;
#(
    parameter int unsigned NUM_CTX = NumCtx
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  scn_ctx_cfg_t       [ NUM_CTX-1:0]               host_all_ctx_cfg,
    input  logic               [ NUM_CTX-1:0]               ctx_decode_check_req,
    input  logic               [ NUM_CTX-1:0][RingPtrW-1:0] ctx_decode_check_ptr,
    input  logic               [ NUM_CTX-1:0]               ctx_decode_load_req,
    input  logic               [ NUM_CTX-1:0][RingPtrW-1:0] ctx_decode_load_ptr,
    input  scn_cmd_job_entry_t [ NUM_CTX-1:0][JobSlots-1:0] ctx_decode_job_table,
    output logic               [ NUM_CTX-1:0]               decode_ctx_check_gnt,
    output logic               [ NUM_CTX-1:0]               decode_ctx_load_gnt,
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
  localparam int unsigned MulSteps = Ranges;
  localparam int unsigned MulStepW = $clog2(MulSteps);

  typedef scn_cmd_check_stage_t stage_t;

  // --------------------------------------------------------------------------
  // Selection
  // --------------------------------------------------------------------------

  logic [ NUM_CTX-1:0] arb_req;
  logic [ NUM_CTX-1:0] arb_grant;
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
      .N(NUM_CTX)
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

  // Descriptors enter at most once per MulSteps cycles, so the multiply
  // stage below is free whenever the next one reaches it
  logic [MulStepW-1:0] gap_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_q <= '0;
    end else if (sel_valid_q && ram_decode_read_gnt) begin
      gap_q <= MulStepW'(MulSteps - 1);
    end else if (gap_q != '0) begin
      gap_q <= gap_q - MulStepW'(1);
    end
  end

  assign decode_ram_read_req  = sel_valid_q && gap_q == '0;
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
  // Stage 1: field checks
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

  // --------------------------------------------------------------------------
  // Stages 2 to 8: window sizes and group products
  // --------------------------------------------------------------------------

  stage_t                       p8_q;
  logic          [DescBits-1:0] p8_desc_q;
  scn_cmd_geom_t                p8_geom;

  scn_cmd_geom u_geom (
      .geom_in_stage (s1),
      .geom_in_desc  (ram_decode_rdata),
      .geom_out_stage(p8_q),
      .geom_out_desc (p8_desc_q),
      .geom_out      (p8_geom),
      .clk           (clk),
      .rst_n         (rst_n)
  );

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

  assign p8_m_big = p8_geom.m_big || |p8_geom.m_full[31:DimW];
  assign p8_late_dim_fail = p8_q.geom && (p8_geom.small_fail || p8_geom.pad_fail || p8_m_big
                                          || (p8_q.kind == KIND_CONV
                                              && |p8_geom.k_full[31:DimW]));

  scn_cmd_ranges #(
      .Ranges(Ranges),
      .XW    (XW),
      .ExtW  (SumW)
  ) u_ranges (
      .desc_raw            (p8_desc_q),
      .range_is_dma        (p8_q.dma),
      .range_is_compute    (p8_q.compute),
      .range_kind          (p8_q.kind),
      .range_m_count       (p8_geom.m_full[DimW-1:0]),
      .range_k_full        (p8_geom.k_full),
      .range_gchp          (p8_geom.gchp),
      .range_gocp          (p8_geom.gocp),
      .range_weight_rows_m1(p8_geom.weight_rows_m1),
      .range_ihiw          (p8_geom.ihiw),
      .range_khkw          (p8_geom.khkw),
      .range_ocp           (p8_geom.ocp),
      .range_ow            (p8_geom.ow),
      .range_ox_step       (p8_geom.ox_step),
      .range_oy_step       (p8_geom.oy_step),
      .range_c_step32      (p8_geom.c_step32),
      .range_kx_step       (p8_geom.kx_step),
      .range_ky_step       (p8_geom.ky_step),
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

  // One pair of multipliers serves the ranges in turn, range r in step r.
  // The stage registers of stage 9 hold until the last step.
  logic                mul_busy_q;
  logic [MulStepW-1:0] mul_step_q;
  logic                mul_last;

  assign mul_last = mul_busy_q && mul_step_q == MulStepW'(MulSteps - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mul_busy_q <= 1'b0;
      mul_step_q <= '0;
    end else if (p8_q.valid) begin
      mul_busy_q <= 1'b1;
      mul_step_q <= '0;
    end else if (mul_last) begin
      mul_busy_q <= 1'b0;
    end else if (mul_busy_q) begin
      mul_step_q <= mul_step_q + MulStepW'(1);
    end
  end

  logic [   WordW-1:0] mul_x1;
  logic [   WordW-1:0] mul_y1;
  logic [   WordW-1:0] mul_x2;
  logic [   WordW-1:0] mul_y2;
  logic [ProductW-1:0] mul_prod1;
  logic [ProductW-1:0] mul_prod2;

  assign mul_x1    = p9_x1_q[mul_step_q][WordW-1:0];
  assign mul_y1    = p9_y1_q[mul_step_q];
  assign mul_x2    = p9_x2_q[mul_step_q][WordW-1:0];
  assign mul_y2    = p9_y2_q[mul_step_q];
  assign mul_prod1 = mul_x1 * mul_y1;
  assign mul_prod2 = mul_x2 * mul_y2;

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
      p10_q.valid <= 1'b0;
      if (mul_last) begin
        p10_q       <= p9_q;
        p10_q.valid <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (mul_busy_q) begin
      p10_prod1_q[mul_step_q] <= mul_prod1;
      p10_prod2_q[mul_step_q] <= mul_prod2;
    end
    if (mul_last) begin
      p10_used_q       <= p9_used_q;
      p10_input_q      <= p9_input_q;
      p10_lo_q         <= p9_lo_q;
      p10_ext_q        <= p9_ext_q;
      p10_big_q        <= |p9_big;
      p10_pitch_fail_q <= p9_pitch_fail_q;
      p10_job_q        <= p9_job_q;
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
