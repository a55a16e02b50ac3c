// ============================================================================
// tb_operand_stager.sv
// Operand stager testbench with scratchpad and chain models
// ============================================================================



module tb_operand_stager
  import scn_pkg::*;
#(
    parameter int unsigned Rows     = ArrayRows,
    parameter int unsigned Cols     = ArrayCols,
    parameter string       TestName = "operand_stager"
);

  localparam int unsigned MemWords = 1 << SpadWordAddrW;
  localparam int unsigned Ring = 64;
  // The wavefront is complete when the last row and the last column hold it
  localparam int unsigned SkewSpan = ((Rows > Cols) ? Rows : Cols) - 1;
  localparam int unsigned Watchdog = 400000;
  localparam int unsigned NumTiles = 160;
  localparam int unsigned TestCtx = 4;

  // --------------------------------------------------------------------------
  // Clock, reset and knobs
  // --------------------------------------------------------------------------

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned seed = 1;
  int unsigned grant_pct = 80;
  bit bank_mode = 1'b0;

  // Rate runs stream long MXFP4 tiles of one context with every read granted
  // at once, and require a wavefront in every cycle that has work
  string rate_mode = "";
  bit rate_run = 1'b0;
  int unsigned rate_bubbles = 0;
  bit rate_started = 1'b0;
  longint unsigned cycle = 0;
  int errors = 0;

  always #1 clk = ~clk;

  task automatic fail(input string reason);
    $display("TEST %s FAIL: %s (cycle %0d)", TestName, reason, cycle);
    $fatal(1);
  endtask

  // --------------------------------------------------------------------------
  // DUT
  // --------------------------------------------------------------------------

  logic                                             cmd_stg_tile_valid;
  logic                                             cmd_stg_tile_ready;
  scn_tile_cmd_t                                    cmd_stg_tile;
  logic                                             stg_all_commit_valid;
  logic          [      CtxW-1:0]                   stg_all_commit_ctx;
  logic                                             stg_all_cancel_valid;
  logic          [      CtxW-1:0]                   stg_all_cancel_ctx;
  logic                                             stg_sched_slot_free;
  logic                                             stg_sched_pending_valid;
  logic          [      CtxW-1:0]                   stg_sched_pending_ctx;
  logic                                             stg_sched_owner_valid;
  logic          [      CtxW-1:0]                   stg_sched_owner_ctx;
  logic                                             sched_stg_cancel;
  logic          [StgRdLanes-1:0]                   stg_spad_req_valid;
  scn_spad_req_t [StgRdLanes-1:0]                   stg_spad_req;
  logic          [StgRdLanes-1:0]                   spad_stg_req_ready;
  logic          [StgRdLanes-1:0]                   spad_stg_rdata_valid;
  logic          [StgRdLanes-1:0][SpadWordBits-1:0] spad_stg_rdata;
  scn_a_lane_t   [      Rows-1:0]                   stg_arr_a;
  scn_b_lane_t   [      Cols-1:0]                   stg_arr_b;
  logic                                             stg_arr_blk_valid;
  scn_blk_info_t                                    stg_arr_blk;
  logic                                             arr_stg_chain_ready;
  logic                                             stg_arr_restore_valid;
  logic          [Cols*Fp32W-1:0]                   stg_arr_restore_row;
  logic                                             arr_stg_restore_ready;
  logic                                             quant_stg_save_ack_valid;
  logic          [      CtxW-1:0]                   quant_stg_save_ack_ctx;
  scn_ctx_cfg_t  [    NumCtx-1:0]                   host_all_ctx_cfg;
  logic          [    NumCtx-1:0]                   fault_all_stop;
  logic          [    NumCtx-1:0][      EpochW-1:0] fault_all_epoch;
  logic          [    NumCtx-1:0]                   fault_all_clear;
  logic          [    NumCtx-1:0]                   stg_fault_busy;

  scn_operand_stager #(
      .Rows(Rows),
      .Cols(Cols)
  ) u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .cmd_stg_tile_valid      (cmd_stg_tile_valid),
      .cmd_stg_tile_ready      (cmd_stg_tile_ready),
      .cmd_stg_tile            (cmd_stg_tile),
      .stg_all_commit_valid    (stg_all_commit_valid),
      .stg_all_commit_ctx      (stg_all_commit_ctx),
      .stg_all_cancel_valid    (stg_all_cancel_valid),
      .stg_all_cancel_ctx      (stg_all_cancel_ctx),
      .stg_sched_slot_free     (stg_sched_slot_free),
      .stg_sched_pending_valid (stg_sched_pending_valid),
      .stg_sched_pending_ctx   (stg_sched_pending_ctx),
      .stg_sched_owner_valid   (stg_sched_owner_valid),
      .stg_sched_owner_ctx     (stg_sched_owner_ctx),
      .sched_stg_cancel        (sched_stg_cancel),
      .stg_spad_req_valid      (stg_spad_req_valid),
      .stg_spad_req            (stg_spad_req),
      .spad_stg_req_ready      (spad_stg_req_ready),
      .spad_stg_rdata_valid    (spad_stg_rdata_valid),
      .spad_stg_rdata          (spad_stg_rdata),
      .stg_arr_a               (stg_arr_a),
      .stg_arr_b               (stg_arr_b),
      .stg_arr_blk_valid       (stg_arr_blk_valid),
      .stg_arr_blk             (stg_arr_blk),
      .arr_stg_chain_ready     (arr_stg_chain_ready),
      .stg_arr_restore_valid   (stg_arr_restore_valid),
      .stg_arr_restore_row     (stg_arr_restore_row),
      .arr_stg_restore_ready   (arr_stg_restore_ready),
      .quant_stg_save_ack_valid(quant_stg_save_ack_valid),
      .quant_stg_save_ack_ctx  (quant_stg_save_ack_ctx),
      .host_all_ctx_cfg        (host_all_ctx_cfg),
      .fault_all_stop          (fault_all_stop),
      .fault_all_epoch         (fault_all_epoch),
      .fault_all_clear         (fault_all_clear),
      .stg_fault_busy          (stg_fault_busy)
  );

  // --------------------------------------------------------------------------
  // Scratchpad model
  // --------------------------------------------------------------------------

  logic [SpadWordBits-1:0] spad_mem[MemWords];

  function automatic logic [7:0] byte_at(input int unsigned addr);
    return spad_mem[(addr>>4)%MemWords][8*(addr%16)+:8];
  endfunction

  function automatic logic [3:0] nibble_at(input int unsigned base, input int unsigned k);
    logic [7:0] b;
    b = byte_at(base + k / 2);
    return (k % 2 == 1) ? b[7:4] : b[3:0];
  endfunction

  typedef struct {
    bit valid;
    int unsigned word;
  } pipe_t;

  pipe_t rd_pipe[StgRdLanes][SpadRdLatency];

  // Grants: random stalls, and in bank mode one grant per bank per cycle
  always_comb begin
    bit [SpadBanks-1:0] bank_used;
    bank_used = '0;
    for (int l = 0; l < StgRdLanes; l++) begin
      spad_stg_req_ready[l] = 1'b0;
    end
    for (int l = 0; l < StgRdLanes; l++) begin
      int lane;
      logic [SpadBankW-1:0] bank;
      lane = (l + int'(cycle % StgRdLanes)) % StgRdLanes;
      bank = spad_bank(stg_spad_req[lane].word_addr);
      if (stg_spad_req_valid[lane] && grant_roll[lane] && !(bank_mode && bank_used[bank])) begin
        spad_stg_req_ready[lane] = 1'b1;
        bank_used[bank] = 1'b1;
      end
    end
  end

  bit [StgRdLanes-1:0] grant_roll;

  always @(posedge clk) begin
    for (int l = 0; l < StgRdLanes; l++) begin
      grant_roll[l] <= ($urandom_range(99) < grant_pct);
    end
  end

  always @(posedge clk) begin
    for (int l = 0; l < StgRdLanes; l++) begin
      rd_pipe[l][0].valid <= rst_n && stg_spad_req_valid[l] && spad_stg_req_ready[l];
      rd_pipe[l][0].word  <= int'(stg_spad_req[l].word_addr);
      for (int s = 1; s < SpadRdLatency; s++) begin
        rd_pipe[l][s] <= rd_pipe[l][s-1];
      end
      if (!rst_n) begin
        for (int s = 0; s < SpadRdLatency; s++) rd_pipe[l][s].valid <= 1'b0;
      end
    end
  end

  always_comb begin
    for (int l = 0; l < StgRdLanes; l++) begin
      spad_stg_rdata_valid[l] = rd_pipe[l][SpadRdLatency-1].valid;
      spad_stg_rdata[l] = rd_pipe[l][SpadRdLatency-1].valid ?
          spad_mem[rd_pipe[l][SpadRdLatency-1].word] : 'x;
    end
  end

  // --------------------------------------------------------------------------
  // Tile generation
  // --------------------------------------------------------------------------

  typedef struct {
    scn_tile_cmd_t cmd;
    int unsigned   id;
  } tile_t;

  tile_t ctx_queue[TestCtx][$];
  tile_t pending[$];
  tile_t stream_q[$];
  int unsigned tiles_made = 0;
  int unsigned tiles_committed = 0;
  int unsigned tiles_cancelled = 0;
  int unsigned wavefronts_checked = 0;
  int unsigned flushes_seen = 0;
  int unsigned restores_checked = 0;
  int unsigned boundaries_seen = 0;
  int unsigned restore_passes = 0;

  function automatic logic [31:0] random_tensor_scale();
    int unsigned pick;
    pick = $urandom_range(19);
    if (pick == 0) return 32'h0000_0000;
    if (pick == 1) return {1'b0, 8'd0, 23'($urandom)};
    if (pick == 2) return 32'h7F80_0000;
    if (pick == 3) return 32'h7FC0_0001;
    return {1'($urandom), 8'($urandom_range(254, 1)), 23'($urandom)};
  endfunction

  int unsigned pv_tiles = 0;
  int unsigned conv_tiles = 0;
  int unsigned conv_stride2 = 0;
  int unsigned conv_dilation2 = 0;
  int unsigned conv_asym_pad = 0;
  int unsigned conv_groups = 0;
  int unsigned conv_pitch32 = 0;
  int unsigned conv_pitch64 = 0;
  int unsigned conv_multi_row = 0;
  int unsigned conv_ow1 = 0;
  int unsigned conv_padded = 0;
  int unsigned conv_fp4 = 0;

  function automatic tile_t make_tile(input int unsigned ctx, input bit first_k, input bit last_k);
    tile_t t;
    int unsigned pair;
    int unsigned kmax;
    int unsigned row_bytes;
    t.id = tiles_made;
    tiles_made++;
    t.cmd = '0;
    pair  = rate_run ? 4 : $urandom_range(7);
    case (pair)
      0: begin
        t.cmd.a_fmt = ELEM_INT8;
        t.cmd.b_fmt = ELEM_INT8;
        t.cmd.scale_mode = SCALE_NONE;
      end
      1: begin
        t.cmd.a_fmt = ELEM_E4M3;
        t.cmd.b_fmt = ELEM_E4M3;
        t.cmd.scale_mode = SCALE_E8M0_32;
      end
      2: begin
        t.cmd.a_fmt = ELEM_E4M3;
        t.cmd.b_fmt = ELEM_E5M2;
        t.cmd.scale_mode = SCALE_E8M0_32;
      end
      3: begin
        t.cmd.a_fmt = ELEM_E5M2;
        t.cmd.b_fmt = ELEM_E5M2;
        t.cmd.scale_mode = SCALE_E8M0_32;
      end
      4: begin
        t.cmd.a_fmt = ELEM_E2M1;
        t.cmd.b_fmt = ELEM_E2M1;
        t.cmd.scale_mode = SCALE_E8M0_32;
      end
      5: begin
        t.cmd.a_fmt = ELEM_E5M2;
        t.cmd.b_fmt = ELEM_E4M3;
        t.cmd.scale_mode = SCALE_E8M0_32;
      end
      6: begin
        // PV tile of attention: P in E4M3 against V read K x N, L keys
        t.cmd.a_fmt = ELEM_E4M3;
        t.cmd.b_fmt = ($urandom_range(1) == 0) ? ELEM_E4M3 : ELEM_E5M2;
        t.cmd.scale_mode = SCALE_E8M0_32;
      end
      default: begin
        t.cmd.a_fmt = ELEM_E2M1;
        t.cmd.b_fmt = ELEM_E2M1;
        t.cmd.scale_mode = SCALE_E4M3_16;
      end
    endcase
    kmax = (t.cmd.a_fmt == ELEM_E2M1) ? 512 : 256;
    case ($urandom_range(
        3
    ))
      0: t.cmd.k_len = TileKW'(kmax);
      1: t.cmd.k_len = TileKW'($urandom_range(32, 1));
      default: t.cmd.k_len = TileKW'($urandom_range(kmax, 1));
    endcase
    t.cmd.ctx = CtxW'(ctx);
    t.cmd.epoch = fault_all_epoch[ctx];
    t.cmd.high_prio = 1'($urandom);
    t.cmd.b_kn = 1'($urandom);
    t.cmd.first_k = first_k;
    t.cmd.last_k = last_k;
    t.cmd.blk = scn_blk_info_t'({$urandom, $urandom, $urandom, $urandom, $urandom});
    t.cmd.blk.ctx = CtxW'(ctx);
    t.cmd.blk.epoch = t.cmd.epoch;
    t.cmd.blk.save = 1'b0;
    t.cmd.blk.out_fmt = scn_out_fmt_e'($urandom_range(5));
    t.cmd.blk.m_valid = ($urandom_range(2) == 0) ? 6'($urandom_range(Rows, 1)) : 6'(Rows);
    t.cmd.blk.n_valid = ($urandom_range(2) == 0) ? 6'($urandom_range(Cols, 1)) : 6'(Cols);
    row_bytes = (t.cmd.a_fmt == ELEM_E2M1) ? (int'(t.cmd.k_len) + 1) / 2 : int'(t.cmd.k_len);
    t.cmd.a_pitch16 = Pitch16W'((row_bytes + 15) / 16 + $urandom_range(3));
    t.cmd.a_addr = SpadAddrW'(16 * $urandom_range(32767));
    if (t.cmd.b_kn) begin
      t.cmd.b_pitch16 = Pitch16W'(((t.cmd.b_fmt == ELEM_E2M1) ? 1 : 2) + $urandom_range(3));
    end else begin
      t.cmd.b_pitch16 = Pitch16W'((row_bytes + 15) / 16 + $urandom_range(3));
    end
    if ($urandom_range(3) == 0) t.cmd.b_pitch16 = Pitch16W'(32 * $urandom_range(2, 1));
    t.cmd.b_addr = SpadAddrW'(16 * $urandom_range(32767));
    t.cmd.a_scale_addr = SpadAddrW'(16 * $urandom_range(60000));
    t.cmd.b_scale_addr = SpadAddrW'(16 * $urandom_range(60000));
    t.cmd.a_scale_pitch16 = Pitch16W'(2 + $urandom_range(2));
    t.cmd.b_scale_pitch16 = Pitch16W'(2 + $urandom_range(2));
    t.cmd.tensor_scale_a = random_tensor_scale();
    t.cmd.tensor_scale_b = random_tensor_scale();
    if (rate_run) begin
      t.cmd.k_len = TileKW'(kmax);
      t.cmd.b_kn = 1'b0;
      t.cmd.blk.m_valid = 6'(Rows);
      t.cmd.blk.n_valid = 6'(Cols);
      t.cmd.a_pitch16 = Pitch16W'(32 + $urandom_range(3));
      t.cmd.b_pitch16 = Pitch16W'(32 + $urandom_range(3));
      if (rate_mode == "conv") t.cmd = make_rate_conv(t.cmd);
    end else if (pair == 6) begin
      t.cmd.b_kn = 1'b1;
      t.cmd.k_len = TileKW'($urandom_range(31, 1));
      t.cmd.a_pitch16 = Pitch16W'(2);
      t.cmd.b_pitch16 = Pitch16W'(2 + 2 * $urandom_range(1));
      pv_tiles++;
    end else if ($urandom_range(99) < 40) begin
      t.cmd = make_conv(t.cmd);
    end
    return t;
  endfunction

  // --------------------------------------------------------------------------
  // CONV tiles
  // --------------------------------------------------------------------------


  // Random geometry from the CONV descriptor rules. The tile is one output
  // block of group g, at a random row block and K range.
  function automatic scn_tile_cmd_t make_conv(input scn_tile_cmd_t c);
    int unsigned ch_pitch, groups, g, kh, kw, sh, sw, dh, dw, pt, pb, pl, pr;
    int unsigned ext_h, ext_w, ih, iw, oh, ow, m, k, kmax, m0, k0, run_bytes, bs;
    int unsigned pixel16, row16, in16, scale_pitch16, planes, scale16;
    bit fp4;
    fp4 = (c.a_fmt == ELEM_E2M1);
    ch_pitch = ($urandom_range(3) == 0) ? 96 : (($urandom_range(1) == 0) ? 32 : 64);
    groups = $urandom_range(3, 1);
    g = $urandom_range(groups - 1);
    kh = $urandom_range(3, 1);
    kw = $urandom_range(3, 1);
    sh = $urandom_range(2, 1);
    sw = $urandom_range(2, 1);
    dh = $urandom_range(2, 1);
    dw = $urandom_range(2, 1);
    ext_h = dh * (kh - 1) + 1;
    ext_w = dw * (kw - 1) + 1;
    pt = $urandom_range(ext_h - 1);
    pb = $urandom_range(ext_h - 1);
    pl = $urandom_range(ext_w - 1);
    pr = $urandom_range(ext_w - 1);
    ih = $urandom_range(9, 1);
    iw = ($urandom_range(3) == 0) ? 1 : $urandom_range(12, 1);
    if (ih + pt + pb < ext_h) ih = ext_h - pt - pb;
    if (iw + pl + pr < ext_w) iw = ext_w - pl - pr;
    oh = (ih + pt + pb - ext_h) / sh + 1;
    ow = (iw + pl + pr - ext_w) / sw + 1;
    m = oh * ow;
    k = kh * kw * ch_pitch;
    kmax = fp4 ? 512 : 256;
    m0 = Rows * $urandom_range((m - 1) / Rows);
    k0 = kmax * $urandom_range((k - 1) / kmax);
    run_bytes = fp4 ? ch_pitch / 2 : ch_pitch;
    pixel16 = (groups * run_bytes + 15) / 16 + $urandom_range(1);
    row16 = iw * pixel16 + $urandom_range(2);
    in16 = $urandom_range(32767 - ih * row16);
    bs = (c.scale_mode == SCALE_E4M3_16) ? 16 : 32;
    planes = groups * ch_pitch / bs;
    scale_pitch16 = (ih * iw + 15) / 16 + $urandom_range(2);
    scale16 = 32768 + $urandom_range(30000 - planes * scale_pitch16);

    c.conv = 1'b1;
    c.b_kn = 1'b0;
    c.k_len = TileKW'((k - k0 < kmax) ? k - k0 : kmax);
    c.blk.m_valid = 6'((m - m0 < Rows) ? m - m0 : Rows);
    c.a_addr = SpadAddrW'(16 * in16 + g * run_bytes);
    c.a_scale_addr = SpadAddrW'(16 * scale16 + 16 * (g * ch_pitch / bs) * scale_pitch16);
    c.a_scale_pitch16 = Pitch16W'(scale_pitch16);
    c.ch_pitch = DimW'(ch_pitch);
    c.geom = '0;
    c.geom.ih = DimW'(ih);
    c.geom.iw = DimW'(iw);
    c.geom.ow = DimW'(ow);
    c.geom.kh = 8'(kh);
    c.geom.kw = 8'(kw);
    c.geom.stride_h = 4'(sh);
    c.geom.stride_w = 4'(sw);
    c.geom.dilation_h = 4'(dh);
    c.geom.dilation_w = 4'(dw);
    c.geom.pad_top = 8'(pt);
    c.geom.pad_left = 8'(pl);
    c.geom.row_pitch16 = Pitch16W'(row16);
    c.geom.pixel_pitch16 = Pitch16W'(pixel16);
    c.geom.oy_first = DimW'(m0 / ow);
    c.geom.ox_first = DimW'(m0 % ow);
    c.ky_first = 8'(k0 / (kw * ch_pitch));
    c.kx_first = 8'((k0 / ch_pitch) % kw);
    c.c_first = DimW'(k0 % ch_pitch);

    conv_tiles++;
    if (sh == 2 || sw == 2) conv_stride2++;
    if (dh == 2 || dw == 2) conv_dilation2++;
    if (pt != pb || pl != pr) conv_asym_pad++;
    if (groups > 1 && g > 0) conv_groups++;
    if (ch_pitch == 32) conv_pitch32++;
    if (ch_pitch == 64) conv_pitch64++;
    if (ow == 1) conv_ow1++;
    if (ow < int'(c.blk.m_valid)) conv_multi_row++;
    if (fp4) conv_fp4++;
    return c;
  endfunction

  // A 3 x 3 layer with stride 1 and 128 channels on a 40-pixel-wide image
  function automatic scn_tile_cmd_t make_rate_conv(input scn_tile_cmd_t c);
    int unsigned m0, k0;
    m0 = Rows * $urandom_range(6);
    k0 = 512 * $urandom_range(1);
    c.conv = 1'b1;
    c.a_addr = SpadAddrW'(16 * 256);
    c.a_scale_addr = SpadAddrW'(16 * 40000);
    c.a_scale_pitch16 = Pitch16W'(16);
    c.ch_pitch = DimW'(128);
    c.geom = '0;
    c.geom.ih = DimW'(6);
    c.geom.iw = DimW'(40);
    c.geom.ow = DimW'(40);
    c.geom.kh = 8'd3;
    c.geom.kw = 8'd3;
    c.geom.stride_h = 4'd1;
    c.geom.stride_w = 4'd1;
    c.geom.dilation_h = 4'd1;
    c.geom.dilation_w = 4'd1;
    c.geom.pad_top = 8'd1;
    c.geom.pad_left = 8'd1;
    c.geom.pixel_pitch16 = Pitch16W'(4);
    c.geom.row_pitch16 = Pitch16W'(160);
    c.geom.oy_first = DimW'(m0 / 40);
    c.geom.ox_first = DimW'(m0 % 40);
    c.ky_first = 8'(k0 / 384);
    c.kx_first = 8'((k0 / 128) % 3);
    c.c_first = DimW'(k0 % 128);
    return c;
  endfunction

  // Element k of tile row r, as the interface specification places it:
  // returns 0 for a padded position, else 1 with the byte address of the
  // element (or of its E2M1 byte) and the input pixel.
  function automatic bit conv_locate(input scn_tile_cmd_t c, input int unsigned r,
                                     input int unsigned k_rel, output int unsigned addr,
                                     output int unsigned pix_index, output int unsigned ch);
    int unsigned m, oy, ox, kx, ky, cc;
    int iy, ix;
    m  = int'(c.geom.ox_first) + r;
    oy = int'(c.geom.oy_first) + m / int'(c.geom.ow);
    ox = m % int'(c.geom.ow);
    cc = int'(c.c_first) + k_rel;
    kx = int'(c.kx_first) + cc / int'(c.ch_pitch);
    cc = cc % int'(c.ch_pitch);
    ky = int'(c.ky_first) + kx / int'(c.geom.kw);
    kx = kx % int'(c.geom.kw);
    iy = int'(oy * c.geom.stride_h + ky * c.geom.dilation_h) - int'(c.geom.pad_top);
    ix = int'(ox * c.geom.stride_w + kx * c.geom.dilation_w) - int'(c.geom.pad_left);
    ch = cc;
    if (iy < 0 || ix < 0 || iy >= int'(c.geom.ih) || ix >= int'(c.geom.iw)) return 1'b0;
    pix_index = int'(iy) * int'(c.geom.iw) + int'(ix);
    addr = int'(c.a_addr) + int'(iy) * 16 * int'(c.geom.row_pitch16)
           + int'(ix) * 16 * int'(c.geom.pixel_pitch16)
           + ((c.a_fmt == ELEM_E2M1) ? cc / 2 : cc);
    return 1'b1;
  endfunction

  function automatic logic [15:0] expect_conv_a(input scn_tile_cmd_t c, input int unsigned g,
                                                input int unsigned r);
    logic [15:0] v;
    int unsigned addr, pix, ch;
    v = '0;
    if (c.a_fmt == ELEM_E2M1) begin
      for (int j = 0; j < 4; j++) begin
        if (4 * g + j < c.k_len && conv_locate(c, r, 4 * g + j, addr, pix, ch)) begin
          v[4*j+:4] = (ch % 2 == 1) ? byte_at(addr) >> 4 : byte_at(addr) & 8'h0F;
        end
      end
    end else if (g < c.k_len && conv_locate(c, r, g, addr, pix, ch)) begin
      v[7:0] = byte_at(addr);
    end
    return v;
  endfunction

  function automatic logic [7:0] expect_conv_scale(input scn_tile_cmd_t c, input int unsigned block,
                                                   input int unsigned block_size,
                                                   input int unsigned r);
    int unsigned addr, pix, ch;
    if (!conv_locate(c, r, block * block_size, addr, pix, ch)) begin
      conv_padded++;
      return (c.scale_mode == SCALE_E4M3_16) ? 8'h38 : 8'h7F;
    end
    return byte_at(int'(c.a_scale_addr) + (ch / block_size) * 16 * int'(c.a_scale_pitch16) + pix);
  endfunction

  // Each context walks blocks of one to three K tiles in order
  int unsigned ctx_tiles_left[TestCtx];

  function automatic void refill_ctx(input int unsigned ctx);
    int unsigned count;
    count = rate_run ? 4 : $urandom_range(3, 1);
    for (int i = 0; i < count; i++) begin
      ctx_queue[ctx].push_back(make_tile(ctx, i == 0, i == count - 1));
    end
  endfunction

  int unsigned current_ctx = 0;
  int unsigned switch_pct = 30;
  tile_t offered;

  // A tile is offered only while the pending slot is free, as the scheduler
  // does, and is accepted in the cycle after.
  always @(posedge clk) begin
    if (!rst_n) begin
      cmd_stg_tile_valid <= 1'b0;
    end else if (cmd_stg_tile_valid) begin
      if (cmd_stg_tile_ready) begin
        pending.push_back(offered);
        cmd_stg_tile_valid <= 1'b0;
      end
    end else if (stg_sched_slot_free && (rate_run || $urandom_range(9) < 8)) begin
      if ($urandom_range(99) < switch_pct) current_ctx = $urandom_range(TestCtx - 1);
      if (ctx_queue[current_ctx].size() == 0 && tiles_made < NumTiles) refill_ctx(current_ctx);
      if (ctx_queue[current_ctx].size() != 0) begin
        offered = ctx_queue[current_ctx].pop_front();
        note_reads(offered.cmd);
        cmd_stg_tile_valid <= 1'b1;
        cmd_stg_tile <= offered.cmd;
      end
    end
  end

  // Random cancels of the pending tile
  int unsigned cancel_pct = 1;

  always @(posedge clk) begin
    if (!rst_n) begin
      sched_stg_cancel <= 1'b0;
    end else begin
      sched_stg_cancel <= ($urandom_range(99) < cancel_pct);
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (stg_all_commit_valid && stg_all_cancel_valid) fail("commit and cancel together");
      if (stg_all_commit_valid) begin
        if (pending.size() == 0) fail("commit without a pending tile");
        if (pending[0].cmd.ctx != stg_all_commit_ctx) fail("commit context");
        stream_q.push_back(pending.pop_front());
        tiles_committed++;
      end
      if (stg_all_cancel_valid) begin
        tile_t t;
        if (pending.size() == 0) fail("cancel without a pending tile");
        if (pending[0].cmd.ctx != stg_all_cancel_ctx) fail("cancel context");
        t = pending.pop_front();
        ctx_queue[t.cmd.ctx].push_front(t);
        tiles_cancelled++;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Words a tile may read
  // --------------------------------------------------------------------------

  // Every word that holds an element or a block scale of the tile, from the
  // layouts of the interface specification. Reads of the last few offered
  // tiles are allowed, because a cancelled tile's queued reads still go out.
  localparam int unsigned RecentTiles = 8;

  int unsigned allowed_words[int];
  int unsigned recent_words[$][$];

  function automatic void allow(ref int unsigned list[$], input int unsigned byte_addr);
    list.push_back((byte_addr >> 4) % MemWords);
  endfunction

  function automatic void note_reads(input scn_tile_cmd_t c);
    int unsigned list[$];
    int unsigned b_bytes, bs, blocks, addr, pix, ch, per_word;
    bit fp4;
    fp4 = (c.a_fmt == ELEM_E2M1);
    per_word = fp4 ? 32 : 16;
    b_bytes = (c.b_fmt == ELEM_E2M1) ? (int'(c.k_len) + 1) / 2 : int'(c.k_len);
    for (int r = 0; r < c.blk.m_valid; r++) begin
      for (int k = 0; k < c.k_len; k += per_word) begin
        if (!c.conv) allow(list, int'(c.a_addr) + r * 16 * int'(c.a_pitch16) + (fp4 ? k / 2 : k));
        else if (conv_locate(c, r, k, addr, pix, ch)) allow(list, addr);
      end
    end
    for (int n = 0; n < c.blk.n_valid && !c.b_kn; n++) begin
      for (int i = 0; i < b_bytes; i += 16)
      allow(list, int'(c.b_addr) + n * 16 * int'(c.b_pitch16) + i);
    end
    for (int k = 0; k < c.k_len && c.b_kn; k++) begin
      allow(list, int'(c.b_addr) + k * 16 * int'(c.b_pitch16));
      if (c.b_fmt != ELEM_E2M1 && c.blk.n_valid > 16)
        allow(list, int'(c.b_addr) + k * 16 * int'(c.b_pitch16) + 16);
    end
    if (c.scale_mode != SCALE_NONE) begin
      bs = (c.scale_mode == SCALE_E4M3_16) ? 16 : 32;
      blocks = (int'(c.k_len) + bs - 1) / bs;
      for (int b = 0; b < blocks; b++) begin
        for (int h = 0; h < 2; h++) begin
          allow(list, int'(c.b_scale_addr) + b * 16 * int'(c.b_scale_pitch16) + 16 * h);
          if (!c.conv)
            allow(list, int'(c.a_scale_addr) + b * 16 * int'(c.a_scale_pitch16) + 16 * h);
        end
        for (int r = 0; r < c.blk.m_valid && c.conv; r++) begin
          if (conv_locate(c, r, b * bs, addr, pix, ch))
            allow(list, int'(c.a_scale_addr) + (ch / bs) * 16 * int'(c.a_scale_pitch16) + pix);
        end
      end
    end
    foreach (list[i]) begin
      if (allowed_words.exists(int'(list[i]))) allowed_words[int'(list[i])]++;
      else allowed_words[int'(list[i])] = 1;
    end
    recent_words.push_back(list);
    if (recent_words.size() > RecentTiles) begin
      foreach (recent_words[0][i]) begin
        int word;
        word = int'(recent_words[0][i]);
        allowed_words[word]--;
        if (allowed_words[word] == 0) allowed_words.delete(word);
      end
      void'(recent_words.pop_front());
    end
  endfunction

  // --------------------------------------------------------------------------
  // Chain and save models
  // --------------------------------------------------------------------------

  int unsigned chain_busy = 0;
  int unsigned pass_rows = 0;
  bit pass_active = 1'b0;
  bit loaded_valid = 1'b0;
  logic [Cols*Fp32W-1:0] loaded_rows[Rows];
  logic [SpadAddrW-1:0] save_base[NumCtx];
  int unsigned save_outstanding[NumCtx];
  int unsigned ack_timer[$];
  int unsigned ack_ctx[$];
  bit chain_stall = 1'b0;
  bit commit_seen = 1'b0;
  bit pass_broken = 1'b0;
  logic [CtxW-1:0] commit_seen_ctx;

  assign arr_stg_restore_ready = pass_active;

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      host_all_ctx_cfg[c] = '0;
      host_all_ctx_cfg[c].save_base = save_base[c];
    end
  end

  // --------------------------------------------------------------------------
  // Wavefront check
  // --------------------------------------------------------------------------

  scn_a_lane_t a_ring[Rows][Ring];
  scn_b_lane_t b_ring[Cols][Ring];
  logic blk_valid_ring[Ring];
  scn_blk_info_t blk_ring[Ring];
  longint unsigned check_from = 0;

  // Block held in the array, as the model sees it
  bit model_acc_valid = 1'b0;
  bit model_acc_last = 1'b0;
  tile_t model_acc_tile;
  int unsigned stream_cycle = 0;

  function automatic int unsigned tile_cycles(input scn_tile_cmd_t c);
    int unsigned spans;
    spans = (int'(c.k_len) + 31) / 32;
    return (c.a_fmt == ELEM_E2M1) ? spans * 8 : spans * 32;
  endfunction

  function automatic logic [15:0] expect_a(input scn_tile_cmd_t c, input int unsigned g,
                                           input int unsigned r);
    logic [15:0] v;
    int unsigned row_base;
    v = '0;
    row_base = int'(c.a_addr) + r * 16 * int'(c.a_pitch16);
    if (r >= c.blk.m_valid) return v;
    if (c.conv) return expect_conv_a(c, g, r);
    if (c.a_fmt == ELEM_E2M1) begin
      for (int j = 0; j < 4; j++) begin
        if (4 * g + j < c.k_len) v[4*j+:4] = nibble_at(row_base, 4 * g + j);
      end
    end else if (g < c.k_len) begin
      v[7:0] = byte_at(row_base + g);
    end
    return v;
  endfunction

  function automatic logic [15:0] expect_b(input scn_tile_cmd_t c, input int unsigned g,
                                           input int unsigned n);
    logic [15:0] v;
    int unsigned pitch;
    v = '0;
    pitch = 16 * int'(c.b_pitch16);
    if (n >= c.blk.n_valid) return v;
    if (c.b_fmt == ELEM_E2M1) begin
      for (int j = 0; j < 4; j++) begin
        int unsigned k;
        k = 4 * g + j;
        if (k < c.k_len) begin
          v[4*j+:4] = c.b_kn ? nibble_at(int'(c.b_addr) + k * pitch, n) :
              nibble_at(int'(c.b_addr) + n * pitch, k);
        end
      end
    end else if (g < c.k_len) begin
      v[7:0] = c.b_kn ? byte_at(int'(c.b_addr) + g * pitch + n) :
          byte_at(int'(c.b_addr) + n * pitch + g);
    end
    return v;
  endfunction

  function automatic logic [7:0] expect_scale(input scn_tile_cmd_t c, input int unsigned g,
                                              input int unsigned lane, input bit is_b);
    int unsigned block_size;
    int unsigned k;
    int unsigned block;
    int unsigned blocks;
    if (c.scale_mode == SCALE_NONE) return 8'd0;
    block_size = (c.scale_mode == SCALE_E4M3_16) ? 16 : 32;
    k = (c.a_fmt == ELEM_E2M1) ? 4 * g : g;
    block = k / block_size;
    blocks = (int'(c.k_len) + block_size - 1) / block_size;
    if (block >= blocks) return 8'd0;
    if (is_b) begin
      if (lane >= c.blk.n_valid) return 8'd0;
      return byte_at(int'(c.b_scale_addr) + block * 16 * int'(c.b_scale_pitch16) + lane);
    end
    if (lane >= c.blk.m_valid) return 8'd0;
    if (c.conv) return expect_conv_scale(c, block, block_size, lane);
    return byte_at(int'(c.a_scale_addr) + block * 16 * int'(c.a_scale_pitch16) + lane);
  endfunction

  // Combined B scale computed with a plain 64-bit multiply
  task automatic check_wide(input scn_tile_cmd_t c, input scn_b_lane_t lane);
    logic [31:0] ta;
    logic [31:0] tb;
    longint unsigned sig_a;
    longint unsigned sig_b;
    int exp_a;
    int exp_b;
    bit nan_t;
    bit inf_t;
    logic [7:0] s;
    int unsigned e4;
    longint unsigned m4;
    ta = c.tensor_scale_a;
    tb = c.tensor_scale_b;
    s  = lane.scale;
    if (c.scale_mode != SCALE_E4M3_16) begin
      if (lane.scale_sig != 0 || lane.scale_exp != 0 || lane.scale_nan || lane.scale_sign)
        fail("combined scale outside scale mode E4M3_16");
      return;
    end
    sig_a = (ta[30:23] != 0) ? (64'd1 << 23) | ta[22:0] : ta[22:0];
    sig_b = (tb[30:23] != 0) ? (64'd1 << 23) | tb[22:0] : tb[22:0];
    exp_a = (ta[30:23] == 0) ? 1 : int'(ta[30:23]);
    exp_b = (tb[30:23] == 0) ? 1 : int'(tb[30:23]);
    inf_t = (ta[30:23] == 8'hFF && ta[22:0] == 0) || (tb[30:23] == 8'hFF && tb[22:0] == 0);
    nan_t = (ta[30:23] == 8'hFF && ta[22:0] != 0) || (tb[30:23] == 8'hFF && tb[22:0] != 0)
            || (inf_t && (ta[30:0] == 0 || tb[30:0] == 0));
    e4 = (s[6:3] == 0) ? 1 : int'(s[6:3]);
    m4 = (s[6:3] != 0) ? 64'(8 + s[2:0]) : 64'(s[2:0]);
    if (lane.scale_nan != (nan_t || s[6:0] == 7'h7F)) fail("combined scale NaN flag");
    if (lane.scale_sign != (ta[31] ^ tb[31] ^ s[7])) fail("combined scale sign");
    if (inf_t) begin
      if (lane.scale_exp != 11'h7FF || lane.scale_sig != 52'(m4)) fail("infinite tensor product");
    end else begin
      if (lane.scale_exp != 11'(exp_a + exp_b + int'(e4))) fail("combined scale exponent");
      if (lane.scale_sig != 52'(m4 * sig_a * sig_b)) fail("combined scale significand");
    end
  endtask

  task automatic check_wavefront(input longint unsigned w);
    scn_a_lane_t a0;
    scn_b_lane_t b0;
    scn_tile_cmd_t c;
    int unsigned g;
    bit fp4;
    int unsigned k;
    bit expect_boundary;
    bit expect_restore;
    bit cont;
    a0 = a_ring[0][w%Ring];
    b0 = b_ring[0][w%Ring];

    // Every lane must show the same wavefront kind, which checks the skew
    for (int r = 0; r < Rows; r++) begin
      scn_a_lane_t a;
      a = a_ring[r][(w+r)%Ring];
      if (a.valid != a0.valid || a.boundary != a0.boundary || a.restore != a0.restore
          || a.span_start != a0.span_start || a.half_start != a0.half_start)
        fail($sformatf("A row %0d out of skew", r));
    end
    for (int n = 0; n < Cols; n++) begin
      scn_b_lane_t b;
      b = b_ring[n][(w+n)%Ring];
      if (b.valid != a0.valid || b.boundary != a0.boundary || b.span_start != a0.span_start
          || b.half_start != a0.half_start)
        fail($sformatf("B column %0d out of skew", n));
    end

    if (rate_run && rate_started && !a0.valid && !a0.boundary
        && (stream_q.size() != 0 || pending.size() != 0)) begin
      rate_bubbles++;
    end
    if (a0.valid) rate_started = 1'b1;

    if (!a0.valid && !a0.boundary) begin
      if (a0 != '0 || b0 != '0 || blk_valid_ring[w%Ring]) fail("bubble carries data");
      return;
    end

    // Outgoing block
    if (a0.boundary) begin
      boundaries_seen++;
      if (blk_valid_ring[w%Ring] != model_acc_valid) fail("block valid at boundary");
      if (model_acc_valid) begin
        scn_blk_info_t e;
        e = model_acc_tile.cmd.blk;
        if (!model_acc_last) begin
          e.save = 1'b1;
          e.last_block = 1'b0;
          e.out_fmt = OUT_FP32;
          e.out_addr = save_base[model_acc_tile.cmd.ctx];
          e.out_pitch16 = Pitch16W'(Cols * 4 / 16);
          e.m_valid = 6'(Rows);
          e.n_valid = 6'(Cols);
        end
        if (blk_ring[w%Ring] != e) fail("outgoing block description");
      end
    end else if (blk_valid_ring[w%Ring]) begin
      fail("block valid without boundary");
    end

    if (!a0.valid) begin
      if (!(model_acc_valid && model_acc_last)) fail("flush without a finished block");
      if (stream_q.size() != 0 && stream_cycle != 0) fail("flush inside a tile");
      flushes_seen++;
      model_acc_valid = 1'b0;
      return;
    end

    if (stream_q.size() == 0) fail("wavefront without a committed tile");
    c   = stream_q[0].cmd;
    g   = stream_cycle;
    fp4 = (c.a_fmt == ELEM_E2M1);
    k   = fp4 ? 4 * g : g;

    if (g == 0) begin
      cont = !c.first_k && model_acc_valid && !model_acc_last
             && model_acc_tile.cmd.ctx == c.ctx && model_acc_tile.cmd.epoch == c.epoch;
      expect_boundary = !cont;
      expect_restore = !c.first_k && !cont;
      if (a0.boundary != expect_boundary) fail("boundary flag at tile start");
      if (a0.restore != expect_restore) fail("restore flag at tile start");
      if (expect_restore) begin
        if (!loaded_valid) fail("restore boundary before a restore pass");
        for (int i = 0; i < Rows; i++) begin
          for (int wd = 0; wd < Cols / 4; wd++) begin
            if (loaded_rows[i][128*wd+:128] !==
                spad_mem[(int'(save_base[c.ctx])+Cols*4*i+16*wd)>>4])
              fail($sformatf("restore row %0d word %0d", i, wd));
          end
        end
        restores_checked++;
        loaded_valid = 1'b0;
      end
      if (!cont) model_acc_valid = 1'b1;
      model_acc_last = c.last_k;
      model_acc_tile = stream_q[0];
    end else if (a0.boundary || a0.restore) begin
      fail("boundary inside a tile");
    end

    if (a0.span_start != (k % 32 == 0)) fail("span start");
    if (a0.half_start != (c.scale_mode == SCALE_E4M3_16 && k % 16 == 0)) fail("half start");
    for (int r = 0; r < Rows; r++) begin
      scn_a_lane_t a;
      a = a_ring[r][(w+r)%Ring];
      if (a.fmt != c.a_fmt || a.scale_mode != c.scale_mode) fail("A format");
      if (a.data != expect_a(c, g, r))
        fail($sformatf("A row %0d cycle %0d data %h expected %h", r, g, a.data, expect_a(c, g, r)));
      if (a.scale != expect_scale(c, g, r, 1'b0))
        fail($sformatf(
             "A row %0d cycle %0d scale %h expected %h mode %0d fmt %0d k %0d tile %0d",
             r,
             g,
             a.scale,
             expect_scale(
                 c, g, r, 1'b0
             ),
             c.scale_mode,
             c.a_fmt,
             c.k_len,
             stream_q[0].id
             ));
    end
    for (int n = 0; n < Cols; n++) begin
      scn_b_lane_t b;
      b = b_ring[n][(w+n)%Ring];
      if (b.fmt != c.b_fmt || b.scale_mode != c.scale_mode) fail("B format");
      if (b.data != expect_b(c, g, n))
        fail($sformatf(
             "B column %0d cycle %0d data %h expected %h kn %0d",
             n,
             g,
             b.data,
             expect_b(
                 c, g, n
             ),
             c.b_kn
             ));
      if (b.scale != expect_scale(c, g, n, 1'b1))
        fail($sformatf("B column %0d cycle %0d scale", n, g));
      check_wide(c, b);
    end
    wavefronts_checked++;
    stream_cycle++;
    if (stream_cycle == tile_cycles(c)) begin
      stream_cycle = 0;
      void'(stream_q.pop_front());
    end
  endtask

  // --------------------------------------------------------------------------
  // Per-cycle models
  // --------------------------------------------------------------------------

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      chain_busy <= 0;
      pass_active <= 1'b0;
      pass_rows <= 0;
      arr_stg_chain_ready <= 1'b0;
      quant_stg_save_ack_valid <= 1'b0;
      commit_seen <= 1'b0;
    end else begin
      // Ring capture and check of the wavefront that has fully arrived
      for (int r = 0; r < Rows; r++) a_ring[r][cycle%Ring] = stg_arr_a[r];
      for (int n = 0; n < Cols; n++) b_ring[n][cycle%Ring] = stg_arr_b[n];
      blk_valid_ring[cycle%Ring] = stg_arr_blk_valid;
      blk_ring[cycle%Ring] = stg_arr_blk;
      if (cycle >= check_from + SkewSpan) check_wavefront(cycle - SkewSpan);

      // Chain: an exchange or pass keeps it busy
      if (stg_arr_a[0].boundary) begin
        if (chain_busy != 0 || pass_active || !arr_stg_chain_ready && chain_busy != 0)
          fail("boundary while the chain is busy");
        if (stg_arr_blk_valid && stg_arr_blk.save) begin
          save_outstanding[stg_arr_blk.ctx]++;
          ack_timer.push_back($urandom_range(300, 40));
          ack_ctx.push_back(int'(stg_arr_blk.ctx));
        end
        chain_busy <= Rows + Cols + $urandom_range(60, 30);
      end else if (pass_active) begin
        if (stg_arr_restore_valid) begin
          loaded_rows[Rows-1-pass_rows] = stg_arr_restore_row;
        end else begin
          // Only a cancelled restore may leave a pass short of rows
          pass_broken = 1'b1;
        end
        pass_rows <= pass_rows + 1;
        if (pass_rows == Rows - 1) begin
          pass_active <= 1'b0;
          loaded_valid = !pass_broken && !(stg_arr_restore_valid == 1'b0);
          chain_busy <= 3;
          restore_passes++;
        end
      end else if (stg_arr_restore_valid && chain_busy == 0 && arr_stg_chain_ready) begin
        pass_active <= 1'b1;
        pass_rows   <= 0;
        pass_broken  = 1'b0;
        loaded_valid = 1'b0;
      end else if (chain_busy != 0) begin
        chain_busy <= chain_busy - 1;
      end
      chain_stall <= rate_run ? 1'b0 : (($urandom_range(99) < 5) ? ~chain_stall : chain_stall);
      arr_stg_chain_ready <= (chain_busy <= 1) && !pass_active && !stg_arr_a[0].boundary
                             && !(stg_arr_restore_valid && !pass_active && chain_busy == 0)
                             && !chain_stall;

      // Save acknowledges
      quant_stg_save_ack_valid <= 1'b0;
      for (int i = 0; i < ack_timer.size(); i++) begin
        if (ack_timer[i] != 0) ack_timer[i]--;
      end
      if (ack_timer.size() != 0 && ack_timer[0] == 0) begin
        quant_stg_save_ack_valid <= 1'b1;
        quant_stg_save_ack_ctx   <= CtxW'(ack_ctx[0]);
        save_outstanding[ack_ctx[0]]--;
        void'(ack_timer.pop_front());
        void'(ack_ctx.pop_front());
      end

      // Operand and scale reads stay inside the operands of recent tiles
      for (int l = 0; l < StgRdLanes - 2; l++) begin
        if (stg_spad_req_valid[l] && spad_stg_req_ready[l] && !allowed_words.exists(
                int'(stg_spad_req[l].word_addr)
            ))
          fail($sformatf(
               "lane %0d read word %h outside every recent operand", l, stg_spad_req[l].word_addr));
      end

      // Restore reads only after the save has landed
      for (int l = StgRdLanes - 2; l < StgRdLanes; l++) begin
        if (stg_spad_req_valid[l] && save_outstanding[stg_spad_req[l].ctx] != 0)
          fail("restore read before the save was acknowledged");
      end

      // Owner follows the tile on the array
      if (commit_seen && (!stg_sched_owner_valid || stg_sched_owner_ctx != commit_seen_ctx))
        fail("owner does not follow the committed tile");
      commit_seen <= stg_all_commit_valid;
      commit_seen_ctx <= stg_all_commit_ctx;
    end
  end

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------

  task automatic reset_models();
    pending.delete();
    stream_q.delete();
    for (int c = 0; c < TestCtx; c++) ctx_queue[c].delete();
    ack_timer.delete();
    ack_ctx.delete();
    for (int c = 0; c < NumCtx; c++) save_outstanding[c] = 0;
    model_acc_valid = 1'b0;
    loaded_valid = 1'b0;
    stream_cycle = 0;
    for (int r = 0; r < Rows; r++) for (int i = 0; i < Ring; i++) a_ring[r][i] = '0;
    for (int n = 0; n < Cols; n++) for (int i = 0; i < Ring; i++) b_ring[n][i] = '0;
    for (int i = 0; i < Ring; i++) blk_valid_ring[i] = 1'b0;
  endtask

  initial begin
    longint unsigned reset_at;
    bit reset_done;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    // A run line may draw its own seed after the common one
    void'($value$plusargs("run_seed=%d", seed));
    void'($urandom(seed));
    bank_mode = (seed % 2 == 0);
    grant_pct = 60 + (seed * 7) % 41;
    if ($value$plusargs("rate=%s", rate_mode)) begin
      rate_run   = 1'b1;
      bank_mode  = 1'b0;
      grant_pct  = 100;
      switch_pct = 0;
      cancel_pct = 0;
    end
    for (int i = 0; i < MemWords; i++) begin
      spad_mem[i] = {$urandom, $urandom, $urandom, $urandom};
    end
    for (int c = 0; c < NumCtx; c++) begin
      save_base[c] = SpadAddrW'(32'h8_0000 + c * 32'h1000);
      save_outstanding[c] = 0;
    end
    fault_all_stop = '0;
    fault_all_epoch = '0;
    fault_all_clear = '0;
    cmd_stg_tile = '0;
    reset_models();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    reset_at   = 3000 + $urandom_range(3000);
    reset_done = rate_run;
    while (!(tiles_made >= NumTiles && pending.size() == 0 && stream_q.size() == 0
             && !cmd_stg_tile_valid && ctx_queue_empty() && !model_acc_valid && reset_done)) begin
      @(posedge clk);
      if (cycle > Watchdog) begin
        $display(
            "pending %0d stream %0d acc %0d last %0d slot_valid %b pend_ptr %0d str %0d dead %0d restore %0d chain %0d guard %0d data_ready %0d busy %b",
            pending.size(), stream_q.size(), model_acc_valid, model_acc_last,
            u_dut.u_slots.slot_valid_q, u_dut.pend_ptr_q, u_dut.u_slots.str_active_q,
            u_dut.dead_valid_q, u_dut.u_restore.state_q, arr_stg_chain_ready,
            u_dut.u_slots.guard_q, u_dut.u_slots.data_ready, u_dut.u_walkers.walk_busy);
        $display("restore returned %0d %0d inflight %0d %0d busy %b req %b",
                 u_dut.u_restore.returned_q[0], u_dut.u_restore.returned_q[1],
                 u_dut.u_restore.inflight_q[0], u_dut.u_restore.inflight_q[1],
                 u_dut.u_restore.walk_busy, u_dut.u_restore.req_valid);
        $display("dead_held %0d req %b meta %b build_idle %0d dead_tag %0d", u_dut.buffer_dead_held,
                 u_dut.req_valid, u_dut.meta_out_valid, u_dut.build_idle, u_dut.dead_tag_q);
        $display("a hv %b tag %b  b hv %b tag %b kn hv %b tag %b sa %b %b sb %b %b",
                 u_dut.u_wave.a_head_valid, u_dut.u_wave.a_head_tag, u_dut.u_wave.b_head_valid,
                 u_dut.u_wave.b_head_tag, u_dut.u_wave.kn_head_valid, u_dut.u_wave.kn_head_tag,
                 u_dut.u_wave.sa_head_valid, u_dut.u_wave.sa_head_tag, u_dut.u_wave.sb_head_valid,
                 u_dut.u_wave.sb_head_tag);
        fail("watchdog expired");
      end
      if (!reset_done && cycle == reset_at) begin
        // Reset in mid-traffic, then a tile offered in the first cycle after
        rst_n <= 1'b0;
        @(posedge clk);
        @(posedge clk);
        reset_models();
        check_from = cycle + 2;
        rst_n <= 1'b1;
        reset_done = 1'b1;
      end
    end
    repeat (200) @(posedge clk);
    if (stg_fault_busy != '0) fail("context busy after the traffic drained");
    if (wavefronts_checked == 0 || tiles_committed < NumTiles / 2) fail("too little traffic");
    $display("conv %0d stride2 %0d dilation2 %0d asym %0d groups %0d pitch32 %0d pitch64 %0d",
             conv_tiles, conv_stride2, conv_dilation2, conv_asym_pad, conv_groups, conv_pitch32,
             conv_pitch64);
    $display("conv multi-row %0d ow1 %0d padded scales %0d fp4 %0d pv %0d", conv_multi_row,
             conv_ow1, conv_padded, conv_fp4, pv_tiles);
    if (rate_run) begin
      $display("rate %s: %0d bubbles with work waiting", rate_mode, rate_bubbles);
      if (rate_bubbles != 0)
        fail($sformatf("%0d bubbles between back-to-back tiles", rate_bubbles));
    end else if (conv_stride2 == 0 || conv_dilation2 == 0 || conv_asym_pad == 0 || conv_groups == 0
        || conv_pitch32 == 0 || conv_pitch64 == 0 || conv_multi_row == 0 || conv_ow1 == 0
        || conv_padded == 0 || conv_fp4 == 0 || pv_tiles == 0)
      fail("a CONV or PV tile kind was never generated");
    $display(
        "tiles %0d committed %0d cancelled %0d wavefronts %0d boundaries %0d flushes %0d restores %0d passes %0d",
        tiles_made, tiles_committed, tiles_cancelled, wavefronts_checked, boundaries_seen,
        flushes_seen, restores_checked, restore_passes);
    $display("TEST %s PASS", TestName);
    $finish;
  end

  function automatic bit ctx_queue_empty();
    for (int c = 0; c < TestCtx; c++) if (ctx_queue[c].size() != 0) return 1'b0;
    return 1'b1;
  endfunction

endmodule
