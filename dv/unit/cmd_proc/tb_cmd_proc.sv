// ============================================================================
// tb_cmd_proc.sv
// Command processor unit test
// ============================================================================

module tb_cmd_proc;

  import scn_pkg::*;

  localparam string TestName = "cmd_proc";
  localparam int Watchdog = 400000;
  localparam int StopSlack = 8;
  localparam int PartBytes = 131072;

  // --------------------------------------------------------------------------
  // Descriptor model
  // --------------------------------------------------------------------------

  typedef struct {
    int           op;
    bit           fence;
    bit           irq;
    bit           wait_en;
    bit           sig_en;
    int           wait_ev;
    int           sig_ev;
    longint       mem_addr;
    int           spad_addr;
    int           row_bytes;
    int           rows;
    int           planes;
    int           spad_row_stride;
    int           spad_plane_stride;
    int           a_fmt;
    int           b_fmt;
    int           mode;
    int           out_fmt;
    bit           b_kn;
    bit           bias_en;
    bit           col_en;
    bit           relu;
    int           m;
    int           n;
    int           k;
    int           a_addr;
    int           b_addr;
    int           out_addr;
    int           a_pitch;
    int           b_pitch;
    int           out_pitch;
    int           as_addr;
    int           bs_addr;
    int           os_addr;
    int           as_pitch;
    int           bs_pitch;
    int           bias_addr;
    int           w14;
    int           w15;
    // CONV, ATTN and VECTOR, byte addresses
    bit           gelu;
    int           subop;
    int           ih;
    int           iw;
    int           oc;
    int           groups;
    int           kh;
    int           kw;
    int           sh;
    int           sw;
    int           dh;
    int           dw;
    int           pt;
    int           pb;
    int           pl;
    int           pr;
    int           chp;
    int           ipp;
    int           os_pitch;
    int           lq;
    int           lk;
    int           hd;
    int           v_fmt;
    int           v_addr;
    int           v_pitch;
    int           vs_addr;
    int           vs_pitch;
    int           scratch;
    int           softmax;
    int           pa_addr;
    int           pb_addr;
    int           eps;
    logic [511:0] poke;
    int           expect_code;
  } desc_t;

  typedef struct {
    int lo;
    int hi;
  } range_t;

  function automatic desc_t desc_blank(input int op);
    desc_t d;
    d = '{default: 0};
    d.op = op;
    d.poke = '0;
    return d;
  endfunction

  function automatic scn_desc_tensor_t tensor(input int addr, input int pitch16);
    scn_desc_tensor_t t;
    t.addr16  = 16'(addr / 16);
    t.pitch16 = 16'(pitch16);
    return t;
  endfunction

  function automatic logic [511:0] encode_new(input desc_t d, input scn_desc_hdr_t h);
    scn_desc_conv_t c;
    scn_desc_attn_t a;
    scn_desc_vec_t  v;
    scn_desc_kernel_t k;
    scn_desc_pad_t  p;
    k.kh = 8'(d.kh);
    k.kw = 8'(d.kw);
    k.stride_h = 4'(d.sh);
    k.stride_w = 4'(d.sw);
    k.dilation_h = 4'(d.dh);
    k.dilation_w = 4'(d.dw);
    p.pad_top = 8'(d.pt);
    p.pad_bottom = 8'(d.pb);
    p.pad_left = 8'(d.pl);
    p.pad_right = 8'(d.pr);
    if (d.op == 4) begin
      c = '0;
      c.hdr = h;
      c.fmt.a_fmt = scn_elem_fmt_e'(d.a_fmt);
      c.fmt.b_fmt = scn_elem_fmt_e'(d.b_fmt);
      c.fmt.scale_mode = scn_scale_mode_e'(d.mode);
      c.fmt.out_fmt = scn_out_fmt_e'(d.out_fmt);
      c.fmt.bias_en = d.bias_en;
      c.fmt.col_scale_en = d.col_en;
      c.fmt.relu = d.relu;
      c.fmt.gelu = d.gelu;
      c.ih = 16'(d.ih);
      c.iw = 16'(d.iw);
      c.oc = 16'(d.oc);
      c.groups = 16'(d.groups);
      c.kernel = k;
      c.pad = p;
      c.ch_pitch = 16'(d.chp);
      c.in_pixel_pitch16 = 16'(d.ipp);
      c.in = tensor(d.a_addr, d.a_pitch);
      c.weight = tensor(d.b_addr, d.b_pitch);
      c.out = tensor(d.out_addr, d.out_pitch);
      c.in_scale = tensor(d.as_addr, d.as_pitch);
      c.w_scale = tensor(d.bs_addr, d.bs_pitch);
      c.out_scale = tensor(d.os_addr, d.os_pitch);
      c.bias_addr16 = 16'(d.bias_addr / 16);
      c.col_scale_addr16 = 16'(d.w14 / 16);
      if (d.mode == 2) begin
        c.tensor_scale_in = 32'(d.w14);
        c.tensor_scale_w  = 32'(d.w15);
        c.col_scale_addr16 = '0;
      end
      return c;
    end
    if (d.op == 5) begin
      a = '0;
      a.hdr = h;
      a.fmt.q_fmt = scn_elem_fmt_e'(d.a_fmt);
      a.fmt.k_fmt = scn_elem_fmt_e'(d.b_fmt);
      a.fmt.scale_mode = scn_scale_mode_e'(d.mode);
      a.fmt.out_fmt = scn_out_fmt_e'(d.out_fmt);
      a.fmt.v_fmt = scn_elem_fmt_e'(d.v_fmt);
      a.lq = 16'(d.lq);
      a.lk = 16'(d.lk);
      a.d = 16'(d.hd);
      a.q = tensor(d.a_addr, d.a_pitch);
      a.k = tensor(d.b_addr, d.b_pitch);
      a.v = tensor(d.v_addr, d.v_pitch);
      a.out = tensor(d.out_addr, d.out_pitch);
      a.q_scale = tensor(d.as_addr, d.as_pitch);
      a.k_scale = tensor(d.bs_addr, d.bs_pitch);
      a.v_scale = tensor(d.vs_addr, d.vs_pitch);
      a.out_scale = tensor(d.os_addr, d.os_pitch);
      a.softmax_scale = 32'(d.softmax);
      a.scratch_addr16 = 16'(d.scratch / 16);
      return a;
    end
    v = '0;
    v.hdr = h;
    v.hdr.subop = 8'(d.subop);
    v.fmt.in_fmt = 4'(d.a_fmt);
    v.fmt.out_fmt = 4'(d.out_fmt);
    v.fmt.bias_en = d.bias_en;
    v.fmt.scale_en = d.col_en;
    v.fmt.relu = d.relu;
    v.fmt.gelu = d.gelu;
    v.rows = 16'(d.ih);
    v.cols = 16'(d.iw);
    v.channels = 16'(d.oc);
    v.kernel = k;
    v.pad = p;
    v.in = tensor(d.a_addr, d.a_pitch);
    v.out = tensor(d.out_addr, d.out_pitch);
    v.in_scale = tensor(d.as_addr, d.as_pitch);
    v.out_scale = tensor(d.os_addr, d.os_pitch);
    v.param_a_addr16 = 16'(d.pa_addr / 16);
    v.param_b_addr16 = 16'(d.pb_addr / 16);
    v.w_addr16 = 16'(d.b_addr / 16);
    v.in_pixel_pitch16 = 16'(d.ipp);
    v.eps = 32'(d.eps);
    return v;
  endfunction

  function automatic logic [511:0] encode(input desc_t d);
    scn_desc_gemm_t g;
    scn_desc_dma_t x;
    scn_desc_hdr_t h;
    logic [511:0] raw;
    h              = '0;
    h.opcode       = scn_opcode_e'(d.op);
    h.fence        = d.fence;
    h.irq          = d.irq;
    h.wait_en      = d.wait_en;
    h.signal_en    = d.sig_en;
    h.wait_event   = 4'(d.wait_ev);
    h.signal_event = 4'(d.sig_ev);
    if (d.op >= 4 && d.op <= 6) begin
      raw = encode_new(d, h);
    end else if (d.op == 1 || d.op == 2) begin
      x                   = '0;
      x.hdr               = h;
      x.mem_addr_lo       = d.mem_addr[31:0];
      x.mem_addr_hi       = d.mem_addr[47:32];
      x.spad_addr         = 20'(d.spad_addr);
      x.row_bytes         = 20'(d.row_bytes);
      x.rows              = 16'(d.rows);
      x.planes            = 16'(d.planes);
      x.mem_row_stride    = 32'(d.row_bytes);
      x.mem_plane_stride  = 32'(d.row_bytes * d.rows);
      x.spad_row_stride   = 20'(d.spad_row_stride);
      x.spad_plane_stride = 20'(d.spad_plane_stride);
      raw                 = x;
    end else begin
      g                  = '0;
      g.hdr              = h;
      g.fmt.a_fmt        = scn_elem_fmt_e'(d.a_fmt);
      g.fmt.b_fmt        = scn_elem_fmt_e'(d.b_fmt);
      g.fmt.scale_mode   = scn_scale_mode_e'(d.mode);
      g.fmt.out_fmt      = scn_out_fmt_e'(d.out_fmt);
      g.fmt.b_kn         = d.b_kn;
      g.fmt.bias_en      = d.bias_en;
      g.fmt.col_scale_en = d.col_en;
      g.fmt.relu         = d.relu;
      g.m                = 16'(d.m);
      g.n                = 16'(d.n);
      g.k                = 16'(d.k);
      g.a_addr           = 20'(d.a_addr);
      g.b_addr           = 20'(d.b_addr);
      g.out_addr         = 20'(d.out_addr);
      g.a_pitch16        = 16'(d.a_pitch);
      g.b_pitch16        = 16'(d.b_pitch);
      g.out_pitch16      = 16'(d.out_pitch);
      g.a_scale_addr     = 20'(d.as_addr);
      g.b_scale_addr     = 20'(d.bs_addr);
      g.out_scale_addr   = 20'(d.os_addr);
      g.a_scale_pitch16  = 16'(d.as_pitch);
      g.b_scale_pitch16  = 16'(d.bs_pitch);
      g.bias_addr        = 20'(d.bias_addr);
      g.w14              = 32'(d.w14);
      g.tensor_scale_b   = 32'(d.w15);
      raw                = g;
    end
    return raw | d.poke;
  endfunction

  // --------------------------------------------------------------------------
  // Independent range and tile model
  // --------------------------------------------------------------------------

  function automatic int ceil_div(input int value, input int unit);
    return (value + unit - 1) / unit;
  endfunction

  function automatic int nibbles_to_bytes(input int count, input bit nibble);
    return nibble ? ceil_div(count, 2) : count;
  endfunction

  // Ranges: 0 A, 1 B, 2 C, 3 A scales, 4 B scales, 5 C scales, 6 bias, 7 col
  function automatic void gemm_ranges(input desc_t d, output range_t r[8], output bit used[8]);
    int a_bytes;
    int b_row;
    int out_row;
    int blocks;
    int out_blocks;
    int block_size;
    a_bytes = nibbles_to_bytes(d.k, d.a_fmt == 3);
    b_row = d.b_kn ? nibbles_to_bytes(d.n, d.b_fmt == 3) : nibbles_to_bytes(d.k, d.b_fmt == 3);
    out_row = (d.out_fmt == 0) ? ceil_div(d.n, 32) * 128 : (d.out_fmt >= 4) ?
        ceil_div(d.n, 32) * 16 : ceil_div(d.n, 32) * 32;
    block_size = (d.mode == 2) ? 16 : 32;
    blocks = ceil_div(d.k, block_size);
    out_blocks = (d.out_fmt == 5) ? 2 * ceil_div(d.n, 32) : ceil_div(d.n, 32);
    r[0] = '{d.a_addr, d.a_addr + (d.m - 1) * d.a_pitch * 16 + ceil_div(a_bytes, 16) * 16 - 1};
    r[1] = '{
        d.b_addr,
        d.b_addr + ((d.b_kn ? d.k : d.n) - 1) * d.b_pitch * 16 + ceil_div(b_row, 16) * 16 - 1
    };
    r[2] = '{d.out_addr, d.out_addr + (d.m - 1) * d.out_pitch * 16 + out_row - 1};
    r[3] = '{d.as_addr, d.as_addr + (blocks - 1) * d.as_pitch * 16 + ceil_div(d.m, 32) * 32 - 1};
    r[4] = '{d.bs_addr, d.bs_addr + (blocks - 1) * d.bs_pitch * 16 + ceil_div(d.n, 32) * 32 - 1};
    r[5] = '{
        d.os_addr,
        d.os_addr + (out_blocks - 1) * d.as_pitch * 16 + ceil_div(d.m, 32) * 32 - 1
    };
    r[6] = '{d.bias_addr, d.bias_addr + ceil_div(d.n, 32) * 128 - 1};
    r[7] = '{d.w14, d.w14 + ceil_div(d.n, 32) * 128 - 1};
    used[0] = 1;
    used[1] = 1;
    used[2] = 1;
    used[3] = d.mode != 0;
    used[4] = d.mode != 0;
    used[5] = d.out_fmt >= 2;
    used[6] = d.bias_en;
    used[7] = d.col_en;
  endfunction

  function automatic bit overlaps(input range_t x, input range_t y);
    return x.lo <= y.hi && y.lo <= x.hi;
  endfunction

  function automatic bit inputs_overlap_outputs(input desc_t later, input desc_t earlier);
    range_t rl[8];
    range_t re[8];
    bit     ul[8];
    bit     ue[8];
    gemm_ranges(later, rl, ul);
    gemm_ranges(earlier, re, ue);
    foreach (rl[i]) begin
      if (i == 2 || i == 5 || !ul[i]) continue;
      if (overlaps(rl[i], re[2])) return 1;
      if (ue[5] && overlaps(rl[i], re[5])) return 1;
    end
    return 0;
  endfunction

  function automatic bit gemm_fits(input desc_t d, input int part_lo, input int part_hi);
    range_t r[8];
    bit     u[8];
    gemm_ranges(d, r, u);
    foreach (r[i]) begin
      if (u[i] && (r[i].lo < part_lo || r[i].hi >= part_hi)) return 0;
    end
    return 1;
  endfunction

  function automatic void expected_tiles(input desc_t d, input int ctx, input int epoch,
                                         input bit high_prio, input int job_id, input int save_base,
                                         ref scn_tile_cmd_t tiles[$]);
    int k_tile;
    int block_size;
    int m_tiles;
    int n_tiles;
    int k_tiles;
    bit e2m1;
    e2m1       = d.a_fmt == 3;
    k_tile     = e2m1 ? 512 : 256;
    block_size = (d.mode == 2) ? 16 : 32;
    m_tiles    = ceil_div(d.m, 32);
    n_tiles    = ceil_div(d.n, 32);
    k_tiles    = ceil_div(d.k, k_tile);
    tiles.delete();
    for (int mi = 0; mi < m_tiles; mi++) begin
      for (int ni = 0; ni < n_tiles; ni++) begin
        for (int ki = 0; ki < k_tiles; ki++) begin
          scn_tile_cmd_t t;
          int m0;
          int n0;
          int k0;
          int out_col_bytes;
          m0            = mi * 32;
          n0            = ni * 32;
          k0            = ki * k_tile;
          out_col_bytes = (d.out_fmt == 0) ? n0 * 4 : (d.out_fmt >= 4) ? n0 / 2 : n0;
          t             = '0;
          t.ctx         = 3'(ctx);
          t.epoch       = 4'(epoch);
          t.high_prio   = high_prio;
          t.a_fmt       = scn_elem_fmt_e'(d.a_fmt);
          t.b_fmt       = scn_elem_fmt_e'(d.b_fmt);
          t.scale_mode  = scn_scale_mode_e'(d.mode);
          t.b_kn        = d.b_kn;
          t.a_addr      = 20'(d.a_addr + m0 * d.a_pitch * 16 + nibbles_to_bytes(k0, e2m1));
          t.a_pitch16   = 16'(d.a_pitch);
          if (d.b_kn) begin
            t.b_addr = 20'(d.b_addr + k0 * d.b_pitch * 16 + nibbles_to_bytes(n0, d.b_fmt == 3));
          end else begin
            t.b_addr = 20'(d.b_addr + n0 * d.b_pitch * 16 + nibbles_to_bytes(k0, d.b_fmt == 3));
          end
          t.b_pitch16 = 16'(d.b_pitch);
          t.k_len = 10'((d.k - k0 < k_tile) ? d.k - k0 : k_tile);
          t.a_scale_addr = 20'(d.as_addr + (k0 / block_size) * d.as_pitch * 16 + m0);
          t.a_scale_pitch16 = 16'(d.as_pitch);
          t.b_scale_addr = 20'(d.bs_addr + (k0 / block_size) * d.bs_pitch * 16 + n0);
          t.b_scale_pitch16 = 16'(d.bs_pitch);
          t.tensor_scale_a = (d.mode == 2) ? 32'(d.w14) : '0;
          t.tensor_scale_b = (d.mode == 2) ? 32'(d.w15) : '0;
          t.first_k = ki == 0;
          t.last_k = ki == k_tiles - 1;
          t.save_addr = 20'(save_base);
          t.blk.ctx = 3'(ctx);
          t.blk.epoch = 4'(epoch);
          t.blk.high_prio = high_prio;
          t.blk.int_acc = d.a_fmt == 0;
          t.blk.job_id = 12'(job_id);
          t.blk.last_block = mi == m_tiles - 1 && ni == n_tiles - 1;
          t.blk.out_fmt = scn_out_fmt_e'(d.out_fmt);
          t.blk.bias_en = d.bias_en;
          t.blk.col_scale_en = d.col_en;
          t.blk.relu = d.relu;
          t.blk.m_valid = 6'((d.m - m0 < 32) ? d.m - m0 : 32);
          t.blk.n_valid = 6'((d.n - n0 < 32) ? d.n - n0 : 32);
          t.blk.out_addr = 20'(d.out_addr + m0 * d.out_pitch * 16 + out_col_bytes);
          t.blk.out_pitch16 = 16'(d.out_pitch);
          t.blk.out_scale_pitch16 = 16'(d.as_pitch);
          t.blk.out_scale_addr = 20'(d.os_addr + ((d.out_fmt == 5) ? 2 * ni : ni) * d.as_pitch * 16
                                     + m0);
          t.blk.bias_addr = 20'(d.bias_addr + n0 * 4);
          t.blk.col_scale_addr = 20'(d.w14 + n0 * 4);
          tiles.push_back(t);
        end
      end
    end
  endfunction


  // --------------------------------------------------------------------------
  // CONV, ATTN and VECTOR model
  // --------------------------------------------------------------------------

  // Size of an element in half bytes
  function automatic int half_bytes_of_out(input int fmt);
    return (fmt == 0) ? 8 : (fmt >= 4) ? 1 : 2;
  endfunction

  function automatic int half_bytes_of_elem(input int fmt);
    return (fmt == 3) ? 1 : 2;
  endfunction

  function automatic int ceil32(input int value);
    return ceil_div(value, 32) * 32;
  endfunction

  function automatic range_t span(input int lo, input int last_byte);
    return '{lo, (last_byte / 16) * 16 + 15};
  endfunction

  // Output size of a window along one axis, or 0 when the padded input is
  // smaller than the kernel
  function automatic int out_size(input int in, input int pad_a, input int pad_b,
                                  input int kernel, input int dilation, input int stride);
    int extent;
    extent = dilation * (kernel - 1) + 1;
    if (in + pad_a + pad_b < extent) return 0;
    return (in + pad_a + pad_b - extent) / stride + 1;
  endfunction

  function automatic int conv_oh(input desc_t d);
    return out_size(d.ih, d.pt, d.pb, d.kh, d.dh, d.sh);
  endfunction

  function automatic int conv_ow(input desc_t d);
    return out_size(d.iw, d.pl, d.pr, d.kw, d.dw, d.sw);
  endfunction

  // Input and output ranges of a compute job
  function automatic void job_ranges(input desc_t d, ref range_t ins[$], ref range_t outs[$]);
    ins.delete();
    outs.delete();
    if (d.op == 3) begin
      range_t r[8];
      bit     u[8];
      gemm_ranges(d, r, u);
      foreach (r[i]) begin
        if (!u[i]) continue;
        if (i == 2 || i == 5) outs.push_back(r[i]);
        else ins.push_back(r[i]);
      end
    end else if (d.op == 4) begin
      int ocp;
      int m;
      int k;
      int bs;
      int bso;
      bit e2m1;
      ocp  = ceil32(d.oc);
      m    = conv_oh(d) * conv_ow(d);
      k    = d.kh * d.kw * d.chp;
      bs   = (d.mode == 2) ? 16 : 32;
      bso  = (d.out_fmt == 5) ? 16 : 32;
      e2m1 = d.a_fmt == 3;
      ins.push_back(span(d.a_addr, d.a_addr + (d.ih - 1) * d.a_pitch * 16 + (d.iw - 1) * d.ipp * 16
                         + nibbles_to_bytes(d.groups * d.chp, e2m1) - 1));
      ins.push_back(span(d.b_addr, d.b_addr + ((d.groups - 1) * ocp + d.oc - 1) * d.b_pitch * 16
                         + nibbles_to_bytes(k, e2m1) - 1));
      outs.push_back(span(d.out_addr, d.out_addr + (m - 1) * d.out_pitch * 16
                          + d.groups * ocp * half_bytes_of_out(d.out_fmt) / 2 - 1));
      if (d.mode != 0) begin
        ins.push_back(span(d.as_addr, d.as_addr + (d.groups * d.chp / bs - 1) * d.as_pitch * 16
                           + d.ih * d.iw - 1));
        ins.push_back(span(d.bs_addr, d.bs_addr + (k / bs - 1) * d.bs_pitch * 16
                           + d.groups * ocp - 1));
      end
      if (d.out_fmt >= 2) begin
        outs.push_back(span(d.os_addr, d.os_addr + (d.groups * ocp / bso - 1) * d.os_pitch * 16
                            + ceil32(m) - 1));
      end
      if (d.bias_en) ins.push_back(span(d.bias_addr, d.bias_addr + d.groups * ocp * 4 - 1));
      if (d.col_en) ins.push_back(span(d.w14, d.w14 + d.groups * ocp * 4 - 1));
    end else if (d.op == 5) begin
      range_t scratch;
      int     bso;
      bso = (d.out_fmt == 5) ? 16 : 32;
      scratch = span(d.scratch, d.scratch + 2048 + 128 * d.hd - 1);
      ins.push_back(span(d.a_addr, d.a_addr + (d.lq - 1) * d.a_pitch * 16
                         + nibbles_to_bytes(d.hd, d.a_fmt == 3) - 1));
      ins.push_back(span(d.b_addr, d.b_addr + (d.lk - 1) * d.b_pitch * 16
                         + nibbles_to_bytes(d.hd, d.b_fmt == 3) - 1));
      ins.push_back(span(d.v_addr, d.v_addr + (d.lk - 1) * d.v_pitch * 16 + d.hd - 1));
      ins.push_back(span(d.as_addr, d.as_addr + (d.hd / 32 - 1) * d.as_pitch * 16
                         + ceil32(d.lq) - 1));
      ins.push_back(span(d.bs_addr, d.bs_addr + (d.hd / 32 - 1) * d.bs_pitch * 16
                         + ceil32(d.lk) - 1));
      ins.push_back(span(d.vs_addr, d.vs_addr + (ceil_div(d.lk, 32) - 1) * d.vs_pitch * 16
                         + d.hd - 1));
      ins.push_back(scratch);
      outs.push_back(span(d.out_addr, d.out_addr + (d.lq - 1) * d.out_pitch * 16
                          + d.hd * half_bytes_of_out(d.out_fmt) / 2 - 1));
      if (d.out_fmt >= 2) begin
        outs.push_back(span(d.os_addr, d.os_addr + (d.hd / bso - 1) * d.os_pitch * 16
                            + ceil32(d.lq) - 1));
      end
      outs.push_back(scratch);
    end else if (d.op == 6) begin
      bit dw;
      int lanes;
      int runs;
      int rows_out;
      int in_half;
      dw       = d.subop == 4;
      lanes    = dw ? d.oc : d.iw;
      runs     = ceil_div(lanes, 32);
      rows_out = dw ? conv_oh(d) * conv_ow(d) : d.ih;
      in_half  = half_bytes_of_out(d.a_fmt);
      if (dw) begin
        ins.push_back(span(d.a_addr, d.a_addr + (d.ih - 1) * d.a_pitch * 16 + (d.iw - 1) * d.ipp * 16
                           + runs * 32 * in_half / 2 - 1));
        ins.push_back(span(d.b_addr, d.b_addr + d.kh * d.kw * runs * 128 - 1));
      end else begin
        ins.push_back(span(d.a_addr, d.a_addr + (d.ih - 1) * d.a_pitch * 16
                           + runs * 32 * in_half / 2 - 1));
      end
      if (d.a_fmt != 0) begin
        ins.push_back(span(d.as_addr, d.as_addr + (runs - 1) * d.as_pitch * 16
                           + (dw ? d.ih * d.iw : ceil32(d.ih)) - 1));
      end
      if (((d.subop == 1 || dw) && d.col_en) || d.subop == 3) begin
        ins.push_back(span(d.pa_addr, d.pa_addr + runs * 128 - 1));
      end
      if (((d.subop == 1 || dw) && d.bias_en) || d.subop == 3) begin
        ins.push_back(span(d.pb_addr, d.pb_addr + runs * 128 - 1));
      end
      outs.push_back(span(d.out_addr, d.out_addr + (rows_out - 1) * d.out_pitch * 16
                          + runs * 32 * half_bytes_of_out(d.out_fmt) / 2 - 1));
      if (d.out_fmt >= 2) begin
        outs.push_back(span(d.os_addr, d.os_addr + (runs * ((d.out_fmt == 5) ? 2 : 1) - 1)
                            * d.os_pitch * 16 + ceil32(rows_out) - 1));
      end
    end
  endfunction

  function automatic bit job_fits(input desc_t d, input int part_lo, input int part_hi);
    range_t ins[$];
    range_t outs[$];
    job_ranges(d, ins, outs);
    foreach (ins[i]) if (ins[i].lo < part_lo || ins[i].hi >= part_hi) return 0;
    foreach (outs[i]) if (outs[i].lo < part_lo || outs[i].hi >= part_hi) return 0;
    return 1;
  endfunction

  function automatic bit job_reads_output(input desc_t later, input desc_t earlier);
    range_t li[$];
    range_t lo[$];
    range_t ei[$];
    range_t eo[$];
    job_ranges(later, li, lo);
    job_ranges(earlier, ei, eo);
    foreach (li[i]) foreach (eo[j]) if (overlaps(li[i], eo[j])) return 1;
    return 0;
  endfunction

  function automatic scn_tile_cmd_t tile_head(input int ctx, input int epoch, input bit high_prio,
                                              input int job_id, input int save_base);
    scn_tile_cmd_t t;
    t               = '0;
    t.ctx           = 3'(ctx);
    t.epoch         = 4'(epoch);
    t.high_prio     = high_prio;
    t.save_addr     = 20'(save_base);
    t.blk.ctx       = 3'(ctx);
    t.blk.epoch     = 4'(epoch);
    t.blk.high_prio = high_prio;
    t.blk.job_id    = 12'(job_id);
    return t;
  endfunction

  function automatic int min32(input int value);
    return (value < 32) ? value : 32;
  endfunction

  task automatic expected_conv_tiles(input desc_t d, input int ctx, input int epoch,
                                     input bit high_prio, input int job_id, input int save_base,
                                     ref scn_tile_cmd_t tiles[$]);
    int ocp;
    int oh;
    int ow;
    int m;
    int k;
    int k_tile;
    int bs;
    int bso;
    bit e2m1;
    int out_half;
    ocp      = ceil32(d.oc);
    oh       = conv_oh(d);
    ow       = conv_ow(d);
    m        = oh * ow;
    k        = d.kh * d.kw * d.chp;
    e2m1     = d.a_fmt == 3;
    k_tile   = e2m1 ? 512 : 256;
    bs       = (d.mode == 2) ? 16 : 32;
    bso      = (d.out_fmt == 5) ? 16 : 32;
    out_half = half_bytes_of_out(d.out_fmt);
    tiles.delete();
    for (int g = 0; g < d.groups; g++) begin
      for (int mi = 0; mi < ceil_div(m, 32); mi++) begin
        for (int ni = 0; ni < ceil_div(d.oc, 32); ni++) begin
          for (int ki = 0; ki < ceil_div(k, k_tile); ki++) begin
            scn_tile_cmd_t t;
            int m0;
            int n0;
            int k0;
            int col;
            int pos;
            m0 = mi * 32;
            n0 = ni * 32;
            k0 = ki * k_tile;
            col = g * ocp + n0;
            pos = k0 / d.chp;
            t = tile_head(ctx, epoch, high_prio, job_id, save_base);
            t.a_fmt = scn_elem_fmt_e'(d.a_fmt);
            t.b_fmt = scn_elem_fmt_e'(d.b_fmt);
            t.scale_mode = scn_scale_mode_e'(d.mode);
            t.a_addr = 20'(d.a_addr + nibbles_to_bytes(g * d.chp, e2m1));
            t.a_pitch16 = 16'(d.ipp);
            t.b_addr = 20'(d.b_addr + col * d.b_pitch * 16 + nibbles_to_bytes(k0, e2m1));
            t.b_pitch16 = 16'(d.b_pitch);
            t.k_len = 10'((k - k0 < k_tile) ? k - k0 : k_tile);
            t.a_scale_addr = 20'(d.as_addr + (g * d.chp / bs) * d.as_pitch * 16);
            t.a_scale_pitch16 = 16'(d.as_pitch);
            t.b_scale_addr = 20'(d.bs_addr + (k0 / bs) * d.bs_pitch * 16 + col);
            t.b_scale_pitch16 = 16'(d.bs_pitch);
            t.tensor_scale_a = (d.mode == 2) ? 32'(d.w14) : '0;
            t.tensor_scale_b = (d.mode == 2) ? 32'(d.w15) : '0;
            t.first_k = ki == 0;
            t.last_k = ki == ceil_div(k, k_tile) - 1;
            t.conv = 1'b1;
            t.geom.ih = 16'(d.ih);
            t.geom.iw = 16'(d.iw);
            t.geom.ow = 16'(ow);
            t.geom.kh = 8'(d.kh);
            t.geom.kw = 8'(d.kw);
            t.geom.stride_h = 4'(d.sh);
            t.geom.stride_w = 4'(d.sw);
            t.geom.dilation_h = 4'(d.dh);
            t.geom.dilation_w = 4'(d.dw);
            t.geom.pad_top = 8'(d.pt);
            t.geom.pad_left = 8'(d.pl);
            t.geom.row_pitch16 = 16'(d.a_pitch);
            t.geom.pixel_pitch16 = 16'(d.ipp);
            t.geom.oy_first = 16'(m0 / ow);
            t.geom.ox_first = 16'(m0 % ow);
            t.ch_pitch = 16'(d.chp);
            t.ky_first = 8'(pos / d.kw);
            t.kx_first = 8'(pos % d.kw);
            t.c_first = 16'(k0 % d.chp);
            t.blk.int_acc = d.a_fmt == 0;
            t.blk.last_block = g == d.groups - 1 && mi == ceil_div(m, 32) - 1
                             && ni == ceil_div(d.oc, 32) - 1;
            t.blk.out_fmt = scn_out_fmt_e'(d.out_fmt);
            t.blk.bias_en = d.bias_en;
            t.blk.col_scale_en = d.col_en;
            t.blk.relu = d.relu;
            t.blk.gelu = d.gelu;
            t.blk.m_valid = 6'(min32(m - m0));
            t.blk.n_valid = 6'(min32(d.oc - n0));
            t.blk.out_addr = 20'(d.out_addr + m0 * d.out_pitch * 16 + col * out_half / 2);
            t.blk.out_pitch16 = 16'(d.out_pitch);
            t.blk.out_scale_pitch16 = 16'(d.os_pitch);
            t.blk.out_scale_addr = 20'(d.os_addr + (col / bso) * d.os_pitch * 16 + m0);
            t.blk.bias_addr = 20'(d.bias_addr + col * 4);
            t.blk.col_scale_addr = 20'(d.w14 + col * 4);
            tiles.push_back(t);
          end
        end
      end
    end
  endtask

  task automatic expected_attn_tiles(input desc_t d, input int ctx, input int epoch,
                                     input bit high_prio, input int job_id, input int save_base,
                                     ref scn_tile_cmd_t tiles[$]);
    int k_tile;
    int q_tiles;
    int key_tiles;
    int k_ranges;
    k_tile    = (d.a_fmt == 3) ? 512 : 256;
    q_tiles   = ceil_div(d.lq, 32);
    key_tiles = ceil_div(d.lk, 32);
    k_ranges  = ceil_div(d.hd, k_tile);
    tiles.delete();
    for (int i = 0; i < q_tiles; i++) begin
      for (int t = 0; t < key_tiles; t++) begin
        int keys;
        keys = min32(d.lk - 32 * t);
        for (int ki = 0; ki < k_ranges; ki++) begin
          scn_tile_cmd_t x;
          int k0;
          k0 = ki * k_tile;
          x = tile_head(ctx, epoch, high_prio, job_id, save_base);
          x.a_fmt = scn_elem_fmt_e'(d.a_fmt);
          x.b_fmt = scn_elem_fmt_e'(d.b_fmt);
          x.scale_mode = SCALE_E8M0_32;
          x.a_addr = 20'(d.a_addr + 32 * i * d.a_pitch * 16 + nibbles_to_bytes(k0, d.a_fmt == 3));
          x.a_pitch16 = 16'(d.a_pitch);
          x.b_addr = 20'(d.b_addr + 32 * t * d.b_pitch * 16 + nibbles_to_bytes(k0, d.b_fmt == 3));
          x.b_pitch16 = 16'(d.b_pitch);
          x.k_len = 10'((d.hd - k0 < k_tile) ? d.hd - k0 : k_tile);
          x.a_scale_addr = 20'(d.as_addr + (k0 / 32) * d.as_pitch * 16 + 32 * i);
          x.a_scale_pitch16 = 16'(d.as_pitch);
          x.b_scale_addr = 20'(d.bs_addr + (k0 / 32) * d.bs_pitch * 16 + 32 * t);
          x.b_scale_pitch16 = 16'(d.bs_pitch);
          x.first_k = ki == 0;
          x.last_k = ki == k_ranges - 1;
          x.blk.out_fmt = OUT_MXFP8_E4;
          x.blk.out_addr = 20'(d.scratch);
          x.blk.out_pitch16 = 16'd2;
          x.blk.out_scale_addr = 20'(d.scratch + 1024);
          x.blk.m_valid = 6'(min32(d.lq - 32 * i));
          x.blk.n_valid = 6'(keys);
          x.blk.attn.op = EPI_ATTN_S;
          x.blk.attn.first_key = t == 0;
          x.blk.attn.keys_valid = 6'(keys);
          x.blk.attn.softmax_scale = 32'(d.softmax);
          x.blk.attn.scratch_addr = 20'(d.scratch);
          x.blk.attn.o_addr = 20'(d.scratch + 2048);
          x.blk.attn.o_pitch16 = 16'(d.hd / 4);
          tiles.push_back(x);
        end
        for (int j = 0; j < d.hd / 32; j++) begin
          scn_tile_cmd_t x;
          bit last_key;
          last_key = t == key_tiles - 1;
          x = tile_head(ctx, epoch, high_prio, job_id, save_base);
          x.a_fmt = ELEM_E4M3;
          x.b_fmt = scn_elem_fmt_e'(d.v_fmt);
          x.scale_mode = SCALE_E8M0_32;
          x.b_kn = 1'b1;
          x.a_addr = 20'(d.scratch);
          x.a_pitch16 = 16'd2;
          x.b_addr = 20'(d.v_addr + 32 * t * d.v_pitch * 16 + 32 * j);
          x.b_pitch16 = 16'(d.v_pitch);
          x.k_len = 10'(keys);
          x.a_scale_addr = 20'(d.scratch + 1024);
          x.a_scale_pitch16 = 16'd2;
          x.b_scale_addr = 20'(d.vs_addr + t * d.vs_pitch * 16 + 32 * j);
          x.b_scale_pitch16 = 16'(d.vs_pitch);
          x.first_k = 1'b1;
          x.last_k = 1'b1;
          x.blk.m_valid = 6'(min32(d.lq - 32 * i));
          x.blk.n_valid = 6'd32;
          x.blk.last_block = last_key && i == q_tiles - 1 && j == d.hd / 32 - 1;
          x.blk.attn.op = last_key ? EPI_ATTN_LAST : EPI_ATTN_PV;
          x.blk.attn.first_key = t == 0;
          x.blk.attn.keys_valid = 6'(keys);
          x.blk.attn.softmax_scale = 32'(d.softmax);
          x.blk.attn.scratch_addr = 20'(d.scratch);
          x.blk.attn.o_addr = 20'(d.scratch + 2048 + 128 * j);
          x.blk.attn.o_pitch16 = 16'(d.hd / 4);
          if (last_key) begin
            x.blk.out_fmt = scn_out_fmt_e'(d.out_fmt);
            x.blk.out_addr = 20'(d.out_addr + 32 * i * d.out_pitch * 16
                                 + 32 * j * half_bytes_of_out(d.out_fmt) / 2);
            x.blk.out_pitch16 = 16'(d.out_pitch);
            x.blk.out_scale_pitch16 = 16'(d.os_pitch);
            x.blk.out_scale_addr = 20'(d.os_addr + ((d.out_fmt == 5) ? 2 * j : j) * d.os_pitch * 16
                                       + 32 * i);
          end else begin
            x.blk.out_fmt = OUT_FP32;
            x.blk.out_addr = 20'(d.scratch + 2048 + 128 * j);
            x.blk.out_pitch16 = 16'(d.hd / 4);
          end
          tiles.push_back(x);
        end
      end
    end
  endtask

  task automatic expected_vec_jobs(input desc_t d, input int ctx, input int epoch,
                                   input bit high_prio, input int job_id,
                                   ref scn_vec_cmd_t jobs[$]);
    bit dw;
    int lanes;
    int rows_out;
    int ow;
    dw       = d.subop == 4;
    lanes    = dw ? d.oc : d.iw;
    ow       = conv_ow(d);
    rows_out = dw ? conv_oh(d) * ow : d.ih;
    jobs.delete();
    for (int mi = 0; mi < ceil_div(rows_out, 32); mi++) begin
      for (int ni = 0; ni < ceil_div(lanes, 32); ni++) begin
        scn_vec_cmd_t v;
        scn_tile_cmd_t h;
        int m0;
        int n0;
        m0 = 32 * mi;
        n0 = 32 * ni;
        h = tile_head(ctx, epoch, high_prio, job_id, 0);
        v = '0;
        v.op = scn_vec_op_e'(d.subop);
        v.in_fmt = 4'(d.a_fmt);
        v.in_addr = 20'(d.a_addr + (dw ? 0 : m0 * d.a_pitch * 16) + n0 * half_bytes_of_out(d.a_fmt) / 2);
        v.in_pitch16 = 16'(d.a_pitch);
        v.in_scale_addr = 20'(d.as_addr + ni * d.as_pitch * 16 + (dw ? 0 : m0));
        v.in_scale_pitch16 = 16'(d.as_pitch);
        v.cols_valid = 6'(min32(lanes - n0));
        v.param_a_addr = 20'(d.pa_addr + 4 * n0);
        v.param_b_addr = 20'(d.pb_addr + 4 * n0);
        v.scale_en = d.col_en;
        v.eps = 32'(d.eps);
        if (dw) begin
          v.geom.ih = 16'(d.ih);
          v.geom.iw = 16'(d.iw);
          v.geom.ow = 16'(ow);
          v.geom.kh = 8'(d.kh);
          v.geom.kw = 8'(d.kw);
          v.geom.stride_h = 4'(d.sh);
          v.geom.stride_w = 4'(d.sw);
          v.geom.dilation_h = 4'(d.dh);
          v.geom.dilation_w = 4'(d.dw);
          v.geom.pad_top = 8'(d.pt);
          v.geom.pad_left = 8'(d.pl);
          v.geom.row_pitch16 = 16'(d.a_pitch);
          v.geom.pixel_pitch16 = 16'(d.ipp);
          v.geom.oy_first = 16'(m0 / ow);
          v.geom.ox_first = 16'(m0 % ow);
          v.w_addr = 20'(d.b_addr + 4 * n0);
          v.channel_pitch = 16'(ceil32(lanes));
        end
        v.blk = h.blk;
        v.blk.last_block = mi == ceil_div(rows_out, 32) - 1 && ni == ceil_div(lanes, 32) - 1;
        v.blk.out_fmt = scn_out_fmt_e'(d.out_fmt);
        v.blk.bias_en = d.bias_en;
        v.blk.col_scale_en = d.col_en;
        v.blk.relu = d.relu;
        v.blk.gelu = d.gelu;
        v.blk.m_valid = 6'(min32(rows_out - m0));
        v.blk.n_valid = 6'(min32(lanes - n0));
        v.blk.out_addr = 20'(d.out_addr + m0 * d.out_pitch * 16
                             + n0 * half_bytes_of_out(d.out_fmt) / 2);
        v.blk.out_pitch16 = 16'(d.out_pitch);
        v.blk.out_scale_pitch16 = 16'(d.os_pitch);
        v.blk.out_scale_addr = 20'(d.os_addr + ((d.out_fmt == 5) ? 2 * ni : ni) * d.os_pitch * 16
                                   + m0);
        v.blk.bias_addr = 20'(d.pb_addr + 4 * n0);
        v.blk.col_scale_addr = 20'(d.pa_addr + 4 * n0);
        jobs.push_back(v);
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // DUT
  // --------------------------------------------------------------------------

  logic                                        clk;
  logic                                        rst_n;
  scn_ctx_cfg_t   [  NumCtx-1:0]               host_all_ctx_cfg;
  scn_glb_cfg_t                                host_all_glb_cfg;
  logic                                        host_cmd_doorbell_valid;
  logic           [    CtxW-1:0]               host_cmd_doorbell_ctx;
  logic           [RingPtrW-1:0]               host_cmd_doorbell_tail;
  logic           [  NumCtx-1:0]               host_cmd_ring_reset;
  logic           [  NumCtx-1:0][RingPtrW-1:0] cmd_host_tail;
  logic           [  NumCtx-1:0][RingPtrW-1:0] cmd_host_head;
  logic           [  NumCtx-1:0][RingPtrW-1:0] cmd_host_retire;
  logic           [  NumCtx-1:0]               cmd_host_done_irq;
  logic           [  NumCtx-1:0][RingIdxW-1:0] cmd_sched_retire_idx;
  logic                                        cmd_dma_fetch_valid;
  logic                                        cmd_dma_fetch_ready;
  scn_fetch_req_t                              cmd_dma_fetch;
  logic                                        dma_cmd_fetch_valid;
  scn_fetch_rsp_t                              dma_cmd_fetch;
  logic                                        cmd_dma_job_valid;
  logic                                        cmd_dma_job_ready;
  scn_dma_cmd_t                                cmd_dma_job;
  logic           [  NumCtx-1:0]               dma_cmd_slot_free;
  logic                                        dma_cmd_done_valid;
  scn_dma_done_t                               dma_cmd_done;
  logic           [  NumCtx-1:0]               cmd_sched_tile_ready;
  logic                                        sched_cmd_grant_valid;
  logic           [    CtxW-1:0]               sched_cmd_grant_ctx;
  logic           [  NumCtx-1:0]               cmd_sched_wd_count;
  logic           [  NumCtx-1:0]               cmd_sched_progress;
  logic                                        cmd_stg_tile_valid;
  logic                                        cmd_stg_tile_ready;
  scn_tile_cmd_t                               cmd_stg_tile;
  logic                                        cmd_sched_tile_valid;
  logic           [    CtxW-1:0]               cmd_sched_tile_ctx;
  logic           [ TileCyclesW-1:0]           cmd_sched_tile_cycles;
  logic                                        stg_all_commit_valid;
  logic           [    CtxW-1:0]               stg_all_commit_ctx;
  logic                                        stg_all_cancel_valid;
  logic           [    CtxW-1:0]               stg_all_cancel_ctx;
  logic                                        quant_cmd_blk_done_valid;
  scn_blk_info_t                               quant_cmd_blk_done;
  logic                                        cmd_vec_job_valid;
  logic                                        cmd_vec_job_ready;
  scn_vec_cmd_t                                cmd_vec_job;
  logic           [  NumCtx-1:0]               fault_all_stop;
  logic           [  NumCtx-1:0][  EpochW-1:0] fault_all_epoch;
  logic           [  NumCtx-1:0]               fault_all_clear;
  logic                                        cmd_fault_valid;
  scn_fault_t                                  cmd_fault;
  logic           [  NumCtx-1:0]               cmd_fault_busy;

  scn_cmd_proc u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .host_all_ctx_cfg        (host_all_ctx_cfg),
      .host_all_glb_cfg        (host_all_glb_cfg),
      .host_cmd_doorbell_valid (host_cmd_doorbell_valid),
      .host_cmd_doorbell_ctx   (host_cmd_doorbell_ctx),
      .host_cmd_doorbell_tail  (host_cmd_doorbell_tail),
      .host_cmd_ring_reset     (host_cmd_ring_reset),
      .cmd_host_tail           (cmd_host_tail),
      .cmd_host_head           (cmd_host_head),
      .cmd_host_retire         (cmd_host_retire),
      .cmd_host_done_irq       (cmd_host_done_irq),
      .cmd_dma_fetch_valid     (cmd_dma_fetch_valid),
      .cmd_dma_fetch_ready     (cmd_dma_fetch_ready),
      .cmd_dma_fetch           (cmd_dma_fetch),
      .dma_cmd_fetch_valid     (dma_cmd_fetch_valid),
      .dma_cmd_fetch           (dma_cmd_fetch),
      .cmd_dma_job_valid       (cmd_dma_job_valid),
      .cmd_dma_job_ready       (cmd_dma_job_ready),
      .cmd_dma_job             (cmd_dma_job),
      .dma_cmd_slot_free       (dma_cmd_slot_free),
      .dma_cmd_done_valid      (dma_cmd_done_valid),
      .dma_cmd_done            (dma_cmd_done),
      .cmd_sched_tile_ready    (cmd_sched_tile_ready),
      .sched_cmd_grant_valid   (sched_cmd_grant_valid),
      .sched_cmd_grant_ctx     (sched_cmd_grant_ctx),
      .cmd_sched_wd_count      (cmd_sched_wd_count),
      .cmd_sched_progress      (cmd_sched_progress),
      .cmd_sched_retire_idx    (cmd_sched_retire_idx),
      .cmd_sched_tile_valid    (cmd_sched_tile_valid),
      .cmd_sched_tile_ctx      (cmd_sched_tile_ctx),
      .cmd_sched_tile_cycles   (cmd_sched_tile_cycles),
      .cmd_stg_tile_valid      (cmd_stg_tile_valid),
      .cmd_stg_tile_ready      (cmd_stg_tile_ready),
      .cmd_stg_tile            (cmd_stg_tile),
      .stg_all_commit_valid    (stg_all_commit_valid),
      .stg_all_commit_ctx      (stg_all_commit_ctx),
      .stg_all_cancel_valid    (stg_all_cancel_valid),
      .stg_all_cancel_ctx      (stg_all_cancel_ctx),
      .quant_cmd_blk_done_valid(quant_cmd_blk_done_valid),
      .quant_cmd_blk_done      (quant_cmd_blk_done),
      .cmd_vec_job_valid       (cmd_vec_job_valid),
      .cmd_vec_job_ready       (cmd_vec_job_ready),
      .cmd_vec_job             (cmd_vec_job),
      .fault_all_stop          (fault_all_stop),
      .fault_all_epoch         (fault_all_epoch),
      .fault_all_clear         (fault_all_clear),
      .cmd_fault_valid         (cmd_fault_valid),
      .cmd_fault               (cmd_fault),
      .cmd_fault_busy          (cmd_fault_busy)
  );

  // --------------------------------------------------------------------------
  // Clock and watchdog
  // --------------------------------------------------------------------------

  int unsigned cycle;

  task automatic fail(input string reason);
    $display("TEST %s FAIL: %s", TestName, reason);
    $fatal(1);
  endtask

  // --------------------------------------------------------------------------
  // Tile cost to the scheduler
  // --------------------------------------------------------------------------

  // One cycle after the stager takes a tile, its array cycles: K padded to
  // 32-element spans, four E2M1 elements or one other element per cycle
  bit          cost_due;
  int unsigned cost_due_ctx;
  int unsigned cost_due_cycles;
  int unsigned cost_checked;

  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      cost_due = 0;
    end else begin
      if (cmd_sched_tile_valid !== cost_due) begin
        fail($sformatf("tile cost pulse %b where the stager %s a tile one cycle before",
                       cmd_sched_tile_valid, cost_due ? "took" : "took no"));
      end
      if (cost_due && (int'(cmd_sched_tile_ctx) != cost_due_ctx ||
                       int'(cmd_sched_tile_cycles) != cost_due_cycles)) begin
        fail($sformatf("tile cost ctx %0d cycles %0d, expected ctx %0d cycles %0d",
                       cmd_sched_tile_ctx, cmd_sched_tile_cycles, cost_due_ctx, cost_due_cycles));
      end
      if (cost_due) cost_checked++;
      cost_due = cmd_stg_tile_valid && cmd_stg_tile_ready;
      if (cost_due) begin
        cost_due_ctx = int'(cmd_stg_tile.ctx);
        cost_due_cycles = (int'(cmd_stg_tile.k_len) + 31) / 32 *
            ((cmd_stg_tile.a_fmt == ELEM_E2M1) ? 8 : 32);
      end
    end
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle > Watchdog) fail("watchdog expired");
    end
  end

  // --------------------------------------------------------------------------
  // Testbench state
  // --------------------------------------------------------------------------

  typedef struct {
    int seq;
    int due;
  } timed_t;

  typedef struct {
    int ctx;
    int seq;
    int beats;
    int sent;
    int due;
  } fetch_t;

  typedef struct {
    scn_blk_info_t info;
    int            due;
  } blk_t;

  desc_t                 sub               [NumCtx] [        $];
  bit                    completed         [NumCtx] [        $];
  bit                    started           [NumCtx] [        $];
  int                    written_seq       [NumCtx];
  int                    tail_seq          [NumCtx];
  int                    fetch_seq         [NumCtx];
  int                    retire_seq        [NumCtx];
  int                    dma_scan          [NumCtx];
  int                    comp_scan         [NumCtx];
  int                    events            [NumCtx] [NumEvents];
  logic          [511:0] ring_img          [NumCtx] [     4096];
  int                    fault_seq         [NumCtx];
  int                    error_seq         [NumCtx];
  bit                    fault_seen        [NumCtx];
  bit                    overrun_expect    [NumCtx];
  int                    stop_cycle        [NumCtx];
  bit                    stop_request      [NumCtx];
  int                    clear_state       [NumCtx];
  int                    epoch_tb          [NumCtx];
  int                    irq_count         [NumCtx];
  int                    irq_expect        [NumCtx];
  int                    completion_cycle  [NumCtx] [        $];
  int                    first_tile_cycle  [NumCtx] [        $];

  fetch_t                fetch_q           [     $];
  bit                    fetch_out         [NumCtx];
  timed_t                dma_q             [NumCtx] [        $];
  int                    dma_out_jobs      [NumCtx];
  blk_t                  wb_q              [NumCtx] [        $];
  scn_tile_cmd_t         tiles_exp         [NumCtx] [        $];
  scn_vec_cmd_t          vecs_exp          [NumCtx] [        $];
  int                    p_pending         [NumCtx];
  int                    grant_p_pending;
  int                    vec_epoch_seen    [NumCtx];
  int                    gap_max;
  bit                    fast_array;
  int                    array_free;
  int                    prev_tile_cycles;
  int                    bubbles;
  int                    gap_ctx;
  int                    gap_commit;
  bit                    gap_armed;
  int                    tile_job_seq      [NumCtx];
  bit                    slot_full;
  scn_tile_cmd_t         slot_tile;
  int                    slot_due;
  bit                    grant_flight;
  int                    grant_ctx;
  int                    grant_cycle;
  int                    grant_epoch;
  int                    job_present_epoch;

  int                    fetch_present;
  int                    job_present;
  int                    tile_present;

  int                    wb_delay_min;
  int                    wb_delay_max;
  int                    host_enable       [NumCtx];
  int                    gen_kind          [NumCtx];
  int                    gen_budget        [NumCtx];
  int                    pending_signal    [NumCtx] [NumEvents];

  int                    stat_tiles;
  int                    stat_vec;
  int                    stat_dma;
  int                    stat_faults;
  int                    stat_cancels;
  int                    stat_fetch_drops;
  int                    stat_retired;
  int                    stat_clears;

  function automatic int ring_log2_of(input int c);
    return int'(host_all_ctx_cfg[c].ring_log2);
  endfunction

  function automatic int ring_entries(input int c);
    return 1 << ring_log2_of(c);
  endfunction

  function automatic int seq_ptr(input int c, input int seq);
    return seq % (2 * ring_entries(c));
  endfunction

  function automatic int seq_idx(input int c, input int seq);
    return seq % ring_entries(c);
  endfunction

  function automatic int part_base(input int c);
    return c * PartBytes;
  endfunction

  task automatic ctx_model_reset(input int c);
    sub[c].delete();
    completed[c].delete();
    started[c].delete();
    completion_cycle[c].delete();
    first_tile_cycle[c].delete();
    written_seq[c]    = 0;
    tail_seq[c]       = 0;
    fetch_seq[c]      = 0;
    retire_seq[c]     = 0;
    dma_scan[c]       = 0;
    comp_scan[c]      = 0;
    fault_seq[c]      = -1;
    error_seq[c]      = -1;
    fault_seen[c]     = 0;
    overrun_expect[c] = 0;
    tiles_exp[c].delete();
    vecs_exp[c].delete();
    p_pending[c] = 0;
    tile_job_seq[c] = -1;
    foreach (events[c][e]) events[c][e] = 0;
    foreach (pending_signal[c][e]) pending_signal[c][e] = 0;
  endtask

  task automatic push_desc(input int c, input desc_t d);
    sub[c].push_back(d);
    completed[c].push_back(0);
    started[c].push_back(0);
    completion_cycle[c].push_back(0);
    first_tile_cycle[c].push_back(0);
    if (d.expect_code != 0 && fault_seq[c] < 0) fault_seq[c] = sub[c].size() - 1;
  endtask

  // --------------------------------------------------------------------------
  // Descriptor generators
  // --------------------------------------------------------------------------

  // Tensors sit in four 32 KiB slots of the partition, so compute jobs of one
  // context overlap often
  function automatic desc_t random_gemm(input int c);
    desc_t d;
    int    kind;
    int    base;
    d    = desc_blank(3);
    base = part_base(c);
    for (int attempt = 0; attempt < 50; attempt++) begin
      kind = $urandom_range(0, 3);
      case (kind)
        0: begin
          d.a_fmt = 0;
          d.b_fmt = 0;
          d.mode  = 0;
        end
        1: begin
          d.a_fmt = $urandom_range(1, 2);
          d.b_fmt = $urandom_range(1, 2);
          d.mode  = 1;
        end
        2: begin
          d.a_fmt = 3;
          d.b_fmt = 3;
          d.mode  = 1;
        end
        default: begin
          d.a_fmt = 3;
          d.b_fmt = 3;
          d.mode  = 2;
        end
      endcase
      d.out_fmt = $urandom_range(0, 5);
      d.b_kn = $urandom_range(0, 1);
      d.bias_en = $urandom_range(0, 1);
      d.col_en = (d.mode == 0) && $urandom_range(0, 1);
      d.relu = $urandom_range(0, 1);
      d.m = $urandom_range(1, 70);
      d.n = $urandom_range(1, 70);
      d.k = $urandom_range(1, (d.a_fmt == 3) ? 1100 : 600);
      d.a_pitch = ceil_div(nibbles_to_bytes(d.k, d.a_fmt == 3), 16) + $urandom_range(0, 1);
      d.b_pitch = d.b_kn ? ceil_div(nibbles_to_bytes(d.n, d.b_fmt == 3), 16) + $urandom_range(
          0, 1) : ceil_div(nibbles_to_bytes(d.k, d.b_fmt == 3), 16) + $urandom_range(0, 1);
      d.out_pitch = ceil_div(
          (d.out_fmt == 0) ? ceil_div(
              d.n, 32
          ) * 128 : (d.out_fmt >= 4) ? ceil_div(
              d.n, 32
          ) * 16 : ceil_div(
              d.n, 32
          ) * 32,
          16
      ) + $urandom_range(
          0, 1
      );
      d.as_pitch = 2 * ceil_div(d.m, 32) + $urandom_range(0, 1);
      d.bs_pitch = 2 * ceil_div(d.n, 32) + $urandom_range(0, 1);
      d.a_addr = base + $urandom_range(0, 3) * 32768 + 16 * $urandom_range(0, 16);
      d.b_addr = base + $urandom_range(0, 3) * 32768 + 16 * $urandom_range(0, 16);
      d.out_addr = base + $urandom_range(0, 3) * 32768 + 16 * $urandom_range(0, 16);
      d.as_addr = base + $urandom_range(0, 3) * 32768 + 24576 + 16 * $urandom_range(0, 8);
      d.bs_addr = base + $urandom_range(0, 3) * 32768 + 26624 + 16 * $urandom_range(0, 8);
      d.os_addr = base + $urandom_range(0, 3) * 32768 + 28672 + 16 * $urandom_range(0, 8);
      d.bias_addr = base + $urandom_range(0, 3) * 32768 + 30720 + 16 * $urandom_range(0, 8);
      d.w14 = (d.mode == 2) ? $urandom : base + $urandom_range(0, 3) * 32768 + 31744;
      d.w15 = (d.mode == 2) ? $urandom : 0;
      if (gemm_fits(d, base, base + PartBytes)) return d;
    end
    d.m = 1;
    d.n = 1;
    d.k = 1;
    d.a_pitch = 1;
    d.b_pitch = 1;
    d.a_addr = base;
    d.b_addr = base;
    d.out_addr = base + 4096;
    return d;
  endfunction


  // Places every tensor of a job at random in the four 32 KiB slots of the
  // partition until the job fits
  function automatic int slot_addr(input int c, input int align_words);
    return part_base(c) + $urandom_range(0, 3) * 32768 + 16 * align_words * $urandom_range(0, 64);
  endfunction

  function automatic void pick_formats(ref desc_t d);
    case ($urandom_range(0, 3))
      0: begin
        d.a_fmt = 0;
        d.b_fmt = 0;
        d.mode  = 0;
      end
      1: begin
        d.a_fmt = $urandom_range(1, 2);
        d.b_fmt = $urandom_range(1, 2);
        d.mode  = 1;
      end
      2: begin
        d.a_fmt = 3;
        d.b_fmt = 3;
        d.mode  = 1;
      end
      default: begin
        d.a_fmt = 3;
        d.b_fmt = 3;
        d.mode  = 2;
      end
    endcase
  endfunction

  function automatic void pick_window(ref desc_t d, input int max_in);
    d.kh = $urandom_range(1, 3);
    d.kw = $urandom_range(1, 3);
    d.sh = $urandom_range(1, 3);
    d.sw = $urandom_range(1, 2);
    d.dh = $urandom_range(1, 2);
    d.dw = $urandom_range(1, 2);
    d.pt = $urandom_range(0, d.dh * (d.kh - 1));
    d.pb = $urandom_range(0, d.dh * (d.kh - 1));
    d.pl = $urandom_range(0, d.dw * (d.kw - 1));
    d.pr = $urandom_range(0, d.dw * (d.kw - 1));
    d.ih = $urandom_range(d.dh * (d.kh - 1) + 1, max_in);
    d.iw = $urandom_range(d.dw * (d.kw - 1) + 1, max_in);
  endfunction

  function automatic desc_t random_conv(input int c);
    desc_t d;
    int    base;
    int    ocp;
    int    m;
    int    k;
    base = part_base(c);
    for (int attempt = 0; attempt < 50; attempt++) begin
      d = desc_blank(4);
      pick_formats(d);
      pick_window(d, 12);
      d.groups = $urandom_range(1, 3);
      d.chp = 32 * $urandom_range(1, 3);
      d.oc = $urandom_range(1, 40);
      d.out_fmt = $urandom_range(0, 5);
      d.bias_en = $urandom_range(0, 1);
      d.col_en = d.mode == 0 && $urandom_range(0, 1);
      if ($urandom_range(0, 1)) d.relu = 1;
      else d.gelu = $urandom_range(0, 1);
      ocp = ceil32(d.oc);
      m = conv_oh(d) * conv_ow(d);
      k = d.kh * d.kw * d.chp;
      d.ipp = ceil_div(nibbles_to_bytes(d.groups * d.chp, d.a_fmt == 3), 16) + $urandom_range(0, 1);
      d.a_pitch = d.iw * d.ipp + $urandom_range(0, 2);
      d.b_pitch = ceil_div(nibbles_to_bytes(k, d.a_fmt == 3), 16) + $urandom_range(0, 1);
      d.out_pitch = ceil_div(d.groups * ocp * half_bytes_of_out(d.out_fmt) / 2, 16)
                  + $urandom_range(0, 1);
      d.as_pitch = ceil_div(d.ih * d.iw, 16) + $urandom_range(0, 1);
      d.bs_pitch = ceil_div(d.groups * ocp, 16) + $urandom_range(0, 1);
      d.os_pitch = 2 * ceil_div(m, 32) + $urandom_range(0, 1);
      d.a_addr = slot_addr(c, 1);
      d.b_addr = slot_addr(c, 1);
      d.out_addr = slot_addr(c, 1);
      d.as_addr = slot_addr(c, 1);
      d.bs_addr = slot_addr(c, 1);
      d.os_addr = slot_addr(c, 1);
      d.bias_addr = slot_addr(c, 1);
      d.w14 = (d.mode == 2) ? 32'h3F80_0000 : slot_addr(c, 1);
      d.w15 = (d.mode == 2) ? 32'h4000_0000 : 0;
      if (job_fits(d, base, base + PartBytes)) return d;
    end
    d = desc_blank(4);
    d.ih = 1;
    d.iw = 1;
    d.oc = 1;
    d.groups = 1;
    d.kh = 1;
    d.kw = 1;
    d.sh = 1;
    d.sw = 1;
    d.dh = 1;
    d.dw = 1;
    d.chp = 32;
    d.ipp = 2;
    d.a_pitch = 2;
    d.b_pitch = 2;
    d.out_pitch = 8;
    d.a_addr = base;
    d.b_addr = base + 4096;
    d.out_addr = base + 8192;
    return d;
  endfunction

  function automatic desc_t random_attn(input int c);
    desc_t d;
    int    base;
    base = part_base(c);
    for (int attempt = 0; attempt < 50; attempt++) begin
      d = desc_blank(5);
      if ($urandom_range(0, 1)) begin
        d.a_fmt = $urandom_range(1, 2);
        d.b_fmt = $urandom_range(1, 2);
      end else begin
        d.a_fmt = 3;
        d.b_fmt = 3;
      end
      d.mode = 1;
      d.v_fmt = $urandom_range(1, 2);
      d.out_fmt = $urandom_range(0, 5);
      d.lq = $urandom_range(1, 70);
      d.lk = $urandom_range(1, 70);
      d.hd = 32 * $urandom_range(1, 10);
      d.softmax = $urandom;
      d.a_pitch = ceil_div(nibbles_to_bytes(d.hd, d.a_fmt == 3), 16) + $urandom_range(0, 1);
      d.b_pitch = ceil_div(nibbles_to_bytes(d.hd, d.b_fmt == 3), 16) + $urandom_range(0, 1);
      d.v_pitch = d.hd / 16 + $urandom_range(0, 1);
      d.out_pitch = d.hd * half_bytes_of_out(d.out_fmt) / 32 + $urandom_range(0, 1);
      d.as_pitch = 2 * ceil_div(d.lq, 32) + $urandom_range(0, 1);
      d.bs_pitch = 2 * ceil_div(d.lk, 32) + $urandom_range(0, 1);
      d.vs_pitch = d.hd / 16 + $urandom_range(0, 1);
      d.os_pitch = 2 * ceil_div(d.lq, 32) + $urandom_range(0, 1);
      d.a_addr = slot_addr(c, 1);
      d.b_addr = slot_addr(c, 1);
      d.v_addr = slot_addr(c, 1);
      d.out_addr = slot_addr(c, 1);
      d.as_addr = slot_addr(c, 1);
      d.bs_addr = slot_addr(c, 1);
      d.vs_addr = slot_addr(c, 1);
      d.os_addr = slot_addr(c, 1);
      d.scratch = slot_addr(c, 1);
      if (job_fits(d, base, base + PartBytes)) return d;
    end
    return random_vec(c);
  endfunction

  function automatic desc_t random_vec(input int c);
    desc_t d;
    int    base;
    int    lanes;
    int    rows_out;
    base = part_base(c);
    for (int attempt = 0; attempt < 50; attempt++) begin
      d = desc_blank(6);
      d.subop = $urandom_range(1, 4);
      case ($urandom_range(0, 3))
        0: d.a_fmt = 0;
        1: d.a_fmt = 2;
        2: d.a_fmt = 3;
        default: d.a_fmt = 4;
      endcase
      d.out_fmt = $urandom_range(0, 5);
      d.bias_en = $urandom_range(0, 1);
      d.col_en = $urandom_range(0, 1);
      if ($urandom_range(0, 1)) d.relu = 1;
      else d.gelu = $urandom_range(0, 1);
      d.eps = $urandom;
      if (d.subop == 4) begin
        pick_window(d, 10);
        d.oc = $urandom_range(1, 70);
        lanes = d.oc;
        rows_out = conv_oh(d) * conv_ow(d);
        d.ipp = ceil_div(ceil32(lanes) * half_bytes_of_out(d.a_fmt) / 2, 16) + $urandom_range(0, 1);
        d.a_pitch = d.iw * d.ipp + $urandom_range(0, 1);
        d.as_pitch = ceil_div(d.ih * d.iw, 16) + $urandom_range(0, 1);
      end else begin
        d.ih = $urandom_range(1, 70);
        d.iw = $urandom_range(1, (d.subop == 1) ? 70 : 32);
        lanes = d.iw;
        rows_out = d.ih;
        d.a_pitch = ceil_div(ceil32(lanes) * half_bytes_of_out(d.a_fmt) / 2, 16)
                  + $urandom_range(0, 1);
        d.as_pitch = 2 * ceil_div(d.ih, 32) + $urandom_range(0, 1);
      end
      d.out_pitch = ceil_div(ceil32(lanes) * half_bytes_of_out(d.out_fmt) / 2, 16)
                  + $urandom_range(0, 1);
      d.os_pitch = 2 * ceil_div(rows_out, 32) + $urandom_range(0, 1);
      d.a_addr = slot_addr(c, 1);
      d.b_addr = slot_addr(c, 1);
      d.out_addr = slot_addr(c, 1);
      d.as_addr = slot_addr(c, 1);
      d.os_addr = slot_addr(c, 1);
      d.pa_addr = slot_addr(c, 1);
      d.pb_addr = slot_addr(c, 1);
      if (job_fits(d, base, base + PartBytes)) return d;
    end
    d = desc_blank(6);
    d.subop = 1;
    d.ih = 1;
    d.iw = 1;
    d.a_pitch = 8;
    d.out_pitch = 8;
    d.a_addr = base;
    d.out_addr = base + 4096;
    return d;
  endfunction

  function automatic desc_t random_dma(input int c);
    desc_t d;
    d                   = desc_blank($urandom_range(1, 2));
    d.mem_addr          = 48'h1_0000_0000 + longint'($urandom_range(0, 1 << 20));
    d.row_bytes         = $urandom_range(1, 600);
    d.rows              = $urandom_range(1, 8);
    d.planes            = $urandom_range(1, 3);
    d.spad_row_stride   = 16 * $urandom_range(ceil_div(d.row_bytes, 16), 40);
    d.spad_plane_stride = 16 * $urandom_range(0, 1024);
    d.spad_addr         = part_base(c) + 16 * $urandom_range(0, 1000);
    while (d.spad_addr + (d.planes - 1) * d.spad_plane_stride + (d.rows - 1) * d.spad_row_stride
           + ceil_div(
        d.row_bytes, 16
    ) * 16 > part_base(
        c
    ) + PartBytes) begin
      d.spad_plane_stride = d.spad_plane_stride / 2;
      d.spad_plane_stride = d.spad_plane_stride - d.spad_plane_stride % 16;
      d.spad_addr         = part_base(c);
    end
    return d;
  endfunction

  // Waits only name events that an earlier descriptor will signal, so the
  // random stream never deadlocks
  task automatic random_desc(input int c, output desc_t d);
    int pick;
    pick = $urandom_range(0, 12);
    if (pick < 3) begin
      d = random_gemm(c);
    end else if (pick == 10) begin
      d = random_conv(c);
    end else if (pick == 11) begin
      d = random_attn(c);
    end else if (pick == 12) begin
      d = random_vec(c);
    end else if (pick < 9) begin
      d = random_dma(c);
    end else begin
      d = desc_blank(0);
    end
    d.irq   = $urandom_range(0, 3) == 0;
    d.fence = $urandom_range(0, 15) == 0;
    if ($urandom_range(0, 2) == 0) begin
      int e;
      e = $urandom_range(0, 15);
      if (pending_signal[c][e] > 0) begin
        d.wait_en = 1;
        d.wait_ev = e;
        pending_signal[c][e]--;
      end
    end
    if (d.op != 0 && $urandom_range(0, 2) == 0) begin
      int e;
      e = $urandom_range(0, 15);
      if (pending_signal[c][e] < 3) begin
        d.sig_en = 1;
        d.sig_ev = e;
        pending_signal[c][e]++;
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Host
  // --------------------------------------------------------------------------

  task automatic host_write_ready(input int c);
    while (written_seq[c] < sub[c].size() && written_seq[c] - retire_seq[c] < ring_entries(
        c
    )) begin
      ring_img[c][seq_idx(c, written_seq[c])] = encode(sub[c][written_seq[c]]);
      written_seq[c]++;
    end
  endtask

  task automatic host_step();
    int c;
    host_cmd_doorbell_valid = 1'b0;
    for (int i = 0; i < NumCtx; i++) begin
      if (host_enable[i] && gen_budget[i] > 0 && sub[i].size() - retire_seq[i] < 24
          && clear_state[i] == 0 && !fault_all_stop[i]) begin
        desc_t d;
        random_desc(i, d);
        push_desc(i, d);
        gen_budget[i]--;
      end
      host_write_ready(i);
    end
    c = $urandom_range(0, NumCtx - 1);
    if ($urandom_range(
            0, 3
        ) == 0 && tail_seq[c] < written_seq[c] && clear_state[c] == 0 && !overrun_expect[c]) begin
      int target;
      target                  = $urandom_range(tail_seq[c] + 1, written_seq[c]);
      host_cmd_doorbell_valid = 1'b1;
      host_cmd_doorbell_ctx   = 3'(c);
      host_cmd_doorbell_tail  = 13'(seq_ptr(c, target)) | (13'($urandom) << (ring_log2_of(c) + 1));
      tail_seq[c]             = target;
    end
  endtask

  // --------------------------------------------------------------------------
  // Checks at the start of a descriptor
  // --------------------------------------------------------------------------

  task automatic check_start(input int c, input int seq, input string what, input int present);
    desc_t d;
    d = sub[c][seq];
    if (started[c][seq]) fail($sformatf("%s ctx %0d seq %0d started twice", what, c, seq));
    started[c][seq] = 1;
    if (fault_seq[c] >= 0 && seq >= fault_seq[c]) begin
      fail($sformatf(
           "%s ctx %0d seq %0d started at or after malformed seq %0d", what, c, seq, fault_seq[c]));
    end
    if (error_seq[c] >= 0 && seq >= error_seq[c]) begin
      fail($sformatf("%s ctx %0d seq %0d started after a fetch error", what, c, seq));
    end
    if (fault_all_stop[c] && present > stop_cycle[c] + StopSlack) begin
      fail($sformatf("%s ctx %0d seq %0d started while stopped", what, c, seq));
    end
    if (d.fence) begin
      for (int s = 0; s < seq; s++) begin
        if (sub[c][s].op != 0 && !completed[c][s]) begin
          fail($sformatf("fence: ctx %0d seq %0d started before seq %0d completed", c, seq, s));
        end
      end
    end
    if (d.wait_en) begin
      if (events[c][d.wait_ev] <= 0) begin
        fail($sformatf("event: ctx %0d seq %0d started with event %0d at zero", c, seq, d.wait_ev));
      end
      events[c][d.wait_ev]--;
    end
    if (d.op >= 3) begin
      for (int s = 0; s < seq; s++) begin
        if (sub[c][s].op >= 3 && !completed[c][s] && job_reads_output(d, sub[c][s])) begin
          fail($sformatf("overlap: ctx %0d seq %0d started before seq %0d completed", c, seq, s));
        end
      end
    end
  endtask

  task automatic complete_desc(input int c, input int seq);
    if (completed[c][seq]) fail($sformatf("ctx %0d seq %0d completed twice", c, seq));
    completed[c][seq] = 1;
    completion_cycle[c][seq] = cycle;
    if (sub[c][seq].sig_en) events[c][sub[c][seq].sig_ev]++;
  endtask

  // --------------------------------------------------------------------------
  // Fetch stand-in
  // --------------------------------------------------------------------------

  task automatic fetch_step();
    int eligible[$];
    cmd_dma_fetch_ready = $urandom_range(0, 99) < 60;
    if (cmd_dma_fetch_valid && cmd_dma_fetch_ready) begin
      int c;
      int beats;
      int index;
      c     = int'(cmd_dma_fetch.ctx);
      beats = int'(cmd_dma_fetch.beats);
      index = seq_idx(c, fetch_seq[c]);
      if (fetch_out[c]) fail($sformatf("fetch: ctx %0d second fetch while one is outstanding", c));
      if (cmd_dma_fetch.addr != host_all_ctx_cfg[c].ring_base + 48'(index * 64)) begin
        fail($sformatf("fetch: ctx %0d address %h, expected index %0d", c, cmd_dma_fetch.addr, index
             ));
      end
      if (beats < 1 || beats > 16 || fetch_seq[c] + beats > tail_seq[c]
          || fetch_seq[c] + beats - retire_seq[c] > 8 || index + beats > ring_entries(
              c
          ) || (int'(cmd_dma_fetch.addr[11:0]) / 64) + beats > 64) begin
        fail($sformatf(
             "fetch: ctx %0d bad burst of %0d at seq %0d (tail %0d retire %0d)",
             c,
             beats,
             fetch_seq[c],
             tail_seq[c],
             retire_seq[c]
             ));
      end
      if (fault_all_stop[c] && int'(cycle) > stop_cycle[c] + StopSlack
          && fetch_present > stop_cycle[c] + StopSlack) begin
        fail($sformatf("fetch: ctx %0d fetched while stopped", c));
      end
      fetch_q.push_back('{c, fetch_seq[c], beats, 0, int'(cycle) + $urandom_range(2, 40)});
      fetch_out[c] = 1;
      fetch_seq[c] += beats;
    end
    if (!cmd_dma_fetch_valid || cmd_dma_fetch_ready) fetch_present = cycle + 1;

    dma_cmd_fetch_valid = 1'b0;
    dma_cmd_fetch       = '0;
    foreach (fetch_q[i]) if (fetch_q[i].due <= int'(cycle)) eligible.push_back(i);
    if (eligible.size() > 0 && $urandom_range(0, 4) != 0) begin
      int i;
      int c;
      int seq;
      i = eligible[$urandom_range(0, eligible.size()-1)];
      c = fetch_q[i].ctx;
      seq = fetch_q[i].seq + fetch_q[i].sent;
      // The DMA engine discards the fetched beats of a stopped context, the
      // last one included
      dma_cmd_fetch_valid = !fault_all_stop[c];
      if (fault_all_stop[c]) stat_fetch_drops++;
      dma_cmd_fetch.ctx = 3'(c);
      dma_cmd_fetch.data = ring_img[c][seq_idx(c, seq)];
      dma_cmd_fetch.error = error_seq[c] >= 0 && seq >= error_seq[c];
      fetch_q[i].sent++;
      dma_cmd_fetch.last = fetch_q[i].sent == fetch_q[i].beats;
      if (dma_cmd_fetch.last) begin
        fetch_out[c] = 0;
        fetch_q.delete(i);
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // DMA job stand-in
  // --------------------------------------------------------------------------

  function automatic int next_of(input int c, input int from, input bit dma);
    for (int s = from; s < sub[c].size(); s++) begin
      if (dma && (sub[c][s].op == 1 || sub[c][s].op == 2)) return s;
      if (!dma && sub[c][s].op >= 3) return s;
    end
    return -1;
  endfunction

  task automatic dma_step();
    int ready_ctx[$];
    cmd_dma_job_ready = $urandom_range(0, 99) < 70;
    for (int c = 0; c < NumCtx; c++) dma_cmd_slot_free[c] = $urandom_range(0, 9) != 0;
    if (cmd_dma_job_valid && cmd_dma_job_ready) begin
      int c;
      int seq;
      desc_t d;
      bit fields_ok;
      bit epoch_ok;
      c   = int'(cmd_dma_job.ctx);
      seq = next_of(c, dma_scan[c], 1);
      if (seq < 0) fail($sformatf("dma: unexpected job of ctx %0d", c));
      d = sub[c][seq];
      fields_ok = int'(cmd_dma_job.desc_idx) == seq_idx(c, seq);
      fields_ok &= cmd_dma_job.store == (d.op == 2);
      fields_ok &= cmd_dma_job.mem_addr == 48'(d.mem_addr);
      fields_ok &= int'(cmd_dma_job.spad_addr) == d.spad_addr;
      fields_ok &= int'(cmd_dma_job.row_bytes) == d.row_bytes;
      fields_ok &= int'(cmd_dma_job.rows) == d.rows;
      fields_ok &= int'(cmd_dma_job.planes) == d.planes;
      fields_ok &= int'(cmd_dma_job.spad_row_stride) == d.spad_row_stride;
      fields_ok &= int'(cmd_dma_job.spad_plane_stride) == d.spad_plane_stride;
      fields_ok &= cmd_dma_job.high_prio == host_all_ctx_cfg[c].high_prio;
      // A stop between selection and handoff leaves the older epoch on the job
      epoch_ok = int'(cmd_dma_job.epoch) == epoch_tb[c];
      epoch_ok |= int'(cmd_dma_job.epoch) == job_present_epoch;
      epoch_ok |= fault_all_stop[c] && int'(cycle) <= stop_cycle[c] + StopSlack
          && int'(cmd_dma_job.epoch) == (epoch_tb[c] + 15) % 16;
      if (!fields_ok || !epoch_ok) begin
        fail($sformatf("dma: job of ctx %0d seq %0d has wrong fields", c, seq));
      end
      if (job_present > stop_cycle[c] + StopSlack && fault_all_stop[c]) begin
        fail($sformatf("dma: ctx %0d job presented while stopped", c));
      end
      check_start(c, seq, "dma", job_present);
      dma_scan[c] = seq + 1;
      dma_q[c].push_back('{seq, int'(cycle) + $urandom_range(3, 80)});
      dma_out_jobs[c]++;
      stat_dma++;
    end
    if (!cmd_dma_job_valid || cmd_dma_job_ready) begin
      job_present       = cycle + 1;
      job_present_epoch = -1;
    end else if (job_present_epoch < 0) begin
      job_present_epoch = epoch_tb[cmd_dma_job.ctx];
    end

    dma_cmd_done_valid = 1'b0;
    dma_cmd_done       = '0;
    for (int c = 0; c < NumCtx; c++) begin
      if (dma_q[c].size() > 0 && dma_q[c][0].due <= int'(cycle)) ready_ctx.push_back(c);
    end
    if (ready_ctx.size() > 0) begin
      int c;
      timed_t job;
      c   = ready_ctx[$urandom_range(0, ready_ctx.size()-1)];
      job = dma_q[c].pop_front();
      dma_out_jobs[c]--;
      dma_cmd_done_valid    = 1'b1;
      dma_cmd_done.ctx      = 3'(c);
      dma_cmd_done.desc_idx = 12'(seq_idx(c, job.seq));
      if (!fault_all_stop[c] && job.seq >= 0) complete_desc(c, job.seq);
    end
  endtask

  // --------------------------------------------------------------------------
  // Scheduler, stager and write-back stand-ins
  // --------------------------------------------------------------------------

  task automatic show_tile_diff(input scn_tile_cmd_t got, input scn_tile_cmd_t want);
    if (got.ctx != want.ctx) $display("  ctx: got %0h expected %0h", got.ctx, want.ctx);
    if (got.epoch != want.epoch) $display("  epoch: got %0h expected %0h", got.epoch, want.epoch);
    if (got.high_prio != want.high_prio)
      $display("  high_prio: got %0h expected %0h", got.high_prio, want.high_prio);
    if (got.a_fmt != want.a_fmt) $display("  a_fmt: got %0h expected %0h", got.a_fmt, want.a_fmt);
    if (got.b_fmt != want.b_fmt) $display("  b_fmt: got %0h expected %0h", got.b_fmt, want.b_fmt);
    if (got.scale_mode != want.scale_mode)
      $display("  scale_mode: got %0h expected %0h", got.scale_mode, want.scale_mode);
    if (got.b_kn != want.b_kn) $display("  b_kn: got %0h expected %0h", got.b_kn, want.b_kn);
    if (got.a_addr != want.a_addr)
      $display("  a_addr: got %0h expected %0h", got.a_addr, want.a_addr);
    if (got.a_pitch16 != want.a_pitch16)
      $display("  a_pitch16: got %0h expected %0h", got.a_pitch16, want.a_pitch16);
    if (got.b_addr != want.b_addr)
      $display("  b_addr: got %0h expected %0h", got.b_addr, want.b_addr);
    if (got.b_pitch16 != want.b_pitch16)
      $display("  b_pitch16: got %0h expected %0h", got.b_pitch16, want.b_pitch16);
    if (got.k_len != want.k_len) $display("  k_len: got %0h expected %0h", got.k_len, want.k_len);
    if (got.a_scale_addr != want.a_scale_addr)
      $display("  a_scale_addr: got %0h expected %0h", got.a_scale_addr, want.a_scale_addr);
    if (got.a_scale_pitch16 != want.a_scale_pitch16)
      $display(
          "  a_scale_pitch16: got %0h expected %0h", got.a_scale_pitch16, want.a_scale_pitch16
      );
    if (got.b_scale_addr != want.b_scale_addr)
      $display("  b_scale_addr: got %0h expected %0h", got.b_scale_addr, want.b_scale_addr);
    if (got.b_scale_pitch16 != want.b_scale_pitch16)
      $display(
          "  b_scale_pitch16: got %0h expected %0h", got.b_scale_pitch16, want.b_scale_pitch16
      );
    if (got.tensor_scale_a != want.tensor_scale_a)
      $display("  tensor_scale_a: got %0h expected %0h", got.tensor_scale_a, want.tensor_scale_a);
    if (got.tensor_scale_b != want.tensor_scale_b)
      $display("  tensor_scale_b: got %0h expected %0h", got.tensor_scale_b, want.tensor_scale_b);
    if (got.first_k != want.first_k)
      $display("  first_k: got %0h expected %0h", got.first_k, want.first_k);
    if (got.last_k != want.last_k)
      $display("  last_k: got %0h expected %0h", got.last_k, want.last_k);
    if (got.save_addr != want.save_addr)
      $display("  save_addr: got %0h expected %0h", got.save_addr, want.save_addr);
    if (got.blk.ctx != want.blk.ctx)
      $display("  blk.ctx: got %0h expected %0h", got.blk.ctx, want.blk.ctx);
    if (got.blk.epoch != want.blk.epoch)
      $display("  blk.epoch: got %0h expected %0h", got.blk.epoch, want.blk.epoch);
    if (got.blk.high_prio != want.blk.high_prio)
      $display("  blk.high_prio: got %0h expected %0h", got.blk.high_prio, want.blk.high_prio);
    if (got.blk.save != want.blk.save)
      $display("  blk.save: got %0h expected %0h", got.blk.save, want.blk.save);
    if (got.blk.int_acc != want.blk.int_acc)
      $display("  blk.int_acc: got %0h expected %0h", got.blk.int_acc, want.blk.int_acc);
    if (got.blk.job_id != want.blk.job_id)
      $display("  blk.job_id: got %0h expected %0h", got.blk.job_id, want.blk.job_id);
    if (got.blk.last_block != want.blk.last_block)
      $display("  blk.last_block: got %0h expected %0h", got.blk.last_block, want.blk.last_block);
    if (got.blk.out_fmt != want.blk.out_fmt)
      $display("  blk.out_fmt: got %0h expected %0h", got.blk.out_fmt, want.blk.out_fmt);
    if (got.blk.bias_en != want.blk.bias_en)
      $display("  blk.bias_en: got %0h expected %0h", got.blk.bias_en, want.blk.bias_en);
    if (got.blk.col_scale_en != want.blk.col_scale_en)
      $display(
          "  blk.col_scale_en: got %0h expected %0h", got.blk.col_scale_en, want.blk.col_scale_en
      );
    if (got.blk.relu != want.blk.relu)
      $display("  blk.relu: got %0h expected %0h", got.blk.relu, want.blk.relu);
    if (got.blk.gelu != want.blk.gelu)
      $display("  blk.gelu: got %0h expected %0h", got.blk.gelu, want.blk.gelu);
    if (got.blk.m_valid != want.blk.m_valid)
      $display("  blk.m_valid: got %0h expected %0h", got.blk.m_valid, want.blk.m_valid);
    if (got.blk.n_valid != want.blk.n_valid)
      $display("  blk.n_valid: got %0h expected %0h", got.blk.n_valid, want.blk.n_valid);
    if (got.blk.out_addr != want.blk.out_addr)
      $display("  blk.out_addr: got %0h expected %0h", got.blk.out_addr, want.blk.out_addr);
    if (got.blk.out_pitch16 != want.blk.out_pitch16)
      $display(
          "  blk.out_pitch16: got %0h expected %0h", got.blk.out_pitch16, want.blk.out_pitch16
      );
    if (got.blk.out_scale_pitch16 != want.blk.out_scale_pitch16)
      $display(
          "  blk.out_scale_pitch16: got %0h expected %0h",
          got.blk.out_scale_pitch16,
          want.blk.out_scale_pitch16
      );
    if (got.blk.out_scale_addr != want.blk.out_scale_addr)
      $display(
          "  blk.out_scale_addr: got %0h expected %0h",
          got.blk.out_scale_addr,
          want.blk.out_scale_addr
      );
    if (got.blk.bias_addr != want.blk.bias_addr)
      $display("  blk.bias_addr: got %0h expected %0h", got.blk.bias_addr, want.blk.bias_addr);
    if (got.blk.col_scale_addr != want.blk.col_scale_addr)
      $display(
          "  blk.col_scale_addr: got %0h expected %0h",
          got.blk.col_scale_addr,
          want.blk.col_scale_addr
      );
  endtask

  // First tile of a compute job: check its start and build its expected tiles
  task automatic start_job(input int c, input int present);
    int seq;
    desc_t d;
    seq = next_of(c, comp_scan[c], 0);
    if (seq < 0) fail($sformatf("tile: unexpected job of ctx %0d", c));
    d = sub[c][seq];
    check_start(c, seq, "compute", present);
    first_tile_cycle[c][seq] = cycle;
    tiles_exp[c].delete();
    vecs_exp[c].delete();
    case (d.op)
      4: expected_conv_tiles(d, c, epoch_tb[c], host_all_ctx_cfg[c].high_prio, seq_idx(c, seq),
                             int'(host_all_ctx_cfg[c].save_base), tiles_exp[c]);
      5: expected_attn_tiles(d, c, epoch_tb[c], host_all_ctx_cfg[c].high_prio, seq_idx(c, seq),
                             int'(host_all_ctx_cfg[c].save_base), tiles_exp[c]);
      6: expected_vec_jobs(d, c, epoch_tb[c], host_all_ctx_cfg[c].high_prio, seq_idx(c, seq),
                           vecs_exp[c]);
      default: expected_tiles(d, c, epoch_tb[c], host_all_ctx_cfg[c].high_prio, seq_idx(c, seq),
                              int'(host_all_ctx_cfg[c].save_base), tiles_exp[c]);
    endcase
    tile_job_seq[c] = seq;
    comp_scan[c]    = seq + 1;
  endtask

  int vec_present;

  task automatic vec_step();
    cmd_vec_job_ready = $urandom_range(0, 9) < 6;
    if (cmd_vec_job_valid && cmd_vec_job_ready) begin
      int c;
      int epoch;
      scn_vec_cmd_t want;
      c = int'(cmd_vec_job.blk.ctx);
      epoch = int'(cmd_vec_job.blk.epoch);
      if (fault_all_stop[c] && vec_present > stop_cycle[c] + StopSlack) begin
        fail($sformatf("vector: ctx %0d tile presented while stopped", c));
      end
      // A stop between selection and handoff leaves the older epoch on the tile
      if (epoch != epoch_tb[c] && !(fault_all_stop[c] && epoch == (epoch_tb[c] + 15) % 16)) begin
        fail($sformatf("vector: ctx %0d tile with epoch %0d", c, epoch));
      end
      if (tile_job_seq[c] < 0) start_job(c, vec_present);
      if (vecs_exp[c].size() == 0) fail($sformatf("vector: ctx %0d sent a vector tile for an array job", c));
      want = vecs_exp[c].pop_front();
      want.blk.epoch = 4'(epoch);
      if (cmd_vec_job != want) begin
        $display("  got      %p", cmd_vec_job);
        $display("  expected %p", want);
        fail($sformatf("vector: ctx %0d seq %0d tile fields differ", c, tile_job_seq[c]));
      end
      wb_q[c].push_back('{cmd_vec_job.blk, int'(cycle) + $urandom_range(wb_delay_min, wb_delay_max)});
      stat_vec++;
      if (vecs_exp[c].size() == 0) tile_job_seq[c] = -1;
    end
    if (!cmd_vec_job_valid || cmd_vec_job_ready) vec_present = cycle + 1;
  endtask

  task automatic tile_step();
    int ready_ctx[$];
    cmd_stg_tile_ready    = fast_array || $urandom_range(0, 9) != 0;
    sched_cmd_grant_valid = 1'b0;
    stg_all_commit_valid  = 1'b0;
    stg_all_cancel_valid  = 1'b0;

    for (int c = 0; c < NumCtx; c++) begin
      if (fault_all_stop[c] && int'(cycle) > stop_cycle[c] + StopSlack
          && cmd_sched_tile_ready[c]) begin
        fail($sformatf("tile ready for stopped ctx %0d", c));
      end
    end

    if (cmd_stg_tile_valid && cmd_stg_tile_ready) begin
      int c;
      c = int'(cmd_stg_tile.ctx);
      if (!grant_flight || c != grant_ctx) begin
        fail($sformatf("tile of ctx %0d without a grant (flight %0d ctx %0d, stop %0d)", c,
                       grant_flight, grant_ctx, fault_all_stop[c]));
      end
      if (tile_job_seq[c] < 0) begin
        start_job(c, grant_cycle);
      end
      if (tiles_exp[c].size() == 0) fail($sformatf("tile: ctx %0d sent an array tile for a VECTOR job", c));
      if (gap_armed && c == gap_ctx && int'(cycle) - gap_commit > gap_max) begin
        gap_max = int'(cycle) - gap_commit;
      end
      gap_armed = 0;
      // The first PV tile of a key tile is granted only after its P block is written back
      if (cmd_stg_tile.blk.attn.op inside {EPI_ATTN_PV, EPI_ATTN_LAST}
          && cmd_stg_tile.blk.attn.o_addr == cmd_stg_tile.blk.attn.scratch_addr + 20'h800
          && grant_p_pending != 0) begin
        fail($sformatf("attn: ctx %0d PV tile granted before its P block was written back", c));
      end
      // Tiles carry the epoch of their grant
      tiles_exp[c][0].epoch     = 4'(grant_epoch);
      tiles_exp[c][0].blk.epoch = 4'(grant_epoch);
      if (cmd_stg_tile != tiles_exp[c][0]) begin
        show_tile_diff(cmd_stg_tile, tiles_exp[c][0]);
        fail($sformatf(
             "tile: ctx %0d seq %0d tile %0d fields differ", c, tile_job_seq[c], tiles_exp[c].size()
             ));
      end
      grant_flight = 0;
      slot_full    = 1;
      slot_tile    = cmd_stg_tile;
      slot_due     = cycle + $urandom_range(1, 12);
      // An array that starts the tile once the one before it has entered
      if (fast_array) begin
        if (int'(cycle) > array_free && array_free > 0) begin
          if (prev_tile_cycles >= 16) bubbles++;
        end
        slot_due = (int'(cycle) + 1 > array_free) ? int'(cycle) + 1 : array_free;
        prev_tile_cycles = (cmd_stg_tile.a_fmt == ELEM_E2M1) ? int'(cmd_stg_tile.k_len) / 4
                                                              : int'(cmd_stg_tile.k_len);
        if (prev_tile_cycles < 1) prev_tile_cycles = 1;
        array_free = slot_due + prev_tile_cycles;
      end
    end

    if (slot_full && int'(cycle) >= slot_due) begin
      int c;
      c = int'(slot_tile.ctx);
      slot_full = 0;
      if ((!fast_array && $urandom_range(0, 9) == 0) || fault_all_stop[c]) begin
        stg_all_cancel_valid = 1'b1;
        stg_all_cancel_ctx   = 3'(c);
        stat_cancels++;
      end else begin
        stg_all_commit_valid = 1'b1;
        stg_all_commit_ctx   = 3'(c);
        void'(tiles_exp[c].pop_front());
        stat_tiles++;
        if (slot_tile.last_k) begin
          wb_q[c].push_back('{slot_tile.blk,
                            int'(cycle) + $urandom_range(wb_delay_min, wb_delay_max)});
          if (slot_tile.blk.attn.op == EPI_ATTN_S) p_pending[c]++;
        end
        if (tiles_exp[c].size() == 0) tile_job_seq[c] = -1;
        gap_armed  = 1;
        gap_ctx    = c;
        gap_commit = cycle;
      end
    end else if (!slot_full && !grant_flight && !stg_all_commit_valid) begin
      for (int c = 0; c < NumCtx; c++) begin
        if (cmd_sched_tile_ready[c] && !fault_all_stop[c]) ready_ctx.push_back(c);
      end
      if (ready_ctx.size() > 0 && (fast_array || $urandom_range(0, 3) != 0)) begin
        grant_ctx             = ready_ctx[$urandom_range(0, ready_ctx.size()-1)];
        grant_flight          = 1;
        grant_cycle           = cycle;
        grant_epoch           = epoch_tb[grant_ctx];
        grant_p_pending       = p_pending[grant_ctx];
        sched_cmd_grant_valid = 1'b1;
        sched_cmd_grant_ctx   = 3'(grant_ctx);
      end
    end
  endtask

  task automatic wb_step();
    int ready_ctx[$];
    quant_cmd_blk_done_valid = 1'b0;
    quant_cmd_blk_done       = '0;
    for (int c = 0; c < NumCtx; c++) begin
      if (wb_q[c].size() > 0 && wb_q[c][0].due <= int'(cycle)) ready_ctx.push_back(c);
    end
    if (ready_ctx.size() > 0) begin
      int   c;
      blk_t blk;
      c                        = ready_ctx[$urandom_range(0, ready_ctx.size()-1)];
      blk                      = wb_q[c].pop_front();
      quant_cmd_blk_done_valid = 1'b1;
      quant_cmd_blk_done       = blk.info;
      if (blk.info.attn.op == EPI_ATTN_S && int'(blk.info.epoch) == epoch_tb[c]) p_pending[c]--;
      if (blk.info.last_block && int'(blk.info.epoch) == epoch_tb[c] && !fault_all_stop[c]) begin
        int seq;
        seq = -1;
        for (int s = 0; s < sub[c].size(); s++) begin
          if (sub[c][s].op >= 3 && started[c][s] && !completed[c][s] && seq_idx(
                  c, s
              ) == int'(blk.info.job_id)) begin
            seq = s;
            break;
          end
        end
        if (seq < 0) fail($sformatf("write-back: no job for block of ctx %0d", c));
        complete_desc(c, seq);
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Retire, interrupts and faults
  // --------------------------------------------------------------------------

  logic [NumCtx-1:0][RingPtrW-1:0] retire_seen;

  task automatic retire_step();
    for (int c = 0; c < NumCtx; c++) begin
      int advance;
      advance = int'((cmd_host_retire[c] - retire_seen[c]) & 13'(2 * ring_entries(c) - 1));
      if (clear_state[c] != 0) begin
        retire_seen[c] = cmd_host_retire[c];
        continue;
      end
      if (advance > 1) fail($sformatf("retire: ctx %0d advanced by %0d", c, advance));
      if (advance == 1) begin
        int seq;
        seq = retire_seq[c];
        if (seq >= sub[c].size()) fail($sformatf("retire: ctx %0d past the submissions", c));
        if (sub[c][seq].op != 0 && !completed[c][seq]) begin
          fail($sformatf("retire: ctx %0d seq %0d retired before completion", c, seq));
        end
        if (sub[c][seq].op == 0) begin
          check_start(c, seq, "nop", int'(cycle));
          if (sub[c][seq].sig_en) events[c][sub[c][seq].sig_ev]++;
        end
        if (cmd_host_done_irq[c] != sub[c][seq].irq) begin
          fail($sformatf(
               "retire: ctx %0d seq %0d interrupt %0d, expected %0d",
               c,
               seq,
               cmd_host_done_irq[c],
               sub[c][seq].irq
               ));
        end
        if (sub[c][seq].irq) irq_count[c]++;
        retire_seq[c]++;
        stat_retired++;
      end else if (cmd_host_done_irq[c]) begin
        fail($sformatf("retire: ctx %0d interrupt without a retire", c));
      end
      // The scheduler names a watchdog fault by the oldest descriptor not retired
      if (int'(cmd_sched_retire_idx[c]) != seq_idx(c, retire_seq[c])) begin
        fail($sformatf("retire: ctx %0d retire index %0d, expected %0d", c,
                       cmd_sched_retire_idx[c], seq_idx(c, retire_seq[c])));
      end
      retire_seen[c] = cmd_host_retire[c];
    end
  endtask

  task automatic fault_step();
    fault_all_clear = '0;
    if (cmd_fault_valid) begin
      int c;
      int code;
      int expect_idx;
      c    = int'(cmd_fault.ctx);
      code = int'(cmd_fault.addr);
      stat_faults++;
      if (overrun_expect[c]) begin
        if (code != 9 || int'(cmd_fault.desc_idx) != seq_idx(c, retire_seq[c])) begin
          fail($sformatf(
               "fault: ctx %0d code %0d idx %0d, expected OVERRUN at %0d",
               c,
               code,
               cmd_fault.desc_idx,
               seq_idx(
                   c, retire_seq[c]
               )
               ));
        end
        if (int'(cmd_host_tail[c]) != seq_ptr(c, tail_seq[c])) fail("overrun changed TAIL");
      end else begin
        if (fault_seq[c] < 0) begin
          for (int q = retire_seq[c]; q < sub[c].size(); q++) begin
            if (seq_idx(c, q) == int'(cmd_fault.desc_idx)) begin
              $display("  seq %0d op %0d m %0d n %0d k %0d a %0h b %0h out %0h as %0h bs %0h os %0h",
                       q, sub[c][q].op, sub[c][q].m, sub[c][q].n, sub[c][q].k, sub[c][q].a_addr,
                       sub[c][q].b_addr, sub[c][q].out_addr, sub[c][q].as_addr, sub[c][q].bs_addr,
                       sub[c][q].os_addr);
            end
          end
          fail($sformatf("fault: unexpected fault code %0d ctx %0d idx %0d", code, c,
                         cmd_fault.desc_idx));
        end
        begin
          int fault_at;
          // An event overflow is found at completion, so the limit on starts
          // lies past the descriptor that reports it
          fault_at   = (fault_seq[c] >= sub[c].size()) ? sub[c].size() - 1 : fault_seq[c];
          expect_idx = seq_idx(c, fault_at);
          if (code != sub[c][fault_at].expect_code || int'(cmd_fault.desc_idx) != expect_idx) begin
            fail($sformatf(
                 "fault: ctx %0d code %0d idx %0d, expected code %0d idx %0d",
                 c,
                 code,
                 cmd_fault.desc_idx,
                 sub[c][fault_at].expect_code,
                 expect_idx
                 ));
          end
        end
      end
      if (fault_seen[c]) fail($sformatf("fault: ctx %0d reported twice", c));
      fault_seen[c] = 1;
      if (!fault_all_stop[c]) begin
        fault_all_stop[c]  = 1'b1;
        stop_cycle[c]      = cycle;
        epoch_tb[c]        = (epoch_tb[c] + 1) % 16;
        fault_all_epoch[c] = 4'(epoch_tb[c]);
      end
    end

    // Stops requested by the scenario, applied here to keep one driver
    for (int c = 0; c < NumCtx; c++) begin
      if (stop_request[c] && !fault_all_stop[c] && clear_state[c] == 0) begin
        fault_all_stop[c]  = 1'b1;
        stop_cycle[c]      = cycle;
        epoch_tb[c]        = (epoch_tb[c] + 1) % 16;
        fault_all_epoch[c] = 4'(epoch_tb[c]);
        gen_budget[c]      = 40;
      end
      stop_request[c] = 0;
    end

    // Context reset once nothing of the context is in flight
    for (int c = 0; c < NumCtx; c++) begin
      if (clear_state[c] == 2) begin
        if (cmd_host_tail[c] != '0 || cmd_host_head[c] != '0 || cmd_host_retire[c] != '0) begin
          fail($sformatf("clear: ctx %0d pointers not zero", c));
        end
        clear_state[c] = 0;
      end else if (clear_state[c] == 1) begin
        fault_all_stop[c] = 1'b0;
        ctx_model_reset(c);
        clear_state[c] = 2;
      end else if (fault_all_stop[c] && int'(cycle) > stop_cycle[c] + 8 && !cmd_fault_busy[c]
                   && !fetch_out[c] && dma_out_jobs[c] == 0 && !(slot_full && slot_tile.ctx == c)
                   && !(grant_flight && grant_ctx == c) && wb_q[c].size() == 0) begin
        fault_all_clear[c] = 1'b1;
        clear_state[c]     = 1;
        stat_clears++;
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Cycle loop
  // --------------------------------------------------------------------------

  bit run_traffic;

  task automatic bench_reset();
    fetch_q.delete();
    for (int c = 0; c < NumCtx; c++) begin
      ctx_model_reset(c);
      fetch_out[c] = 0;
      dma_q[c].delete();
      dma_out_jobs[c] = 0;
      wb_q[c].delete();
      clear_state[c]  = 0;
      stop_cycle[c]   = 0;
      stop_request[c] = 0;
    end
    slot_full                = 0;
    grant_flight             = 0;
    fault_all_stop           = '0;
    fault_all_clear          = '0;
    retire_seen              = '0;
    host_cmd_doorbell_valid  = 1'b0;
    dma_cmd_fetch_valid      = 1'b0;
    dma_cmd_done_valid       = 1'b0;
    sched_cmd_grant_valid    = 1'b0;
    stg_all_commit_valid     = 1'b0;
    stg_all_cancel_valid     = 1'b0;
    quant_cmd_blk_done_valid = 1'b0;
  endtask

  initial begin
    run_traffic = 0;
    forever begin
      @(negedge clk);
      if (rst_n && run_traffic) begin
        retire_step();
        fault_step();
        fetch_step();
        dma_step();
        tile_step();
        vec_step();
        wb_step();
        host_step();
      end
    end
  end

  // --------------------------------------------------------------------------
  // Scenario helpers
  // --------------------------------------------------------------------------

  task automatic doorbell_all(input int c);
    host_write_ready(c);
    @(negedge clk);
    #1;
    host_cmd_doorbell_valid = 1'b1;
    host_cmd_doorbell_ctx   = 3'(c);
    host_cmd_doorbell_tail  = 13'(seq_ptr(c, written_seq[c]));
    tail_seq[c]             = written_seq[c];
  endtask

  task automatic wait_idle(input int c, input int limit);
    int start;
    start = cycle;
    while (!(retire_seq[c] == sub[c].size() && clear_state[c] == 0 && !fault_all_stop[c])
           || (fault_seq[c] >= 0) || (error_seq[c] >= 0) || overrun_expect[c]) begin
      @(negedge clk);
      if (int'(cycle) - start > limit) fail($sformatf("ctx %0d did not drain", c));
    end
  endtask

  task automatic wait_recovered(input int c, input int limit);
    int start;
    start = cycle;
    while (!(fault_all_stop[c] == 0 && clear_state[c] == 0 && sub[c].size() == 0)) begin
      @(negedge clk);
      if (int'(cycle) - start > limit) fail($sformatf("ctx %0d did not recover", c));
    end
  endtask

  task automatic run_malformed(input int c, input desc_t bad);
    desc_t good;
    good = random_dma(c);
    push_desc(c, good);
    good = random_gemm(c);
    push_desc(c, good);
    push_desc(c, bad);
    good = random_dma(c);
    push_desc(c, good);
    doorbell_all(c);
    while (!fault_seen[c]) @(negedge clk);
    wait_recovered(c, 5000);
  endtask

  // --------------------------------------------------------------------------
  // Main sequence
  // --------------------------------------------------------------------------

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);

    rst_n = 1'b0;
    host_all_glb_cfg = '0;
    host_cmd_ring_reset = '0;
    fault_all_epoch = '0;
    cmd_dma_fetch_ready = 1'b0;
    cmd_dma_job_ready = 1'b0;
    cmd_stg_tile_ready = 1'b0;
    dma_cmd_slot_free = '0;
    wb_delay_min = 5;
    wb_delay_max = 60;
    stat_tiles = 0;
    stat_vec = 0;
    fast_array = 0;
    array_free = 0;
    bubbles = 0;
    gap_max = 0;
    gap_armed = 0;
    cmd_vec_job_ready = 1'b0;
    stat_dma = 0;
    stat_faults = 0;
    stat_cancels = 0;
    stat_fetch_drops = 0;
    stat_retired = 0;
    stat_clears = 0;
    for (int c = 0; c < NumCtx; c++) begin
      host_all_ctx_cfg[c] = '0;
      host_all_ctx_cfg[c].enable = 1'b1;
      host_all_ctx_cfg[c].high_prio = c[0];
      host_all_ctx_cfg[c].granule_mask = 32'hF << (4 * c);
      // Rings of 16 entries wrap often, and context 3 crosses a 4 KiB page
      host_all_ctx_cfg[c].ring_base    = 48'h8000_0000 + 48'(c) * 48'h10_0000
                                       + ((c == 3) ? 48'hF40 : 48'h0);
      host_all_ctx_cfg[c].ring_log2 = (c < 4) ? 4'd4 : 4'(5 + c);
      host_all_ctx_cfg[c].save_base = 20'(part_base(c) + 4096);
      epoch_tb[c] = 0;
      host_enable[c] = 0;
      gen_budget[c] = 0;
      irq_count[c] = 0;
    end
    bench_reset();

    // Ragged GEMMs written before reset ends, doorbell in the first cycle
    begin
      desc_t d;
      d = random_gemm(0);
      d.a_fmt = 0;
      d.b_fmt = 0;
      d.mode = 0;
      d.out_fmt = 0;
      d.col_en = 1;
      d.b_kn = 0;
      d.m = 70;
      d.n = 45;
      d.k = 600;
      d.a_pitch = 38;
      d.b_pitch = 38;
      d.out_pitch = 16;
      d.a_addr = 0;
      d.b_addr = 32768;
      d.out_addr = 65536;
      d.bias_en = 1;
      d.bias_addr = 98304;
      d.w14 = 99328;
      d.w15 = 0;
      d.irq = 1;
      push_desc(0, d);
      d = random_gemm(0);
      d.a_fmt = 3;
      d.b_fmt = 3;
      d.mode = 2;
      d.out_fmt = 5;
      d.b_kn = 1;
      d.col_en = 0;
      d.m = 33;
      d.n = 65;
      d.k = 1100;
      d.a_pitch = 35;
      d.b_pitch = 3;
      d.out_pitch = 3;
      d.as_pitch = 4;
      d.bs_pitch = 6;
      d.a_addr = 0;
      d.b_addr = 32768;
      d.out_addr = 65536 + 8192;
      d.as_addr = 90112;
      d.bs_addr = 92160;
      d.os_addr = 94208;
      d.bias_en = 0;
      d.w14 = 32'h3F80_0000;
      d.w15 = 32'h4000_0000;
      d.irq = 1;
      push_desc(0, d);
    end
    host_write_ready(0);

    repeat (5) @(negedge clk);
    rst_n                   = 1'b1;
    run_traffic             = 1;
    host_cmd_doorbell_valid = 1'b1;
    host_cmd_doorbell_ctx   = 3'd0;
    host_cmd_doorbell_tail  = 13'(written_seq[0]);
    tail_seq[0]             = written_seq[0];
    wait_idle(0, 20000);
    $display("phase ragged tiles done at cycle %0d", cycle);

    // Malformed descriptors, one per context in turn
    begin
      desc_t d;
      int    c;
      c = 1;
      for (int test = 0; test < 20; test++) begin
        d = random_gemm(c);
        case (test)
          0: begin
            d.op = 7;
            d.expect_code = 1;
          end
          1: begin
            d.op = 15;
            d.expect_code = 1;
          end
          2: begin
            d = random_vec(c);
            d.subop = 0;
            d.expect_code = 1;
          end
          3: begin
            d.op = 11;
            d.expect_code = 1;
          end
          4: begin
            d.poke[20] = 1'b1;
            d.expect_code = 2;
          end
          5: begin
            d.poke[3*32+20] = 1'b1;
            d.expect_code   = 2;
          end
          6: begin
            d = random_dma(c);
            d.poke[12*32+5] = 1'b1;
            d.expect_code = 2;
          end
          7: begin
            d.m = 0;
            d.expect_code = 3;
          end
          8: begin
            d = random_dma(c);
            d.rows = 0;
            d.expect_code = 3;
          end
          9: begin
            d.a_fmt = 0;
            d.b_fmt = 1;
            d.mode = 0;
            d.col_en = 0;
            d.expect_code = 4;
          end
          10: begin
            d.a_fmt = 3;
            d.b_fmt = 3;
            d.mode = 0;
            d.col_en = 0;
            d.expect_code = 4;
          end
          11: begin
            d.out_fmt = 6;
            d.expect_code = 4;
          end
          12: begin
            d.a_addr = d.a_addr + 8;
            d.expect_code = 5;
          end
          13: begin
            d = random_dma(c);
            d.spad_row_stride = d.spad_row_stride + 8;
            d.expect_code = 5;
          end
          14: begin
            d.a_addr = part_base(c) + PartBytes;
            d.expect_code = 7;
          end
          15: begin
            d = random_dma(c);
            d.spad_addr = part_base(c) + PartBytes - 16;
            d.row_bytes = 32;
            d.expect_code = 7;
          end
          16: begin
            d.a_fmt = 1;
            d.b_fmt = 1;
            d.mode = 1;
            d.col_en = 0;
            d.out_fmt = 2;
            d.m = 197;
            d.n = 8;
            d.k = 64;
            d.a_pitch = 4;
            d.b_pitch = 4;
            d.out_pitch = 2;
            d.as_pitch = 13;
            d.bs_pitch = 2;
            d.bias_en = 0;
            d.a_addr = part_base(c);
            d.b_addr = part_base(c) + 4096;
            d.out_addr = part_base(c) + 8192;
            d.as_addr = part_base(c) + 16384;
            d.bs_addr = part_base(c) + 20480;
            d.os_addr = part_base(c) + 24576;
            d.expect_code = 8;
          end
          17: begin
            d.a_fmt = 3;
            d.b_fmt = 3;
            d.mode = 1;
            d.col_en = 0;
            d.out_fmt = 0;
            d.m = 40;
            d.n = 8;
            d.k = 64;
            d.a_pitch = 2;
            d.b_pitch = 2;
            d.out_pitch = 8;
            d.as_pitch = 3;
            d.bs_pitch = 2;
            d.bias_en = 0;
            d.a_addr = part_base(c);
            d.b_addr = part_base(c) + 4096;
            d.out_addr = part_base(c) + 8192;
            d.as_addr = part_base(c) + 16384;
            d.bs_addr = part_base(c) + 20480;
            d.expect_code = 8;
          end
          18: begin
            d.mode = 1;
            d.a_fmt = 1;
            d.b_fmt = 2;
            d.col_en = 1;
            d.expect_code = 4;
          end
          default: begin
            d.a_fmt = 1;
            d.b_fmt = 2;
            d.mode = 1;
            d.col_en = 0;
            d.out_fmt = 0;
            d.m = 8;
            d.n = 40;
            d.k = 64;
            d.a_pitch = 4;
            d.b_pitch = 4;
            d.out_pitch = 16;
            d.as_pitch = 2;
            d.bs_pitch = 3;
            d.bias_en = 0;
            d.a_addr = part_base(c);
            d.b_addr = part_base(c) + 4096;
            d.out_addr = part_base(c) + 8192;
            d.as_addr = part_base(c) + 16384;
            d.bs_addr = part_base(c) + 20480;
            d.expect_code = 8;
          end
        endcase
        // Word 15 is reserved outside scale mode 2
        if (d.op == 3 && d.mode != 2) begin
          d.w15 = 0;
          d.w14 = part_base(c) + 31744;
        end
        run_malformed(c, d);
        c = (c == 7) ? 1 : c + 1;
      end
    end
    $display("phase malformed done at cycle %0d", cycle);

    // CONV, ATTN and VECTOR tile sequences, with a slow write-back so that a
    // PV tile issued ahead of its P block would be seen
    begin
      desc_t d;
      int    base;
      base = part_base(0);
      wb_delay_min = 100;
      wb_delay_max = 200;

      // Output width below 32, two groups, stride, dilation and padding
      d = desc_blank(4);
      d.a_fmt = 0;
      d.b_fmt = 0;
      d.mode = 0;
      d.out_fmt = 0;
      d.bias_en = 1;
      d.col_en = 1;
      d.relu = 1;
      d.groups = 2;
      d.oc = 40;
      d.chp = 64;
      d.ih = 9;
      d.iw = 7;
      d.kh = 3;
      d.kw = 2;
      d.sh = 2;
      d.sw = 1;
      d.dh = 1;
      d.dw = 2;
      d.pt = 1;
      d.pb = 2;
      d.pl = 1;
      d.pr = 0;
      d.ipp = 8;
      d.a_pitch = 60;
      d.b_pitch = 24;
      d.out_pitch = 32;
      d.a_addr = base;
      d.b_addr = base + 8192;
      d.out_addr = base + 65536;
      d.bias_addr = base + 122880;
      d.w14 = base + 126976;
      d.irq = 1;
      if (!job_fits(d, base, base + PartBytes)) fail("directed CONV does not fit");
      push_desc(0, d);

      // E2M1 with E4M3 scales: a K range of 512 spans 16 kernel positions
      d = desc_blank(4);
      d.a_fmt = 3;
      d.b_fmt = 3;
      d.mode = 2;
      d.out_fmt = 5;
      d.groups = 1;
      d.oc = 33;
      d.chp = 32;
      d.ih = 8;
      d.iw = 8;
      d.kh = 5;
      d.kw = 5;
      d.sh = 1;
      d.sw = 1;
      d.dh = 1;
      d.dw = 1;
      d.pt = 2;
      d.pb = 2;
      d.pl = 2;
      d.pr = 2;
      d.ipp = 1;
      d.a_pitch = 8;
      d.b_pitch = 25;
      d.out_pitch = 2;
      d.as_pitch = 4;
      d.bs_pitch = 4;
      d.os_pitch = 4;
      d.a_addr = base;
      d.b_addr = base + 8192;
      d.out_addr = base + 65536;
      d.as_addr = base + 98304;
      d.bs_addr = base + 102400;
      d.os_addr = base + 106496;
      d.w14 = 32'h3F80_0000;
      d.w15 = 32'h3F00_0000;
      if (!job_fits(d, base, base + PartBytes)) fail("directed E2M1 CONV does not fit");
      push_desc(0, d);

      // MXFP8, output width past 32, channel pitch of 96 against K ranges of 256
      d = desc_blank(4);
      d.a_fmt = 1;
      d.b_fmt = 2;
      d.mode = 1;
      d.out_fmt = 2;
      d.groups = 1;
      d.oc = 8;
      d.chp = 96;
      d.ih = 3;
      d.iw = 40;
      d.kh = 3;
      d.kw = 3;
      d.sh = 1;
      d.sw = 1;
      d.dh = 1;
      d.dw = 1;
      d.pt = 1;
      d.pb = 1;
      d.pl = 1;
      d.pr = 1;
      d.ipp = 6;
      d.a_pitch = 240;
      d.b_pitch = 54;
      d.out_pitch = 2;
      d.as_pitch = 8;
      d.bs_pitch = 2;
      d.os_pitch = 8;
      d.a_addr = base;
      d.b_addr = base + 32768;
      d.out_addr = base + 65536;
      d.as_addr = base + 98304;
      d.bs_addr = base + 106496;
      d.os_addr = base + 110592;
      if (!job_fits(d, base, base + PartBytes)) fail("directed MXFP8 CONV does not fit");
      push_desc(0, d);

      // Attention over three key tiles, the last one partial
      d = desc_blank(5);
      d.a_fmt = 1;
      d.b_fmt = 1;
      d.mode = 1;
      d.v_fmt = 2;
      d.out_fmt = 2;
      d.lq = 40;
      d.lk = 70;
      d.hd = 64;
      d.softmax = 32'h3E00_0000;
      d.a_pitch = 4;
      d.b_pitch = 4;
      d.v_pitch = 4;
      d.out_pitch = 4;
      d.as_pitch = 4;
      d.bs_pitch = 6;
      d.vs_pitch = 4;
      d.os_pitch = 4;
      d.a_addr = base;
      d.b_addr = base + 4096;
      d.v_addr = base + 8192;
      d.out_addr = base + 16384;
      d.as_addr = base + 24576;
      d.bs_addr = base + 26624;
      d.vs_addr = base + 28672;
      d.os_addr = base + 30720;
      d.scratch = base + 32768;
      d.irq = 1;
      if (!job_fits(d, base, base + PartBytes)) fail("directed ATTN does not fit");
      push_desc(0, d);

      // Attention with two S ranges per key tile and MXFP4 Q and K
      d.a_fmt = 3;
      d.b_fmt = 3;
      d.out_fmt = 4;
      d.lq = 33;
      d.lk = 32;
      d.hd = 544;
      d.a_pitch = 17;
      d.b_pitch = 17;
      d.v_pitch = 34;
      d.out_pitch = 17;
      d.as_pitch = 4;
      d.bs_pitch = 2;
      d.vs_pitch = 34;
      d.os_pitch = 4;
      d.a_addr = base;
      d.b_addr = base + 4096;
      d.v_addr = base + 8192;
      d.out_addr = base + 40960;
      d.as_addr = base + 24576;
      d.bs_addr = base + 26624;
      d.vs_addr = base + 28672;
      d.os_addr = base + 30720;
      d.scratch = base + 57344;
      if (!job_fits(d, base, base + PartBytes)) fail("directed MXFP4 ATTN does not fit");
      push_desc(0, d);

      // Elementwise over three lane runs, then a depthwise convolution
      d = desc_blank(6);
      d.subop = 1;
      d.a_fmt = 4;
      d.out_fmt = 3;
      d.col_en = 1;
      d.bias_en = 1;
      d.gelu = 1;
      d.ih = 70;
      d.iw = 70;
      d.a_pitch = 3;
      d.as_pitch = 6;
      d.out_pitch = 6;
      d.os_pitch = 6;
      d.a_addr = base;
      d.as_addr = base + 8192;
      d.out_addr = base + 16384;
      d.os_addr = base + 24576;
      d.pa_addr = base + 28672;
      d.pb_addr = base + 30720;
      if (!job_fits(d, base, base + PartBytes)) fail("directed ELEMENTWISE does not fit");
      push_desc(0, d);

      d = desc_blank(6);
      d.subop = 4;
      d.a_fmt = 0;
      d.out_fmt = 0;
      d.oc = 40;
      d.ih = 9;
      d.iw = 11;
      d.kh = 3;
      d.kw = 3;
      d.sh = 2;
      d.sw = 2;
      d.dh = 1;
      d.dw = 1;
      d.pt = 1;
      d.pb = 1;
      d.pl = 1;
      d.pr = 1;
      d.ipp = 16;
      d.a_pitch = 176;
      d.out_pitch = 16;
      d.a_addr = base;
      d.b_addr = base + 32768;
      d.out_addr = base + 65536;
      if (!job_fits(d, base, base + PartBytes)) fail("directed DWCONV does not fit");
      push_desc(0, d);

      // A softmax ignores the kernel address, even outside the partition
      d = desc_blank(6);
      d.subop = 2;
      d.ih = 5;
      d.iw = 32;
      d.a_pitch = 8;
      d.out_pitch = 8;
      d.a_addr = base;
      d.out_addr = base + 4096;
      d.b_addr = part_base(1);
      d.kh = 0;
      push_desc(0, d);

      doorbell_all(0);
      wait_idle(0, 200000);
      wb_delay_min = 5;
      wb_delay_max = 60;
    end
    $display("phase conv attn vector done at cycle %0d", cycle);

    // Malformed CONV, ATTN and VECTOR descriptors
    begin
      desc_t d;
      int    c;
      c = 1;
      for (int test = 0; test < 40; test++) begin
        case (test)
          0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14: d = random_conv(c);
          15, 16, 17, 18, 19, 20, 21, 22, 23, 24, 25: d = random_attn(c);
          default: d = random_vec(c);
        endcase
        if (d.op != ((test < 15) ? 4 : (test < 26) ? 5 : 6)) begin
          fail("malformed: the generator gave another opcode");
        end
        case (test)
          0: begin
            d.poke[32+12] = 1'b1;
            d.expect_code = 2;
          end
          1: begin
            d.poke[24] = 1'b1;
            d.expect_code = 2;
          end
          2: begin
            d.mode = 1;
            d.a_fmt = 1;
            d.b_fmt = 1;
            d.col_en = 0;
            d.poke[14*32+7] = 1'b1;
            d.expect_code = 2;
          end
          3: begin
            d.ih = 0;
            d.expect_code = 3;
          end
          4: begin
            d.pt = d.dh * (d.kh - 1) + 1;
            d.expect_code = 3;
          end
          5: begin
            d.kh = 3;
            d.dh = 2;
            d.pt = 0;
            d.pb = 0;
            d.ih = 4;
            d.expect_code = 3;
          end
          6: begin
            d.kh = 1;
            d.kw = 1;
            d.pt = 0;
            d.pb = 0;
            d.pl = 0;
            d.pr = 0;
            d.sh = 1;
            d.sw = 1;
            d.ih = 300;
            d.iw = 300;
            d.expect_code = 3;
          end
          7: begin
            d.kh = 16;
            d.kw = 16;
            d.dh = 1;
            d.dw = 1;
            d.pt = 0;
            d.pb = 0;
            d.pl = 0;
            d.pr = 0;
            d.ih = 16;
            d.iw = 16;
            d.chp = 288;
            d.expect_code = 3;
          end
          8: begin
            d.relu = 1;
            d.gelu = 1;
            d.expect_code = 4;
          end
          9: begin
            d.a_fmt = 0;
            d.b_fmt = 1;
            d.mode = 0;
            d.col_en = 0;
            d.expect_code = 4;
          end
          10: begin
            d.chp = 48;
            d.expect_code = 5;
          end
          11: begin
            d.out_addr = part_base(c) + PartBytes - 16;
            d.expect_code = 7;
          end
          12: begin
            d.a_fmt = 1;
            d.b_fmt = 1;
            d.mode = 1;
            d.col_en = 0;
            d.as_pitch = (d.ih * d.iw - 1) / 16;
            d.expect_code = (d.as_pitch * 16 < d.ih * d.iw) ? 8 : 0;
            if (d.expect_code == 0) begin
              d.ih = 4;
              d.iw = 4;
              d.kh = 1;
              d.kw = 1;
              d.pt = 0;
              d.pb = 0;
              d.pl = 0;
              d.pr = 0;
              d.as_pitch = 0;
              d.expect_code = 8;
            end
          end
          13: begin
            d.out_fmt = 2;
            d.os_pitch = 2 * ceil_div(conv_oh(d) * conv_ow(d), 32) - 1;
            d.expect_code = 8;
          end
          14: begin
            d.a_fmt = 1;
            d.b_fmt = 1;
            d.mode = 1;
            d.col_en = 0;
            d.bs_pitch = ceil_div(d.groups * ceil32(d.oc), 16) - 1;
            d.expect_code = 8;
          end
          15: begin
            d.poke[3*32+16] = 1'b1;
            d.expect_code = 2;
          end
          16: begin
            d.poke[15*32+1] = 1'b1;
            d.expect_code = 2;
          end
          17: begin
            d.hd = 48;
            d.expect_code = 3;
          end
          18: begin
            d.lk = 0;
            d.expect_code = 3;
          end
          19: begin
            d.mode = 2;
            d.expect_code = 4;
          end
          20: begin
            d.a_fmt = 3;
            d.b_fmt = 1;
            d.expect_code = 4;
          end
          21: begin
            d.v_fmt = 3;
            d.expect_code = 4;
          end
          22: begin
            d.scratch = part_base(c) + PartBytes - 2048;
            d.expect_code = 7;
          end
          23: begin
            d.vs_pitch = d.hd / 16 - 1;
            d.expect_code = 8;
          end
          24: begin
            d.as_pitch = 2 * ceil_div(d.lq, 32) - 1;
            d.expect_code = 8;
          end
          25: begin
            d.out_fmt = 6;
            d.expect_code = 4;
          end
          26: begin
            d.subop = 5;
            d.expect_code = 1;
          end
          27: begin
            d.poke[13*32+3] = 1'b1;
            d.expect_code = 2;
          end
          28: begin
            d.poke[32+4] = 1'b1;
            d.expect_code = 2;
          end
          29: begin
            d.subop = 2;
            d.iw = 33;
            d.expect_code = 3;
          end
          30: begin
            d.subop = 4;
            d.kh = 1;
            d.kw = 1;
            d.sh = 1;
            d.sw = 1;
            d.dh = 1;
            d.dw = 1;
            d.oc = 0;
            d.expect_code = 3;
          end
          31: begin
            d.subop = 4;
            d.kh = 2;
            d.kw = 2;
            d.sh = 1;
            d.sw = 1;
            d.dh = 1;
            d.dw = 1;
            d.oc = 4;
            d.pl = 2;
            d.expect_code = 3;
          end
          32: begin
            d.a_fmt = 1;
            d.expect_code = 4;
          end
          33: begin
            d.relu = 1;
            d.gelu = 1;
            d.expect_code = 4;
          end
          34: begin
            d.out_addr = part_base(c) + PartBytes - 16;
            d.expect_code = 7;
          end
          35: begin
            d.subop = 4;
            d.kh = 2;
            d.kw = 2;
            d.sh = 1;
            d.sw = 1;
            d.dh = 1;
            d.dw = 1;
            d.pt = 0;
            d.pb = 0;
            d.pl = 0;
            d.pr = 0;
            d.ih = 4;
            d.iw = 4;
            d.oc = 4;
            d.ipp = 1;
            d.a_pitch = 4;
            d.a_fmt = 0;
            d.out_fmt = 0;
            d.out_pitch = 8;
            d.a_addr = part_base(c);
            d.out_addr = part_base(c) + 4096;
            d.col_en = 0;
            d.bias_en = 0;
            d.b_addr = part_base(c) + PartBytes - 256;
            d.expect_code = 7;
          end
          36: begin
            d.subop = 1;
            d.a_fmt = 2;
            d.ih = 40;
            d.as_pitch = 3;
            d.expect_code = 8;
          end
          37: begin
            d.subop = 3;
            d.iw = 20;
            d.out_fmt = 4;
            d.ih = 40;
            d.os_pitch = 3;
            d.expect_code = 8;
          end
          38: begin
            d.subop = 3;
            d.iw = 20;
            d.pa_addr = part_base(c) + PartBytes - 64;
            d.expect_code = 7;
          end
          default: begin
            d.subop = 6;
            d.expect_code = 1;
          end
        endcase
        run_malformed(c, d);
        c = (c == 7) ? 1 : c + 1;
      end
    end
    $display("phase malformed conv attn vector done at cycle %0d", cycle);

    // Back-to-back issue: an array that starts each tile once the previous
    // one has entered, and a grant in the first cycle a tile is ready
    begin
      desc_t d;
      fast_array = 1;
      array_free = 0;
      bubbles = 0;
      for (int i = 0; i < 3; i++) begin
        d = random_gemm(7);
        d.a_fmt = 3;
        d.b_fmt = 3;
        d.mode = 1;
        d.col_en = 0;
        d.m = 64;
        d.n = 64;
        d.k = 2048;
        d.b_kn = 0;
        d.a_pitch = 64;
        d.b_pitch = 64;
        d.out_pitch = 16;
        d.as_pitch = 4;
        d.bs_pitch = 4;
        d.out_fmt = 0;
        d.bias_en = 0;
        d.a_addr = part_base(7);
        d.b_addr = part_base(7) + 8192;
        d.out_addr = part_base(7) + 16384 + i * 16384;
        d.as_addr = part_base(7) + 65536;
        d.bs_addr = part_base(7) + 69632;
        d.w14 = part_base(7) + 73728;
        d.w15 = 0;
        push_desc(7, d);
      end
      doorbell_all(7);
      wait_idle(7, 100000);
      fast_array = 0;
      $display("back-to-back: %0d bubbles", bubbles);
      if (bubbles != 0) fail($sformatf("back-to-back: %0d bubbles between full tiles", bubbles));
    end
    $display("phase back-to-back done at cycle %0d", cycle);

    // Event overflow: sixteen signals of one event with no wait
    begin
      desc_t d;
      for (int i = 0; i < 16; i++) begin
        d = random_dma(2);
        d.sig_en = 1;
        d.sig_ev = 3;
        if (i == 15) d.expect_code = 10;
        push_desc(2, d);
      end
      // The overflow is found at signal time, so the first fifteen run
      fault_seq[2] = 16;
      doorbell_all(2);
      while (!fault_seen[2]) begin
        @(negedge clk);
        if (cmd_fault_valid && cmd_fault.ctx == 3'd2) begin
          if (cmd_fault.addr != 48'd10 || cmd_fault.desc_idx != 12'd15) fail("event overflow");
        end
      end
      wait_recovered(2, 5000);
    end

    // Overrun: a tail more than a ring ahead of RETIRE
    begin
      desc_t d;
      d = random_dma(3);
      push_desc(3, d);
      doorbell_all(3);
      wait_idle(3, 5000);
      overrun_expect[3] = 1;
      @(negedge clk);
      #1;
      host_cmd_doorbell_valid = 1'b1;
      host_cmd_doorbell_ctx   = 3'd3;
      host_cmd_doorbell_tail  = 13'(seq_ptr(3, retire_seq[3] + 17));
      while (!fault_seen[3]) @(negedge clk);
      wait_recovered(3, 5000);
    end

    // Fetch error on one descriptor
    begin
      desc_t d;
      for (int i = 0; i < 6; i++) begin
        d = random_dma(4);
        push_desc(4, d);
      end
      error_seq[4] = 3;
      doorbell_all(4);
      repeat (400) @(negedge clk);
      fault_all_stop[4] = 1'b1;
      stop_cycle[4]     = cycle;
      wait_recovered(4, 5000);
    end

    // Context reset while a fetch burst is outstanding
    begin
      desc_t d;
      int    drops;
      for (int i = 0; i < 8; i++) begin
        d = random_dma(1);
        push_desc(1, d);
      end
      drops = stat_fetch_drops;
      doorbell_all(1);
      while (!fetch_out[1]) @(negedge clk);
      fault_all_stop[1]  = 1'b1;
      stop_cycle[1]      = cycle;
      epoch_tb[1]        = (epoch_tb[1] + 1) % 16;
      fault_all_epoch[1] = 4'(epoch_tb[1]);
      wait_recovered(1, 5000);
      if (stat_fetch_drops == drops) fail("reset in fetch: no fetched beat was discarded");
      d = random_dma(1);
      push_desc(1, d);
      doorbell_all(1);
      wait_idle(1, 5000);
    end
    $display("phase errors done at cycle %0d", cycle);

    // Events, fences and the three-job overlap case with slow write-back
    begin
      desc_t d;
      desc_t j1;
      desc_t j2;
      desc_t j3;
      int    base;
      base = part_base(5);
      wb_delay_min = 300;
      wb_delay_max = 300;
      j1 = random_gemm(5);
      j1.a_fmt = 0;
      j1.b_fmt = 0;
      j1.mode = 0;
      j1.out_fmt = 1;
      j1.col_en = 0;
      j1.bias_en = 0;
      j1.b_kn = 0;
      j1.m = 64;
      j1.n = 32;
      j1.k = 64;
      j1.a_pitch = 4;
      j1.b_pitch = 4;
      j1.out_pitch = 2;
      j1.a_addr = base;
      j1.b_addr = base + 4096;
      j1.out_addr = base + 32768;
      j1.w15 = 0;
      j2 = j1;
      j2.out_addr = base + 65536;
      j3 = j1;
      j3.a_addr = base + 32768;
      j3.out_addr = base + 98304;
      push_desc(5, j1);
      push_desc(5, j2);
      push_desc(5, j3);
      // A waiting compute job must not hold back a later DMA descriptor
      d = j1;
      d.out_addr = base + 110592;
      d.a_addr = base + 8192;
      d.wait_en = 1;
      d.wait_ev = 7;
      push_desc(5, d);
      d = random_dma(5);
      d.sig_en = 1;
      d.sig_ev = 7;
      push_desc(5, d);
      d = desc_blank(0);
      d.fence = 1;
      d.irq = 1;
      push_desc(5, d);
      d = random_dma(5);
      d.sig_en = 1;
      d.sig_ev = 7;
      push_desc(5, d);
      d = random_dma(5);
      d.fence = 1;
      d.wait_en = 1;
      d.wait_ev = 7;
      push_desc(5, d);
      doorbell_all(5);
      wait_idle(5, 20000);
      if (!(first_tile_cycle[5][1] < completion_cycle[5][0])) begin
        fail("overlap: independent job did not start before its predecessor completed");
      end
      if (!(first_tile_cycle[5][2] > completion_cycle[5][0])) begin
        fail("overlap: dependent job started before the job it reads");
      end
      if (!(first_tile_cycle[5][2] < completion_cycle[5][1])) begin
        fail("overlap: third job waited for a job it does not read");
      end
      if (!(completion_cycle[5][4] < first_tile_cycle[5][3])) begin
        fail("event: compute job started before the DMA that signals it");
      end
      wb_delay_min = 5;
      wb_delay_max = 60;
    end
    $display("phase ordering done at cycle %0d", cycle);

    // Random traffic on every context with stops and clears
    for (int c = 0; c < NumCtx; c++) begin
      host_enable[c] = 1;
      gen_budget[c]  = 120;
    end
    for (int round = 0; round < 3; round++) begin
      int c;
      repeat ($urandom_range(2000, 5000)) @(negedge clk);
      c = $urandom_range(0, NumCtx - 1);
      stop_request[c] = 1;
    end

    // Block reset in mid-traffic, then a doorbell in the first cycle
    repeat ($urandom_range(500, 1500)) @(negedge clk);
    #2 rst_n = 1'b0;
    run_traffic = 0;
    repeat (3) @(negedge clk);
    bench_reset();
    for (int c = 0; c < NumCtx; c++) begin
      gen_budget[c] = 80;
    end
    begin
      desc_t d;
      d = random_gemm(6);
      push_desc(6, d);
      host_write_ready(6);
    end
    @(negedge clk);
    rst_n                   = 1'b1;
    run_traffic             = 1;
    host_cmd_doorbell_valid = 1'b1;
    host_cmd_doorbell_ctx   = 3'd6;
    host_cmd_doorbell_tail  = 13'(written_seq[6]);
    tail_seq[6]             = written_seq[6];

    // Drain
    begin
      int start;
      bit busy;
      start = cycle;
      do begin
        @(negedge clk);
        busy = 0;
        for (int c = 0; c < NumCtx; c++) begin
          if (gen_budget[c] > 0 || retire_seq[c] != sub[c].size() || clear_state[c] != 0
              || fault_all_stop[c] || tail_seq[c] != sub[c].size())
            busy = 1;
          // Ring every remaining doorbell
          if (tail_seq[c] < written_seq[c] && !busy) busy = 1;
        end
        if (int'(cycle) - start > 200000) fail("random traffic did not drain");
      end while (busy);
    end

    repeat (50) @(negedge clk);
    for (int c = 0; c < NumCtx; c++) begin
      if (cmd_fault_busy[c]) fail($sformatf("ctx %0d busy after drain", c));
      if (cmd_sched_wd_count[c]) fail($sformatf("ctx %0d watchdog counts while idle", c));
    end
    if (stat_cancels == 0 || stat_clears < 20) fail("coverage: too few cancels or clears");
    if (stat_fetch_drops == 0) fail("coverage: no fetch of a stopped context was discarded");
    if (cost_checked < stat_tiles) fail("tile costs checked for fewer tiles than committed");
    $display("tiles %0d vector %0d dma %0d faults %0d cancels %0d retired %0d clears %0d",
             stat_tiles, stat_vec, stat_dma, stat_faults, stat_cancels, stat_retired, stat_clears);
    $display("fetch beats discarded %0d", stat_fetch_drops);
    $display("TEST %s PASS", TestName);
    $finish;
  end

endmodule
