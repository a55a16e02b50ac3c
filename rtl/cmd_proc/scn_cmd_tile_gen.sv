// ============================================================================
// scn_cmd_tile_gen.sv
// Shared GEMM tile generator
// ============================================================================

module scn_cmd_tile_gen
  import scn_pkg::*;
  import scn_cmd_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  scn_ctx_cfg_t  [  NumCtx-1:0]             host_all_ctx_cfg,
    input  logic          [  NumCtx-1:0][EpochW-1:0] fault_all_epoch,
    input  logic          [  NumCtx-1:0]             fault_all_clear,
    input  logic          [  NumCtx-1:0]             sched_tile_grant,
    input  scn_cmd_run_t  [  NumCtx-1:0]             ctx_tile_run,
    output logic                                     tile_ram_read_req,
    output logic          [RamAddrW-1:0]             tile_ram_read_addr,
    input  logic                                     ram_tile_read_gnt,
    input  logic          [DescBits-1:0]             ram_tile_rdata,
    output logic                                     cmd_stg_tile_valid,
    input  logic                                     cmd_stg_tile_ready,
    output scn_tile_cmd_t                            cmd_stg_tile
);

  localparam int unsigned AddrW = SpadAddrW;
  localparam int unsigned ProdW = 2 * DimW;
  localparam int unsigned ShiftW = 4;

  // --------------------------------------------------------------------------
  // Grant selection
  // --------------------------------------------------------------------------

  logic [NumCtx-1:0]             pending_q;
  logic [NumCtx-1:0][EpochW-1:0] pending_epoch_q;
  logic [NumCtx-1:0]             arb_grant;
  logic [  CtxW-1:0]             arb_index;
  logic                          arb_valid;
  logic                          select;
  logic                          sel_valid_q;
  logic [  CtxW-1:0]             sel_ctx_q;
  logic                          g1_valid_q;
  logic                          g2_valid_q;
  logic                          g3_valid_q;
  logic                          idle;

  assign idle   = !sel_valid_q && !g1_valid_q && !g2_valid_q && !g3_valid_q && !cmd_stg_tile_valid;
  assign select = arb_valid && idle;

  scn_rr_arb #(
      .N(NumCtx)
  ) u_tile_arb (
      .clk         (clk),
      .rst_n       (rst_n),
      .req         (pending_q),
      .grant_accept(select),
      .grant       (arb_grant),
      .grant_index (arb_index),
      .grant_valid (arb_valid)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q       <= '0;
      pending_epoch_q <= '0;
      sel_valid_q     <= 1'b0;
      sel_ctx_q       <= '0;
    end else begin
      pending_q <= (pending_q & ~(select ? arb_grant : '0) & ~fault_all_clear) | sched_tile_grant;
      for (int c = 0; c < NumCtx; c++) begin
        if (sched_tile_grant[c]) begin
          pending_epoch_q[c] <= fault_all_epoch[c];
        end
      end
      if (select) begin
        sel_valid_q <= 1'b1;
        sel_ctx_q   <= arb_index;
      end else if (ram_tile_read_gnt) begin
        sel_valid_q <= 1'b0;
      end
    end
  end

  assign tile_ram_read_req  = sel_valid_q;
  assign tile_ram_read_addr = {sel_ctx_q, ctx_tile_run[sel_ctx_q].ptr[SlotW-1:0]};

  // --------------------------------------------------------------------------
  // Stage 1: offsets and multiplier operands
  // --------------------------------------------------------------------------

  scn_desc_gemm_t        desc;
  /* verilator lint_off UNUSEDSIGNAL */
  scn_cmd_run_t          run;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                  e2m1;
  logic                  fp32_out;
  logic                  nibble_out;
  logic           [16:0] k_start;

  assign desc       = scn_desc_gemm_t'(ram_tile_rdata);
  assign run        = ctx_tile_run[sel_ctx_q];
  assign e2m1       = desc.fmt.a_fmt == ELEM_E2M1;
  assign fp32_out   = desc.fmt.out_fmt == OUT_FP32;
  assign nibble_out = desc.fmt.out_fmt == OUT_MXFP4 || desc.fmt.out_fmt == OUT_NVFP4;
  assign k_start    = e2m1 ? {run.k_idx, 9'd0} : {1'b0, run.k_idx, 8'd0};

  typedef struct packed {
    logic [AddrW-1:0]  a_base;
    logic [AddrW-1:0]  b_base;
    logic [AddrW-1:0]  out_base;
    logic [AddrW-1:0]  a_scale_base;
    logic [AddrW-1:0]  b_scale_base;
    logic [AddrW-1:0]  out_scale_base;
    logic [DimW-1:0]   a_x;
    logic [DimW-1:0]   b_x;
    logic [DimW-1:0]   out_x;
    logic [DimW-1:0]   scale_x;
    logic [DimW-1:0]   out_scale_x;
    logic [ShiftW-1:0] b_shift;
    logic [ShiftW-1:0] scale_shift;
    logic [ShiftW-1:0] out_scale_shift;
    logic [16:0]       k_rest;
    logic [16:0]       m_rest;
    logic [16:0]       n_rest;
    logic              e2m1;
    logic              first_k;
    logic              last_k;
    logic              last_block;
    logic [CtxW-1:0]   ctx;
    logic [EpochW-1:0] epoch;
    logic              high_prio;
    logic [JobIdW-1:0] job_id;
    logic [AddrW-1:0]  save_addr;
    logic [AddrW-1:0]  bias_addr;
    logic [AddrW-1:0]  col_scale_addr;
  } stage1_t;

  stage1_t        g1;
  stage1_t        g2_q;
  scn_desc_gemm_t g2_desc_q;

  always_comb begin
    g1.a_base = desc.a_addr + AddrW'({run.k_idx, 8'd0});
    g1.b_base         = desc.fmt.b_kn
                      ? desc.b_addr + (e2m1 ? AddrW'({run.n_idx, 4'd0}) : AddrW'({run.n_idx, 5'd0}))
                      : desc.b_addr + AddrW'({run.k_idx, 8'd0});
    g1.out_base       = desc.out_addr + (fp32_out   ? AddrW'({run.n_idx, 7'd0})
                                       : nibble_out ? AddrW'({run.n_idx, 4'd0})
                                       :              AddrW'({run.n_idx, 5'd0}));
    g1.a_scale_base = desc.a_scale_addr + AddrW'({run.m_idx, 5'd0});
    g1.b_scale_base = desc.b_scale_addr + AddrW'({run.n_idx, 5'd0});
    g1.out_scale_base = desc.out_scale_addr + AddrW'({run.m_idx, 5'd0});
    g1.bias_addr = desc.bias_addr + AddrW'({run.n_idx, 7'd0});
    g1.col_scale_addr = desc.w14[AddrW-1:0] + AddrW'({run.n_idx, 7'd0});

    g1.a_x = DimW'(run.m_idx);
    g1.b_x = desc.fmt.b_kn ? DimW'(run.k_idx) : DimW'(run.n_idx);
    g1.out_x = DimW'(run.m_idx);
    g1.scale_x = DimW'(run.k_idx);
    g1.out_scale_x = DimW'(run.n_idx);

    // Byte offsets: 32 rows of A, B or C, one K range of B stored K x N,
    // and the scale blocks of one K range or one column tile
    g1.b_shift = desc.fmt.b_kn ? (e2m1 ? 4'd13 : 4'd12) : 4'd9;
    g1.scale_shift = !e2m1 ? 4'd7 : (desc.fmt.scale_mode == SCALE_E4M3_16) ? 4'd9 : 4'd8;
    g1.out_scale_shift = (desc.fmt.out_fmt == OUT_NVFP4) ? 4'd5 : 4'd4;

    g1.k_rest = {1'b0, desc.k} - k_start;
    g1.m_rest = {1'b0, desc.m} - {1'b0, run.m_idx, 5'd0};
    g1.n_rest = {1'b0, desc.n} - {1'b0, run.n_idx, 5'd0};
    g1.e2m1 = e2m1;
    g1.first_k = run.k_idx == '0;
    g1.last_k = run.k_idx == run.k_last;
    g1.last_block = run.m_idx == run.m_last && run.n_idx == run.n_last;
    g1.ctx = sel_ctx_q;
    // The epoch of the grant, so a stop after the grant leaves the tile stale
    g1.epoch = pending_epoch_q[sel_ctx_q];
    g1.high_prio = host_all_ctx_cfg[sel_ctx_q].high_prio;
    g1.job_id = ring_index(run.ptr, host_all_ctx_cfg[sel_ctx_q].ring_log2);
    g1.save_addr = host_all_ctx_cfg[sel_ctx_q].save_base;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      g1_valid_q <= 1'b0;
      g2_valid_q <= 1'b0;
      g3_valid_q <= 1'b0;
    end else begin
      g1_valid_q <= sel_valid_q && ram_tile_read_gnt;
      g2_valid_q <= g1_valid_q;
      g3_valid_q <= g2_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (g1_valid_q) begin
      g2_q      <= g1;
      g2_desc_q <= desc;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 2: multiplies and clamps
  // --------------------------------------------------------------------------

  /* verilator lint_off UNUSEDSIGNAL */
  stage1_t                     g3_q;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */
  scn_desc_gemm_t              g3_desc_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           [ ProdW-1:0] g3_a_prod_q;
  logic           [ ProdW-1:0] g3_b_prod_q;
  logic           [ ProdW-1:0] g3_out_prod_q;
  logic           [ ProdW-1:0] g3_a_scale_prod_q;
  logic           [ ProdW-1:0] g3_b_scale_prod_q;
  logic           [ ProdW-1:0] g3_out_scale_prod_q;
  logic           [TileKW-1:0] g3_k_len_q;
  logic           [       5:0] g3_m_valid_q;
  logic           [       5:0] g3_n_valid_q;

  logic           [      16:0] k_limit;

  assign k_limit = g2_q.e2m1 ? 17'(TileKMax) : 17'(TileCyclesMax);

  always_ff @(posedge clk) begin
    if (g2_valid_q) begin
      g3_q                <= g2_q;
      g3_desc_q           <= g2_desc_q;
      g3_a_prod_q         <= g2_q.a_x * g2_desc_q.a_pitch16;
      g3_b_prod_q         <= g2_q.b_x * g2_desc_q.b_pitch16;
      g3_out_prod_q       <= g2_q.out_x * g2_desc_q.out_pitch16;
      g3_a_scale_prod_q   <= g2_q.scale_x * g2_desc_q.a_scale_pitch16;
      g3_b_scale_prod_q   <= g2_q.scale_x * g2_desc_q.b_scale_pitch16;
      g3_out_scale_prod_q <= g2_q.out_scale_x * g2_desc_q.a_scale_pitch16;
      g3_k_len_q          <= TileKW'((g2_q.k_rest < k_limit) ? g2_q.k_rest : k_limit);
      g3_m_valid_q        <= (g2_q.m_rest < 17'd32) ? g2_q.m_rest[5:0] : 6'd32;
      g3_n_valid_q        <= (g2_q.n_rest < 17'd32) ? g2_q.n_rest[5:0] : 6'd32;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 3: addresses
  // --------------------------------------------------------------------------

  scn_tile_cmd_t tile;
  logic          scaled;

  assign scaled = g3_desc_q.fmt.scale_mode == SCALE_E4M3_16;

  always_comb begin
    tile = '0;
    tile.ctx = g3_q.ctx;
    tile.epoch = g3_q.epoch;
    tile.high_prio = g3_q.high_prio;
    tile.a_fmt = g3_desc_q.fmt.a_fmt;
    tile.b_fmt = g3_desc_q.fmt.b_fmt;
    tile.scale_mode = g3_desc_q.fmt.scale_mode;
    tile.b_kn = g3_desc_q.fmt.b_kn;
    tile.a_addr = g3_q.a_base + AddrW'(g3_a_prod_q << 9);
    tile.a_pitch16 = g3_desc_q.a_pitch16;
    tile.b_addr = g3_q.b_base + AddrW'(g3_b_prod_q << g3_q.b_shift);
    tile.b_pitch16 = g3_desc_q.b_pitch16;
    tile.k_len = g3_k_len_q;
    tile.a_scale_addr = g3_q.a_scale_base + AddrW'(g3_a_scale_prod_q << g3_q.scale_shift);
    tile.a_scale_pitch16 = g3_desc_q.a_scale_pitch16;
    tile.b_scale_addr = g3_q.b_scale_base + AddrW'(g3_b_scale_prod_q << g3_q.scale_shift);
    tile.b_scale_pitch16 = g3_desc_q.b_scale_pitch16;
    tile.tensor_scale_a = scaled ? g3_desc_q.w14 : '0;
    tile.tensor_scale_b = scaled ? g3_desc_q.tensor_scale_b : '0;
    tile.first_k = g3_q.first_k;
    tile.last_k = g3_q.last_k;
    tile.save_addr = g3_q.save_addr;

    tile.blk.ctx = g3_q.ctx;
    tile.blk.epoch = g3_q.epoch;
    tile.blk.high_prio = g3_q.high_prio;
    tile.blk.save = 1'b0;
    tile.blk.int_acc = g3_desc_q.fmt.a_fmt == ELEM_INT8;
    tile.blk.job_id = g3_q.job_id;
    tile.blk.last_block = g3_q.last_block;
    tile.blk.out_fmt = g3_desc_q.fmt.out_fmt;
    tile.blk.bias_en = g3_desc_q.fmt.bias_en;
    tile.blk.col_scale_en = g3_desc_q.fmt.col_scale_en;
    tile.blk.relu = g3_desc_q.fmt.relu;
    tile.blk.gelu = g3_desc_q.fmt.gelu;
    tile.blk.m_valid = g3_m_valid_q;
    tile.blk.n_valid = g3_n_valid_q;
    tile.blk.out_addr = g3_q.out_base + AddrW'(g3_out_prod_q << 9);
    tile.blk.out_pitch16 = g3_desc_q.out_pitch16;
    tile.blk.out_scale_addr = g3_q.out_scale_base
                            + AddrW'(g3_out_scale_prod_q << g3_q.out_scale_shift);
    tile.blk.bias_addr = g3_q.bias_addr;
    tile.blk.col_scale_addr = g3_q.col_scale_addr;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_stg_tile_valid <= 1'b0;
      cmd_stg_tile       <= '0;
    end else begin
      if (g3_valid_q) begin
        cmd_stg_tile_valid <= 1'b1;
        cmd_stg_tile       <= tile;
      end else if (cmd_stg_tile_ready) begin
        cmd_stg_tile_valid <= 1'b0;
      end
    end
  end

endmodule
