// ============================================================================
// scn_cmd_tile_base.sv
// Tile bases and multiplier operands per job kind
// ============================================================================

module scn_cmd_tile_base
  import scn_pkg::*;
  import scn_cmd_pkg::*;
(
    input  logic               [DescBits-1:0] base_desc,
    /* verilator lint_off UNUSEDSIGNAL */
    input  scn_cmd_run_t                      base_run,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                              base_vec,
    input  logic               [    CtxW-1:0] base_ctx,
    input  logic               [  EpochW-1:0] base_epoch,
    /* verilator lint_off UNUSEDSIGNAL */
    input  scn_ctx_cfg_t                      base_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    output scn_cmd_tile_base_t                base_out
);

  localparam int unsigned AddrW = SpadAddrW;
  localparam logic [AddrW-1:0] ScratchScales = AddrW'(12'h400);
  localparam logic [AddrW-1:0] ScratchOut = AddrW'(12'h800);

  /* verilator lint_off UNUSEDSIGNAL */
  scn_desc_gemm_t gemm;
  scn_desc_conv_t conv;
  scn_desc_attn_t attn;
  scn_desc_vec_t  vec;
  /* verilator lint_on UNUSEDSIGNAL */

  assign gemm = scn_desc_gemm_t'(base_desc);
  assign conv = scn_desc_conv_t'(base_desc);
  assign attn = scn_desc_attn_t'(base_desc);
  assign vec  = scn_desc_vec_t'(base_desc);


  scn_cmd_tile_base_t             g1;
  logic               [AddrW-1:0] m_row;
  logic               [AddrW-1:0] k_byte;
  logic               [     16:0] m_start;
  logic               [     16:0] n_start;
  logic               [     16:0] k_start;
  logic               [AddrW-1:0] conv_col;
  logic               [AddrW-1:0] out_col;
  logic               [AddrW-1:0] vec_in_col;
  logic               [      3:0] out_fmt;
  logic                           out_nvfp4;

  // One K range is 256 bytes in every format, and a row tile is 32 rows
  assign m_row   = AddrW'({base_run.m_idx, 5'd0});
  assign k_byte  = AddrW'({base_run.k_idx, 8'd0});
  assign m_start = {1'b0, base_run.m_idx, 5'd0};
  assign n_start = {1'b0, base_run.n_idx, 5'd0};

  always_comb begin
    case (base_run.kind)
      KIND_CONV: out_fmt = conv.fmt.out_fmt;
      KIND_ATTN: out_fmt = attn.fmt.out_fmt;
      KIND_VECTOR: out_fmt = vec.fmt.out_fmt;
      default: out_fmt = gemm.fmt.out_fmt;
    endcase
  end
  assign out_nvfp4 = out_fmt == 4'(OUT_NVFP4);

  // Byte offset of a column run in a row of the output format
  function automatic logic [AddrW-1:0] col_bytes(input logic [3:0] fmt,
                                                 input logic [AddrW-1:0] col);
    case (fmt)
      4'(OUT_FP32):                 return col << 2;
      4'(OUT_MXFP4), 4'(OUT_NVFP4): return col >> 1;
      default:                      return col;
    endcase
  endfunction

  assign conv_col   = AddrW'(base_run.col);
  assign out_col    = col_bytes(out_fmt, AddrW'(n_start));
  assign vec_in_col = col_bytes(vec.fmt.in_fmt, AddrW'(n_start));

  always_comb begin
    g1           = '0;
    g1.vec       = base_vec;
    g1.kind      = base_run.kind;
    g1.pv        = base_run.pv;
    g1.ctx       = base_ctx;
    g1.epoch     = base_epoch;
    g1.high_prio = base_cfg.high_prio;
    g1.job_id    = ring_index(base_run.ptr, base_cfg.ring_log2);
    g1.save_addr = base_cfg.save_base;
    g1.first_k   = base_run.k_idx == '0;
    g1.last_k    = base_run.k_idx == base_run.k_last;
    g1.first_key = base_run.n_idx == '0;
    g1.last_key  = base_run.n_idx == base_run.n_last;
    g1.oy        = base_run.oy;
    g1.ox        = base_run.ox;
    g1.ky        = base_run.ky;
    g1.kx        = base_run.kx;
    g1.c         = base_run.c;
    g1.ow        = base_run.step.ow;
    g1.chp       = base_run.step.chp;
    k_start      = '0;

    case (base_run.kind)
      KIND_CONV: begin
        g1.e2m1 = conv.fmt.a_fmt == ELEM_E2M1;
        k_start = g1.e2m1 ? {base_run.k_idx, 9'd0} : {1'b0, base_run.k_idx, 8'd0};
        g1.base[TileSlotA] = AddrW'({conv.in.addr16, 4'd0})
                       + (g1.e2m1 ? AddrW'(base_run.g_chp >> 1) : AddrW'(base_run.g_chp));
        g1.base[TileSlotB] = AddrW'({conv.weight.addr16, 4'd0}) + k_byte;
        g1.x[TileSlotB] = DimW'(conv_col);
        g1.y[TileSlotB] = conv.weight.pitch16;
        g1.shift[TileSlotB] = 4'd4;
        g1.base[TileSlotOut] = AddrW'({conv.out.addr16, 4'd0}) + col_bytes(out_fmt, conv_col);
        g1.x[TileSlotOut] = DimW'(base_run.m_idx);
        g1.y[TileSlotOut] = conv.out.pitch16;
        g1.shift[TileSlotOut] = 4'd9;
        g1.base[TileSlotAs] = AddrW'({conv.in_scale.addr16, 4'd0});
        g1.x[TileSlotAs] = (conv.fmt.scale_mode == SCALE_E4M3_16) ? DimW'(base_run.g_chp >> 4)
                                                               : DimW'(base_run.g_chp >> 5);
        g1.y[TileSlotAs] = conv.in_scale.pitch16;
        g1.shift[TileSlotAs] = 4'd4;
        g1.base[TileSlotBs] = AddrW'({conv.w_scale.addr16, 4'd0}) + conv_col;
        g1.x[TileSlotBs] = DimW'(base_run.k_idx);
        g1.y[TileSlotBs] = conv.w_scale.pitch16;
        g1.shift[TileSlotBs] = !g1.e2m1 ? 4'd7 : (conv.fmt.scale_mode == SCALE_E4M3_16) ? 4'd9 : 4'd8;
        g1.base[TileSlotOs] = AddrW'({conv.out_scale.addr16, 4'd0}) + m_row;
        g1.x[TileSlotOs] = out_nvfp4 ? DimW'(conv_col >> 4) : DimW'(conv_col >> 5);
        g1.y[TileSlotOs] = conv.out_scale.pitch16;
        g1.shift[TileSlotOs] = 4'd4;
        g1.bias_addr = AddrW'({conv.bias_addr16, 4'd0}) + (conv_col << 2);
        g1.col_scale_addr = AddrW'({conv.col_scale_addr16, 4'd0}) + (conv_col << 2);
        g1.k_rest = {1'b0, base_run.step.k} - k_start;
        g1.m_rest = {1'b0, base_run.step.m} - m_start;
        g1.n_rest = {1'b0, conv.oc} - n_start;
        g1.last_block = base_run.m_idx == base_run.m_last && base_run.n_idx == base_run.n_last
                      && base_run.g_idx == base_run.g_last;
      end

      KIND_ATTN: begin
        g1.e2m1   = attn.fmt.q_fmt == ELEM_E2M1;
        k_start   = g1.e2m1 ? {base_run.k_idx, 9'd0} : {1'b0, base_run.k_idx, 8'd0};
        g1.o_addr = AddrW'({attn.scratch_addr16, 4'd0}) + AddrW'({base_run.j_idx, 7'd0});
        if (!base_run.pv) begin
          g1.base[TileSlotA] = AddrW'({attn.q.addr16, 4'd0}) + k_byte;
          g1.x[TileSlotA] = DimW'(base_run.m_idx);
          g1.y[TileSlotA] = attn.q.pitch16;
          g1.shift[TileSlotA] = 4'd9;
          g1.base[TileSlotB] = AddrW'({attn.k.addr16, 4'd0}) + k_byte;
          g1.x[TileSlotB] = DimW'(base_run.n_idx);
          g1.y[TileSlotB] = attn.k.pitch16;
          g1.shift[TileSlotB] = 4'd9;
          g1.base[TileSlotAs] = AddrW'({attn.q_scale.addr16, 4'd0}) + m_row;
          g1.x[TileSlotAs] = DimW'(base_run.k_idx);
          g1.y[TileSlotAs] = attn.q_scale.pitch16;
          g1.shift[TileSlotAs] = g1.e2m1 ? 4'd8 : 4'd7;
          g1.base[TileSlotBs] = AddrW'({attn.k_scale.addr16, 4'd0}) + AddrW'(n_start);
          g1.x[TileSlotBs] = DimW'(base_run.k_idx);
          g1.y[TileSlotBs] = attn.k_scale.pitch16;
          g1.shift[TileSlotBs] = g1.e2m1 ? 4'd8 : 4'd7;
          g1.base[TileSlotOut] = AddrW'({attn.scratch_addr16, 4'd0});
          g1.base[TileSlotOs] = AddrW'({attn.scratch_addr16, 4'd0}) + ScratchScales;
        end else begin
          g1.base[TileSlotA] = AddrW'({attn.scratch_addr16, 4'd0});
          g1.base[TileSlotAs] = AddrW'({attn.scratch_addr16, 4'd0}) + ScratchScales;
          g1.base[TileSlotB] = AddrW'({attn.v.addr16, 4'd0}) + AddrW'({base_run.j_idx, 5'd0});
          g1.x[TileSlotB] = DimW'(base_run.n_idx);
          g1.y[TileSlotB] = attn.v.pitch16;
          g1.shift[TileSlotB] = 4'd9;
          g1.base[TileSlotBs] = AddrW'({attn.v_scale.addr16, 4'd0}) + AddrW'({base_run.j_idx, 5'd0});
          g1.x[TileSlotBs] = DimW'(base_run.n_idx);
          g1.y[TileSlotBs] = attn.v_scale.pitch16;
          g1.shift[TileSlotBs] = 4'd4;
          if (g1.last_key) begin
            g1.base[TileSlotOut] = AddrW'({attn.out.addr16, 4'd0}) +
                col_bytes(out_fmt, AddrW'({base_run.j_idx, 5'd0}));
            g1.x[TileSlotOut] = DimW'(base_run.m_idx);
            g1.y[TileSlotOut] = attn.out.pitch16;
            g1.shift[TileSlotOut] = 4'd9;
            g1.base[TileSlotOs] = AddrW'({attn.out_scale.addr16, 4'd0}) + m_row;
            g1.x[TileSlotOs] = out_nvfp4 ? DimW'({base_run.j_idx, 1'b0}) : DimW'(base_run.j_idx);
            g1.y[TileSlotOs] = attn.out_scale.pitch16;
            g1.shift[TileSlotOs] = 4'd4;
          end else begin
            // The multiplier adds the 0x800 offset of the output block
            g1.base[TileSlotOut] = g1.o_addr;
            g1.x[TileSlotOut] = DimW'(1);
            g1.y[TileSlotOut] = DimW'(ScratchOut >> 4);
            g1.shift[TileSlotOut] = 4'd4;
          end
        end
        // A PV tile is one K range of at most 32 keys
        if (base_run.pv) begin
          g1.first_k = 1'b1;
          g1.last_k  = 1'b1;
        end
        g1.k_rest = base_run.pv ? 17'd32 : {1'b0, attn.d} - k_start;
        g1.m_rest = {1'b0, attn.lq} - m_start;
        g1.keys_rest = {1'b0, attn.lk} - n_start;
        g1.n_rest = base_run.pv ? 17'd32 : g1.keys_rest;
        g1.last_block = base_run.pv && g1.last_key && base_run.m_idx == base_run.m_last && base_run.j_idx == base_run.j_last;
      end

      KIND_VECTOR: begin
        if (vec.hdr.subop == 8'(VOP_DWCONV)) begin
          g1.base[TileSlotA] = AddrW'({vec.in.addr16, 4'd0}) + vec_in_col;
          g1.base[TileSlotAs] = AddrW'({vec.in_scale.addr16, 4'd0});
          g1.m_rest = {1'b0, base_run.step.m} - m_start;
          g1.n_rest = {1'b0, vec.channels} - n_start;
        end else begin
          g1.base[TileSlotA] = AddrW'({vec.in.addr16, 4'd0}) + vec_in_col;
          g1.x[TileSlotA] = DimW'(base_run.m_idx);
          g1.y[TileSlotA] = vec.in.pitch16;
          g1.shift[TileSlotA] = 4'd9;
          g1.base[TileSlotAs] = AddrW'({vec.in_scale.addr16, 4'd0}) + m_row;
          g1.m_rest = {1'b0, vec.rows} - m_start;
          g1.n_rest = {1'b0, vec.cols} - n_start;
        end
        g1.x[TileSlotAs] = DimW'(base_run.n_idx);
        g1.y[TileSlotAs] = vec.in_scale.pitch16;
        g1.shift[TileSlotAs] = 4'd4;
        g1.base[TileSlotOut] = AddrW'({vec.out.addr16, 4'd0}) + out_col;
        g1.x[TileSlotOut] = DimW'(base_run.m_idx);
        g1.y[TileSlotOut] = vec.out.pitch16;
        g1.shift[TileSlotOut] = 4'd9;
        g1.base[TileSlotOs] = AddrW'({vec.out_scale.addr16, 4'd0}) + m_row;
        g1.x[TileSlotOs] = out_nvfp4 ? DimW'({base_run.n_idx, 1'b0}) : DimW'(base_run.n_idx);
        g1.y[TileSlotOs] = vec.out_scale.pitch16;
        g1.shift[TileSlotOs] = 4'd4;
        g1.base[TileSlotB] = AddrW'({vec.w_addr16, 4'd0}) + AddrW'({base_run.n_idx, 7'd0});
        g1.bias_addr = AddrW'({vec.param_b_addr16, 4'd0}) + AddrW'({base_run.n_idx, 7'd0});
        g1.col_scale_addr = AddrW'({vec.param_a_addr16, 4'd0}) + AddrW'({base_run.n_idx, 7'd0});
        g1.last_block = base_run.m_idx == base_run.m_last && base_run.n_idx == base_run.n_last;
      end

      default: begin
        g1.e2m1 = gemm.fmt.a_fmt == ELEM_E2M1;
        k_start = g1.e2m1 ? {base_run.k_idx, 9'd0} : {1'b0, base_run.k_idx, 8'd0};
        g1.base[TileSlotA] = gemm.a_addr + k_byte;
        g1.x[TileSlotA] = DimW'(base_run.m_idx);
        g1.y[TileSlotA] = gemm.a_pitch16;
        g1.shift[TileSlotA] = 4'd9;
        if (gemm.fmt.b_kn) begin
          g1.base[TileSlotB] = gemm.b_addr + ((gemm.fmt.b_fmt == ELEM_E2M1) ? AddrW'({base_run.n_idx, 4'd0})
                                                                        : AddrW'({base_run.n_idx, 5'd0}));
          g1.x[TileSlotB] = DimW'(base_run.k_idx);
          g1.shift[TileSlotB] = (gemm.fmt.b_fmt == ELEM_E2M1) ? 4'd13 : 4'd12;
        end else begin
          g1.base[TileSlotB] = gemm.b_addr + k_byte;
          g1.x[TileSlotB] = DimW'(base_run.n_idx);
          g1.shift[TileSlotB] = 4'd9;
        end
        g1.y[TileSlotB] = gemm.b_pitch16;
        g1.base[TileSlotOut] = gemm.out_addr + out_col;
        g1.x[TileSlotOut] = DimW'(base_run.m_idx);
        g1.y[TileSlotOut] = gemm.out_pitch16;
        g1.shift[TileSlotOut] = 4'd9;
        g1.base[TileSlotAs] = gemm.a_scale_addr + m_row;
        g1.x[TileSlotAs] = DimW'(base_run.k_idx);
        g1.y[TileSlotAs] = gemm.a_scale_pitch16;
        g1.shift[TileSlotAs] = !g1.e2m1 ? 4'd7 : (gemm.fmt.scale_mode == SCALE_E4M3_16) ? 4'd9 : 4'd8;
        g1.base[TileSlotBs] = gemm.b_scale_addr + AddrW'(n_start);
        g1.x[TileSlotBs] = DimW'(base_run.k_idx);
        g1.y[TileSlotBs] = gemm.b_scale_pitch16;
        g1.shift[TileSlotBs] = g1.shift[TileSlotAs];
        g1.base[TileSlotOs] = gemm.out_scale_addr + m_row;
        g1.x[TileSlotOs] = DimW'(base_run.n_idx);
        g1.y[TileSlotOs] = gemm.a_scale_pitch16;
        g1.shift[TileSlotOs] = out_nvfp4 ? 4'd5 : 4'd4;
        g1.bias_addr = gemm.bias_addr + AddrW'({base_run.n_idx, 7'd0});
        g1.col_scale_addr = gemm.w14[AddrW-1:0] + AddrW'({base_run.n_idx, 7'd0});
        g1.k_rest = {1'b0, gemm.k} - k_start;
        g1.m_rest = {1'b0, gemm.m} - m_start;
        g1.n_rest = {1'b0, gemm.n} - n_start;
        g1.last_block = base_run.m_idx == base_run.m_last && base_run.n_idx == base_run.n_last;
      end
    endcase
  end


  assign base_out = g1;

endmodule
