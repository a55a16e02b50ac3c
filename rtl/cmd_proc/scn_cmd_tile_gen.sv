// ============================================================================
// scn_cmd_tile_gen.sv
// Shared tile generator for array and vector tiles
// ============================================================================

module scn_cmd_tile_gen
  import scn_pkg::*;
  import scn_cmd_pkg::*;
#(
    parameter int unsigned NUM_CTX = NumCtx
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  scn_ctx_cfg_t  [ NUM_CTX-1:0]             host_all_ctx_cfg,
    input  logic          [ NUM_CTX-1:0][EpochW-1:0] fault_all_epoch,
    input  logic          [ NUM_CTX-1:0]             fault_all_clear,
    input  logic          [ NUM_CTX-1:0]             sched_tile_grant,
    input  logic          [ NUM_CTX-1:0]             ctx_tile_vec_req,
    input  scn_cmd_run_t  [ NUM_CTX-1:0]             ctx_tile_run,
    output logic          [ NUM_CTX-1:0]             tile_ctx_vec_take,
    output logic          [ NUM_CTX-1:0]             tile_ctx_vec_sent,
    output logic                                     tile_ram_read_req,
    output logic          [RamAddrW-1:0]             tile_ram_read_addr,
    input  logic                                     ram_tile_read_gnt,
    input  logic          [DescBits-1:0]             ram_tile_rdata,
    output logic                                     cmd_stg_tile_valid,
    input  logic                                     cmd_stg_tile_ready,
    output scn_tile_cmd_t                            cmd_stg_tile,
    output logic                                     cmd_vec_job_valid,
    input  logic                                     cmd_vec_job_ready,
    output scn_vec_cmd_t                             cmd_vec_job
);

  localparam int unsigned AddrW = SpadAddrW;
  localparam int unsigned ProdW = 2 * DimW;
  localparam logic [AddrW-1:0] ScratchOut = AddrW'(12'h800);

  // --------------------------------------------------------------------------
  // Selection
  // --------------------------------------------------------------------------

  // A tile of the scheduler goes to the stager and a vector tile to the
  // vector unit. Each output is reserved from selection on, so the stages
  // never stall and one tile of each kind can be in flight.
  logic [NUM_CTX-1:0]             pending_q;
  logic [NUM_CTX-1:0][EpochW-1:0] pending_epoch_q;
  logic [NUM_CTX-1:0]             grant_now;
  logic [NUM_CTX-1:0]             arb_req;
  logic [NUM_CTX-1:0]             arb_grant;
  logic [   CtxW-1:0]             arb_index;
  logic                           arb_valid;
  logic                           select;
  logic                           select_vec;
  logic                           sel_valid_q;
  logic                           sel_vec_q;
  logic [   CtxW-1:0]             sel_ctx_q;
  logic [ EpochW-1:0]             sel_epoch_q;
  logic                           g1_valid_q;
  logic                           g1_vec_q;
  logic [   CtxW-1:0]             g1_ctx_q;
  logic [ EpochW-1:0]             g1_epoch_q;
  logic                           g2_valid_q;
  logic                           g2_vec_q;
  logic                           g3_valid_q;
  logic                           g3_vec_q;
  logic                           stg_free;
  logic                           vec_free;
  logic                           sel_open;

  assign stg_free = !cmd_stg_tile_valid && !(sel_valid_q && !sel_vec_q)
                  && !(g1_valid_q && !g1_vec_q) && !(g2_valid_q && !g2_vec_q)
                  && !(g3_valid_q && !g3_vec_q);
  assign vec_free = !cmd_vec_job_valid && !(sel_valid_q && sel_vec_q) && !(g1_valid_q && g1_vec_q)
                  && !(g2_valid_q && g2_vec_q) && !(g3_valid_q && g3_vec_q);
  assign sel_open = !sel_valid_q || ram_tile_read_gnt;

  // A grant is taken in its own cycle when the stager side is free
  assign grant_now = pending_q | sched_tile_grant;
  assign arb_req = (grant_now & {NUM_CTX{stg_free}}) | (ctx_tile_vec_req & {NUM_CTX{vec_free}});
  assign select = arb_valid && sel_open;
  assign select_vec = !(grant_now[arb_index] && stg_free);

  scn_rr_arb #(
      .N(NUM_CTX)
  ) u_tile_arb (
      .clk         (clk),
      .rst_n       (rst_n),
      .req         (arb_req),
      .grant_accept(select),
      .grant       (arb_grant),
      .grant_index (arb_index),
      .grant_valid (arb_valid)
  );

  assign tile_ctx_vec_take = (select && select_vec) ? arb_grant : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q       <= '0;
      pending_epoch_q <= '0;
      sel_valid_q     <= 1'b0;
      sel_vec_q       <= 1'b0;
      sel_ctx_q       <= '0;
      sel_epoch_q     <= '0;
    end else begin
      pending_q <= grant_now & ~((select && !select_vec) ? arb_grant : '0) & ~fault_all_clear;
      for (int c = 0; c < NUM_CTX; c++) begin
        if (sched_tile_grant[c]) begin
          pending_epoch_q[c] <= fault_all_epoch[c];
        end
      end
      if (select) begin
        sel_valid_q <= 1'b1;
        sel_vec_q <= select_vec;
        sel_ctx_q <= arb_index;
        // The epoch of the grant, so a stop after the grant leaves the tile stale
        sel_epoch_q <= (!select_vec && pending_q[arb_index]) ? pending_epoch_q[arb_index]
                                                             : fault_all_epoch[arb_index];
      end else if (ram_tile_read_gnt) begin
        sel_valid_q <= 1'b0;
      end
    end
  end

  assign tile_ram_read_req  = sel_valid_q;
  assign tile_ram_read_addr = {sel_ctx_q, ctx_tile_run[sel_ctx_q].ptr[SlotW-1:0]};

  // --------------------------------------------------------------------------
  // Stage 1: bases, multiplier operands and remainders
  // --------------------------------------------------------------------------

  scn_cmd_tile_base_t g1;

  scn_cmd_tile_base u_base (
      .base_desc (ram_tile_rdata),
      .base_run  (ctx_tile_run[g1_ctx_q]),
      .base_vec  (g1_vec_q),
      .base_ctx  (g1_ctx_q),
      .base_epoch(g1_epoch_q),
      .base_cfg  (host_all_ctx_cfg[g1_ctx_q]),
      .base_out  (g1)
  );

  scn_cmd_tile_base_t                g2_q;
  logic               [DescBits-1:0] g2_desc_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      g1_valid_q <= 1'b0;
      g1_vec_q   <= 1'b0;
      g1_ctx_q   <= '0;
      g1_epoch_q <= '0;
      g2_valid_q <= 1'b0;
      g2_vec_q   <= 1'b0;
      g3_valid_q <= 1'b0;
      g3_vec_q   <= 1'b0;
    end else begin
      // The selection registers may take the next tile in the read cycle
      g1_valid_q <= sel_valid_q && ram_tile_read_gnt;
      if (sel_valid_q && ram_tile_read_gnt) begin
        g1_vec_q   <= sel_vec_q;
        g1_ctx_q   <= sel_ctx_q;
        g1_epoch_q <= sel_epoch_q;
      end
      g2_valid_q <= g1_valid_q;
      g2_vec_q   <= g1_vec_q;
      g3_valid_q <= g2_valid_q;
      g3_vec_q   <= g2_vec_q;
    end
  end

  always_ff @(posedge clk) begin
    if (g1_valid_q) begin
      g2_q      <= g1;
      g2_desc_q <= ram_tile_rdata;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 2: multiplies and clamps
  // --------------------------------------------------------------------------

  /* verilator lint_off UNUSEDSIGNAL */
  scn_cmd_tile_base_t                            g3_q;
  logic               [ DescBits-1:0]            g3_desc_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic               [TileSlots-1:0][ProdW-1:0] g3_prod_q;
  logic               [   TileKW-1:0]            g3_k_len_q;
  logic               [          5:0]            g3_m_valid_q;
  logic               [          5:0]            g3_n_valid_q;
  logic               [          5:0]            g3_keys_valid_q;
  logic               [         16:0]            k_limit;

  assign k_limit = g2_q.e2m1 ? 17'(TileKMax) : 17'(TileCyclesMax);

  always_ff @(posedge clk) begin
    if (g2_valid_q) begin
      g3_q      <= g2_q;
      g3_desc_q <= g2_desc_q;
      for (int s = 0; s < TileSlots; s++) begin
        g3_prod_q[s] <= g2_q.x[s] * g2_q.y[s];
      end
      // The PV K length is the key count of its tile
      if (g2_q.kind == KIND_ATTN && g2_q.pv) begin
        g3_k_len_q <= TileKW'((g2_q.keys_rest < 17'd32) ? g2_q.keys_rest : 17'd32);
      end else begin
        g3_k_len_q <= TileKW'((g2_q.k_rest < k_limit) ? g2_q.k_rest : k_limit);
      end
      g3_m_valid_q    <= (g2_q.m_rest < 17'd32) ? g2_q.m_rest[5:0] : 6'd32;
      g3_n_valid_q    <= (g2_q.n_rest < 17'd32) ? g2_q.n_rest[5:0] : 6'd32;
      g3_keys_valid_q <= (g2_q.keys_rest < 17'd32) ? g2_q.keys_rest[5:0] : 6'd32;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 3: addresses and commands
  // --------------------------------------------------------------------------

  logic [TileSlots-1:0][AddrW-1:0] addr;

  always_comb begin
    for (int s = 0; s < TileSlots; s++) begin
      addr[s] = g3_q.base[s] + AddrW'(g3_prod_q[s] << g3_q.shift[s]);
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  scn_desc_gemm_t g3_gemm;
  scn_desc_conv_t g3_conv;
  scn_desc_attn_t g3_attn;
  scn_desc_vec_t  g3_vec;
  /* verilator lint_on UNUSEDSIGNAL */
  scn_blk_info_t  blk;
  scn_tile_cmd_t  tile;
  scn_vec_cmd_t   vjob;
  scn_conv_geom_t geom;

  assign g3_gemm = scn_desc_gemm_t'(g3_desc_q);
  assign g3_conv = scn_desc_conv_t'(g3_desc_q);
  assign g3_attn = scn_desc_attn_t'(g3_desc_q);
  assign g3_vec  = scn_desc_vec_t'(g3_desc_q);

  // Window geometry of CONV and of the DWCONV subop, which share its fields
  always_comb begin
    geom            = '0;
    geom.ih         = g3_conv.ih;
    geom.iw         = g3_conv.iw;
    geom.ow         = g3_q.ow;
    geom.kh         = g3_conv.kernel.kh;
    geom.kw         = g3_conv.kernel.kw;
    geom.stride_h   = g3_conv.kernel.stride_h;
    geom.stride_w   = g3_conv.kernel.stride_w;
    geom.dilation_h = g3_conv.kernel.dilation_h;
    geom.dilation_w = g3_conv.kernel.dilation_w;
    geom.pad_top    = g3_conv.pad.pad_top;
    geom.pad_left   = g3_conv.pad.pad_left;
    geom.oy_first   = g3_q.oy;
    geom.ox_first   = g3_q.ox;
    if (g3_q.kind == KIND_VECTOR) begin
      geom.row_pitch16   = g3_vec.in.pitch16;
      geom.pixel_pitch16 = g3_vec.in_pixel_pitch16;
    end else begin
      geom.row_pitch16   = g3_conv.in.pitch16;
      geom.pixel_pitch16 = g3_conv.in_pixel_pitch16;
    end
  end

  always_comb begin
    blk                = '0;
    blk.ctx            = g3_q.ctx;
    blk.epoch          = g3_q.epoch;
    blk.high_prio      = g3_q.high_prio;
    blk.job_id         = g3_q.job_id;
    blk.last_block     = g3_q.last_block;
    blk.m_valid        = g3_m_valid_q;
    blk.n_valid        = g3_n_valid_q;
    blk.out_addr       = addr[TileSlotOut];
    blk.out_scale_addr = addr[TileSlotOs];
    blk.bias_addr      = g3_q.bias_addr;
    blk.col_scale_addr = g3_q.col_scale_addr;
    blk.attn.op        = EPI_GEMM;

    case (g3_q.kind)
      KIND_CONV: begin
        blk.int_acc           = g3_conv.fmt.a_fmt == ELEM_INT8;
        blk.out_fmt           = g3_conv.fmt.out_fmt;
        blk.bias_en           = g3_conv.fmt.bias_en;
        blk.col_scale_en      = g3_conv.fmt.col_scale_en;
        blk.relu              = g3_conv.fmt.relu;
        blk.gelu              = g3_conv.fmt.gelu;
        blk.out_pitch16       = g3_conv.out.pitch16;
        blk.out_scale_pitch16 = g3_conv.out_scale.pitch16;
      end

      KIND_ATTN: begin
        blk.attn.first_key     = g3_q.first_key;
        blk.attn.keys_valid    = g3_keys_valid_q;
        blk.attn.softmax_scale = g3_attn.softmax_scale;
        blk.attn.scratch_addr  = AddrW'({g3_attn.scratch_addr16, 4'd0});
        blk.attn.o_addr        = g3_q.o_addr + ScratchOut;
        blk.attn.o_pitch16     = g3_attn.d >> 2;
        if (!g3_q.pv) begin
          // P in MXFP8 E4M3 at the head of the scratch area, 32 bytes a row
          blk.attn.op     = EPI_ATTN_S;
          blk.out_fmt     = OUT_MXFP8_E4;
          blk.out_pitch16 = Pitch16W'(2);
        end else if (g3_q.last_key) begin
          blk.attn.op           = EPI_ATTN_LAST;
          blk.out_fmt           = g3_attn.fmt.out_fmt;
          blk.out_pitch16       = g3_attn.out.pitch16;
          blk.out_scale_pitch16 = g3_attn.out_scale.pitch16;
        end else begin
          blk.attn.op     = EPI_ATTN_PV;
          blk.out_fmt     = OUT_FP32;
          blk.out_pitch16 = g3_attn.d >> 2;
        end
      end

      KIND_VECTOR: begin
        blk.out_fmt           = scn_out_fmt_e'(g3_vec.fmt.out_fmt);
        blk.bias_en           = g3_vec.fmt.bias_en;
        blk.col_scale_en      = g3_vec.fmt.scale_en;
        blk.relu              = g3_vec.fmt.relu;
        blk.gelu              = g3_vec.fmt.gelu;
        blk.out_pitch16       = g3_vec.out.pitch16;
        blk.out_scale_pitch16 = g3_vec.out_scale.pitch16;
      end

      default: begin
        blk.int_acc           = g3_gemm.fmt.a_fmt == ELEM_INT8;
        blk.out_fmt           = g3_gemm.fmt.out_fmt;
        blk.bias_en           = g3_gemm.fmt.bias_en;
        blk.col_scale_en      = g3_gemm.fmt.col_scale_en;
        blk.relu              = g3_gemm.fmt.relu;
        blk.gelu              = g3_gemm.fmt.gelu;
        blk.out_pitch16       = g3_gemm.out_pitch16;
        blk.out_scale_pitch16 = g3_gemm.a_scale_pitch16;
      end
    endcase
  end

  always_comb begin
    tile              = '0;
    tile.ctx          = g3_q.ctx;
    tile.epoch        = g3_q.epoch;
    tile.high_prio    = g3_q.high_prio;
    tile.a_addr       = addr[TileSlotA];
    tile.b_addr       = addr[TileSlotB];
    tile.k_len        = g3_k_len_q;
    tile.a_scale_addr = addr[TileSlotAs];
    tile.b_scale_addr = addr[TileSlotBs];
    tile.first_k      = g3_q.first_k;
    tile.last_k       = g3_q.last_k;
    tile.save_addr    = g3_q.save_addr;
    tile.blk          = blk;

    case (g3_q.kind)
      KIND_CONV: begin
        tile.a_fmt           = g3_conv.fmt.a_fmt;
        tile.b_fmt           = g3_conv.fmt.b_fmt;
        tile.scale_mode      = g3_conv.fmt.scale_mode;
        tile.a_pitch16       = g3_conv.in_pixel_pitch16;
        tile.b_pitch16       = g3_conv.weight.pitch16;
        tile.a_scale_pitch16 = g3_conv.in_scale.pitch16;
        tile.b_scale_pitch16 = g3_conv.w_scale.pitch16;
        if (g3_conv.fmt.scale_mode == SCALE_E4M3_16) begin
          tile.tensor_scale_a = g3_conv.tensor_scale_in;
          tile.tensor_scale_b = g3_conv.tensor_scale_w;
        end
        tile.conv     = 1'b1;
        tile.geom     = geom;
        tile.ch_pitch = g3_q.chp;
        tile.ky_first = g3_q.ky;
        tile.kx_first = g3_q.kx;
        tile.c_first  = g3_q.c;
      end

      KIND_ATTN: begin
        tile.scale_mode = SCALE_E8M0_32;
        if (!g3_q.pv) begin
          tile.a_fmt           = g3_attn.fmt.q_fmt;
          tile.b_fmt           = g3_attn.fmt.k_fmt;
          tile.a_pitch16       = g3_attn.q.pitch16;
          tile.b_pitch16       = g3_attn.k.pitch16;
          tile.a_scale_pitch16 = g3_attn.q_scale.pitch16;
          tile.b_scale_pitch16 = g3_attn.k_scale.pitch16;
        end else begin
          // P from the scratch area times the V rows of the key tile, read K x N
          tile.a_fmt           = ELEM_E4M3;
          tile.b_fmt           = g3_attn.fmt.v_fmt;
          tile.b_kn            = 1'b1;
          tile.a_pitch16       = Pitch16W'(2);
          tile.b_pitch16       = g3_attn.v.pitch16;
          tile.a_scale_pitch16 = Pitch16W'(2);
          tile.b_scale_pitch16 = g3_attn.v_scale.pitch16;
        end
      end

      default: begin
        tile.a_fmt           = g3_gemm.fmt.a_fmt;
        tile.b_fmt           = g3_gemm.fmt.b_fmt;
        tile.scale_mode      = g3_gemm.fmt.scale_mode;
        tile.b_kn            = g3_gemm.fmt.b_kn;
        tile.a_pitch16       = g3_gemm.a_pitch16;
        tile.b_pitch16       = g3_gemm.b_pitch16;
        tile.a_scale_pitch16 = g3_gemm.a_scale_pitch16;
        tile.b_scale_pitch16 = g3_gemm.b_scale_pitch16;
        if (g3_gemm.fmt.scale_mode == SCALE_E4M3_16) begin
          tile.tensor_scale_a = g3_gemm.w14;
          tile.tensor_scale_b = g3_gemm.tensor_scale_b;
        end
      end
    endcase
  end

  always_comb begin
    vjob                  = '0;
    vjob.op               = scn_vec_op_e'(g3_vec.hdr.subop[2:0]);
    vjob.in_fmt           = g3_vec.fmt.in_fmt;
    vjob.in_addr          = addr[TileSlotA];
    vjob.in_pitch16       = g3_vec.in.pitch16;
    vjob.in_scale_addr    = addr[TileSlotAs];
    vjob.in_scale_pitch16 = g3_vec.in_scale.pitch16;
    vjob.cols_valid       = g3_n_valid_q;
    vjob.param_a_addr     = g3_q.col_scale_addr;
    vjob.param_b_addr     = g3_q.bias_addr;
    vjob.scale_en         = g3_vec.fmt.scale_en;
    vjob.eps              = g3_vec.eps;
    vjob.blk              = blk;
    if (vjob.op == VOP_DWCONV) begin
      vjob.geom          = geom;
      vjob.w_addr        = addr[TileSlotB];
      vjob.channel_pitch = g3_q.chp;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_stg_tile_valid <= 1'b0;
      cmd_stg_tile       <= '0;
      cmd_vec_job_valid  <= 1'b0;
      cmd_vec_job        <= '0;
    end else begin
      if (g3_valid_q && !g3_vec_q) begin
        cmd_stg_tile_valid <= 1'b1;
        cmd_stg_tile       <= tile;
      end else if (cmd_stg_tile_ready) begin
        cmd_stg_tile_valid <= 1'b0;
      end
      if (g3_valid_q && g3_vec_q) begin
        cmd_vec_job_valid <= 1'b1;
        cmd_vec_job       <= vjob;
      end else if (cmd_vec_job_ready) begin
        cmd_vec_job_valid <= 1'b0;
      end
    end
  end

  always_comb begin
    tile_ctx_vec_sent = '0;
    if (cmd_vec_job_valid && cmd_vec_job_ready) begin
      tile_ctx_vec_sent[cmd_vec_job.blk.ctx] = 1'b1;
    end
  end

endmodule
