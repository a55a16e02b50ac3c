// ============================================================================
// tb_dma.sv
// DMA engine testbench with memory and scratchpad models
// ============================================================================

module tb_dma
  import scn_pkg::*;
#(
    parameter int unsigned NUM_CTX    = NumCtx,
    parameter int unsigned RD_TAGS    = NumReadTags,
    parameter int unsigned WR_TAGS    = NumWriteTags,
    parameter int unsigned RESP_DEPTH = 8,
    parameter string       TestName   = "dma"
);

  // --------------------------------------------------------------------------
  // Test constants
  // --------------------------------------------------------------------------
  localparam int unsigned SpadBytes = 1 << SpadAddrW;
  localparam int unsigned CtxSpadBytes = SpadBytes / NUM_CTX;

  // Loads fill the lower three quarters of a partition, and stores read
  // the upper quarter
  localparam int unsigned StoreSrcOffset = CtxSpadBytes / 4 * 3;

  localparam longint unsigned CtxMemBase = 64'h0000_1000_0000;
  localparam longint unsigned CtxMemSpan = 64'h0000_0100_0000;
  localparam longint unsigned LoadSrcSpan = 64'h0000_0020_0000;
  localparam longint unsigned StoreDstBase = 64'h0000_0040_0000;
  localparam longint unsigned RingBase = 64'h0000_0080_0000;
  localparam int unsigned WatchdogCycles = 400000;
  localparam int unsigned StopLimit = 20000;

  // Scenarios spread over at most four contexts, and the low-class
  // scenario over at most three beside its high context
  localparam int unsigned SpreadCtx = (NUM_CTX < 4) ? NUM_CTX : 4;
  localparam int unsigned LowCtx = (NUM_CTX - 1 < 3) ? NUM_CTX - 1 : 3;

  // Low-class tag caps of the priority scenario. Two read tags stay with the
  // high class, and one write tag is left to it.
  localparam int unsigned LowReadCap = (RD_TAGS - 2 < 6) ? RD_TAGS - 2 : 6;
  localparam int unsigned LowWriteCap = (WR_TAGS - 1 < 2) ? WR_TAGS - 1 : 2;

  // --------------------------------------------------------------------------
  // Clock, reset and test selection
  // --------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  string test_name;
  int unsigned seed;
  longint unsigned cycle = 0;
  int errors = 0;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string why);
    $display("TEST %s FAIL: %s (cycle %0d)", TestName, why, cycle);
    $fatal(1, "TEST FAIL");
  endtask

  // --------------------------------------------------------------------------
  // DUT signals
  // --------------------------------------------------------------------------
  logic m_axi_awvalid, m_axi_awready;
  logic [  MemIdW-1:0] m_axi_awid;
  logic [MemAddrW-1:0] m_axi_awaddr;
  logic [ MemLenW-1:0] m_axi_awlen;
  logic [         2:0] m_axi_awsize;
  logic [         1:0] m_axi_awburst;
  logic                m_axi_awlock;
  logic [         3:0] m_axi_awcache;
  logic [         2:0] m_axi_awprot;
  logic [MemUserW-1:0] m_axi_awuser;
  logic m_axi_wvalid, m_axi_wready;
  logic [MemDataW-1:0] m_axi_wdata;
  logic [MemStrbW-1:0] m_axi_wstrb;
  logic                m_axi_wlast;
  logic m_axi_bvalid, m_axi_bready;
  logic [MemIdW-1:0] m_axi_bid;
  logic [       1:0] m_axi_bresp;
  logic m_axi_arvalid, m_axi_arready;
  logic [  MemIdW-1:0] m_axi_arid;
  logic [MemAddrW-1:0] m_axi_araddr;
  logic [ MemLenW-1:0] m_axi_arlen;
  logic [         2:0] m_axi_arsize;
  logic [         1:0] m_axi_arburst;
  logic                m_axi_arlock;
  logic [         3:0] m_axi_arcache;
  logic [         2:0] m_axi_arprot;
  logic [MemUserW-1:0] m_axi_aruser;
  logic m_axi_rvalid, m_axi_rready;
  logic [  MemIdW-1:0] m_axi_rid;
  logic [MemDataW-1:0] m_axi_rdata;
  logic [         1:0] m_axi_rresp;
  logic                m_axi_rlast;
  logic cmd_dma_fetch_valid, cmd_dma_fetch_ready;
  scn_fetch_req_t cmd_dma_fetch;
  logic           dma_cmd_fetch_valid;
  scn_fetch_rsp_t dma_cmd_fetch;
  logic cmd_dma_job_valid, cmd_dma_job_ready;
  scn_dma_cmd_t                                     cmd_dma_job;
  logic          [   NUM_CTX-1:0]                   dma_cmd_slot_free;
  logic                                             dma_cmd_done_valid;
  scn_dma_done_t                                    dma_cmd_done;
  scn_ctx_cfg_t  [   NUM_CTX-1:0]                   host_all_ctx_cfg;
  scn_glb_cfg_t                                     host_all_glb_cfg;
  logic          [   NUM_CTX-1:0]                   fault_all_stop;
  logic          [   NUM_CTX-1:0][      EpochW-1:0] fault_all_epoch;
  logic          [   NUM_CTX-1:0]                   fault_all_clear;
  logic                                             dma_fault_valid;
  scn_fault_t                                       dma_fault;
  logic          [   NUM_CTX-1:0]                   dma_fault_busy;
  logic          [   NUM_CTX-1:0]                   dma_sched_wait;
  logic                                             dma_fault_read_bytes_valid;
  logic          [      CtxW-1:0]                   dma_fault_read_bytes_ctx;
  logic          [           6:0]                   dma_fault_read_bytes;
  logic                                             dma_fault_write_bytes_valid;
  logic          [      CtxW-1:0]                   dma_fault_write_bytes_ctx;
  logic          [           6:0]                   dma_fault_write_bytes;
  logic          [DmaRdLanes-1:0]                   dma_spad_rd_req_valid;
  scn_spad_req_t [DmaRdLanes-1:0]                   dma_spad_rd_req;
  logic          [DmaRdLanes-1:0]                   spad_dma_rd_req_ready;
  logic          [DmaRdLanes-1:0]                   spad_dma_rd_rdata_valid;
  logic          [DmaRdLanes-1:0][SpadWordBits-1:0] spad_dma_rd_rdata;
  logic          [DmaWrLanes-1:0]                   dma_spad_wr_req_valid;
  scn_spad_req_t [DmaWrLanes-1:0]                   dma_spad_wr_req;
  logic          [DmaWrLanes-1:0]                   spad_dma_wr_req_ready;


  scn_dma #(
      .NUM_CTX   (NUM_CTX),
      .RD_TAGS   (RD_TAGS),
      .WR_TAGS   (WR_TAGS),
      .RESP_DEPTH(RESP_DEPTH)
  ) u_dut (
      .*
  );

  // --------------------------------------------------------------------------
  // Knobs
  // --------------------------------------------------------------------------
  int ready_pct = 80;
  int spad_ready_pct = 80;
  int rd_lat_min = 4;
  int rd_lat_max = 60;
  int wr_lat_min = 4;
  int wr_lat_max = 60;
  int rvalid_pct = 85;
  // Nonzero: WREADY is high exactly one cycle in this many
  int w_ready_every = 0;

  function automatic bit chance(input int pct);
    return ($urandom_range(99) < pct);
  endfunction

  // --------------------------------------------------------------------------
  // Memory model
  // --------------------------------------------------------------------------
  logic [7:0] mem[longint unsigned];
  logic [7:0] exp_mem[longint unsigned];
  longint unsigned err_lo[$];
  longint unsigned err_hi[$];
  logic [1:0] err_resp[$];

  function automatic logic [7:0] mem_pattern(input longint unsigned a);
    return 8'(a ^ (a >> 8) ^ (a >> 16) ^ (a >> 24) ^ 8'h5A);
  endfunction

  function automatic logic [7:0] mem_read(input longint unsigned a);
    return mem.exists(a) ? mem[a] : mem_pattern(a);
  endfunction

  function automatic logic [1:0] mem_err(input longint unsigned lo, input longint unsigned hi);
    for (int i = 0; i < err_lo.size(); i++) begin
      if (lo <= err_hi[i] && hi >= err_lo[i]) return err_resp[i];
    end
    return 2'b00;
  endfunction

  typedef struct {
    int unsigned     id;
    longint unsigned addr;
    int unsigned     beats;
    int unsigned     sent;
    longint unsigned ready_at;
    int unsigned     ctx;
  } burst_t;

  burst_t rd_q[$];
  burst_t aw_q[$];
  burst_t b_q[$];
  int rd_out_ctx[NUM_CTX];
  int wr_out_ctx[NUM_CTX];
  int rd_out_low_max;
  int wr_out_low_max;
  longint unsigned ar_bytes_ctx[NUM_CTX];
  longint unsigned rd_beats_ctx[NUM_CTX];
  longint unsigned load_bytes_ctx[NUM_CTX];
  longint unsigned fetch_beats_ctx[NUM_CTX];
  longint unsigned wr_bytes_model_ctx[NUM_CTX];
  int unsigned aw_count_ctx[NUM_CTX];
  longint unsigned aw_last_cycle_ctx[NUM_CTX];
  longint unsigned w_beats_ctx[NUM_CTX];
  int stream_ctx[int];

  function automatic int ctx_of_user(input logic [15:0] user);
    if (!stream_ctx.exists(int'(user))) return -1;
    return stream_ctx[int'(user)];
  endfunction

  // A burst must stay in one 4 KiB page and inside a window of its context
  task automatic check_burst(input string kind, input longint unsigned addr, input int beats,
                             input logic [15:0] user, input bit write);
    int c;
    bit hit;
    c = ctx_of_user(user);
    if (c < 0) fail($sformatf("%s with unknown AxUSER %h", kind, user));
    if (addr[5:0] != 0) fail($sformatf("%s address %h not beat aligned", kind, addr));
    if (beats > 16) fail($sformatf("%s of %0d beats", kind, beats));
    if ((addr >> 12) != ((addr + 64 * beats - 1) >> 12)) begin
      fail($sformatf("%s at %h crosses 4 KiB", kind, addr));
    end
    hit = 0;
    for (int w = 0; w < NumWindows; w++) begin
      scn_window_t win;
      win = host_all_ctx_cfg[c].window[w];
      if ((write ? win.write_en : win.read_en) && (addr >> 12) >= win.base_page &&
          (addr >> 12) <= win.limit_page)
        hit = 1;
    end
    if (!hit) fail($sformatf("%s at %h outside the windows of context %0d", kind, addr, c));
  endtask

  // Address channels and constants
  always @(posedge clk) begin
    if (rst_n) begin
      if (m_axi_arvalid && m_axi_arready) begin
        burst_t b;
        check_burst("AR", m_axi_araddr, int'(m_axi_arlen) + 1, m_axi_aruser, 0);
        if (m_axi_arsize != 3'd6 || m_axi_arburst != 2'b01 || m_axi_arcache != 4'b0011 ||
            m_axi_arprot != 3'b010 || m_axi_arlock != 1'b0)
          fail("AR attributes");
        foreach (rd_q[i]) begin
          if (rd_q[i].id == m_axi_arid) begin
            $display("id %0d addr %h beats %0d sent %0d; new addr %h len %0d", rd_q[i].id,
                     rd_q[i].addr, rd_q[i].beats, rd_q[i].sent, m_axi_araddr, m_axi_arlen);
            fail("AR reuses a live read ID");
          end
        end
        b.id = m_axi_arid;
        b.addr = m_axi_araddr;
        b.beats = int'(m_axi_arlen) + 1;
        b.sent = 0;
        b.ready_at = cycle + $urandom_range(rd_lat_max, rd_lat_min);
        b.ctx = ctx_of_user(m_axi_aruser);
        rd_q.push_back(b);
        rd_out_ctx[b.ctx]++;
        ar_bytes_ctx[b.ctx] += 64 * b.beats;
      end
      if (m_axi_awvalid && m_axi_awready) begin
        burst_t b;
        check_burst("AW", m_axi_awaddr, int'(m_axi_awlen) + 1, m_axi_awuser, 1);
        if (m_axi_awsize != 3'd6 || m_axi_awburst != 2'b01 || m_axi_awcache != 4'b0011 ||
            m_axi_awprot != 3'b010 || m_axi_awlock != 1'b0)
          fail("AW attributes");
        b.id = m_axi_awid;
        b.addr = m_axi_awaddr;
        b.beats = int'(m_axi_awlen) + 1;
        b.sent = 0;
        b.ready_at = 0;
        b.ctx = ctx_of_user(m_axi_awuser);
        aw_q.push_back(b);
        wr_out_ctx[b.ctx]++;
        aw_count_ctx[b.ctx]++;
        aw_last_cycle_ctx[b.ctx] = cycle;
      end
    end
  end

  // Outstanding bursts of the low class while a high context is enabled
  always @(posedge clk) begin
    if (rst_n) begin
      int rd_low;
      int wr_low;
      bit any_high;
      rd_low   = 0;
      wr_low   = 0;
      any_high = 0;
      for (int c = 0; c < NUM_CTX; c++) begin
        if (host_all_ctx_cfg[c].enable && host_all_ctx_cfg[c].high_prio) any_high = 1;
        if (!host_all_ctx_cfg[c].high_prio) begin
          rd_low += rd_out_ctx[c];
          wr_low += wr_out_ctx[c];
        end
      end
      if (any_high) begin
        if (rd_low > rd_out_low_max) rd_out_low_max = rd_low;
        if (wr_low > wr_out_low_max) wr_out_low_max = wr_low;
        if (rd_low > int'(host_all_glb_cfg.lp_read_tags)) fail("low-class read tag cap exceeded");
        if (wr_low > int'(host_all_glb_cfg.lp_write_tags)) fail("low-class write tag cap exceeded");
      end
    end
  end

  // With pair_errors set, a read beat with an error waits until a write
  // response with an error is due, and that response follows the beat by 0
  // to 2 cycles, so that the two reports meet in the engine. Either waits at
  // most 64 cycles for the other.
  bit pair_errors = 0;
  longint unsigned r_error_cycle = 0;
  longint unsigned r_error_held = 0;
  int unsigned b_error_delay = 0;

  function automatic bit b_error_due();
    foreach (b_q[i]) begin
      if (b_q[i].ready_at <= cycle &&
          mem_err(b_q[i].addr, b_q[i].addr + 64 * b_q[i].beats - 1) != 2'b00) begin
        return 1;
      end
    end
    return 0;
  endfunction

  function automatic bit r_error_allowed();
    return !pair_errors || (b_error_due() && !m_axi_bvalid) || (r_error_held > 64);
  endfunction

  function automatic bit b_error_allowed();
    return !pair_errors || (cycle == r_error_cycle + b_error_delay) ||
           (cycle > r_error_cycle + 64);
  endfunction

  // Read data, interleaved across IDs
  int r_pick = -1;
  always @(posedge clk) begin
    if (!rst_n) begin
      m_axi_rvalid <= 1'b0;
      r_pick = -1;
    end else begin
      if (m_axi_rvalid && m_axi_rready) begin
        if (r_pick < 0 || r_pick >= rd_q.size())
          fail($sformatf("R beat without a burst (%0d)", r_pick));
        rd_q[r_pick].sent++;
        rd_beats_ctx[rd_q[r_pick].ctx]++;
        if (rd_q[r_pick].sent == rd_q[r_pick].beats) begin
          rd_out_ctx[rd_q[r_pick].ctx]--;
          rd_q.delete(r_pick);
        end
        r_pick = -1;
        m_axi_rvalid <= 1'b0;
      end
      if (r_pick < 0 && rd_q.size() > 0 && chance(rvalid_pct)) begin
        int cand[$];
        cand.delete();
        foreach (rd_q[i]) begin
          longint unsigned next;
          next = rd_q[i].addr + 64 * rd_q[i].sent;
          if (rd_q[i].ready_at <= cycle &&
              (mem_err(next, next + 63) == 2'b00 || r_error_allowed())) begin
            cand.push_back(i);
          end else if (rd_q[i].ready_at <= cycle) begin
            r_error_held++;
          end
        end
        if (cand.size() > 0) begin
          longint unsigned a;
          r_pick = cand[$urandom_range(cand.size()-1)];
          a = rd_q[r_pick].addr + 64 * rd_q[r_pick].sent;
          m_axi_rvalid <= 1'b1;
          m_axi_rid <= MemIdW'(rd_q[r_pick].id);
          for (int k = 0; k < 64; k++) m_axi_rdata[k*8+:8] <= mem_read(a + k);
          m_axi_rresp <= mem_err(a, a + 63);
          m_axi_rlast <= (rd_q[r_pick].sent + 1 == rd_q[r_pick].beats);
          if (mem_err(a, a + 63) != 2'b00) begin
            r_error_cycle = cycle;
            r_error_held  = 0;
            b_error_delay = $urandom_range(2);
          end
        end
      end
    end
  end

  // Write data and responses
  int w_gap_errors = 0;
  bit w_in_burst = 0;
  always @(posedge clk) begin
    if (!rst_n) begin
      m_axi_bvalid <= 1'b0;
      w_in_burst = 0;
    end else begin
      if (w_in_burst && !m_axi_wvalid) w_gap_errors++;
      if (m_axi_wvalid && m_axi_wready) begin
        longint unsigned a;
        logic [1:0] resp;
        if (aw_q.size() == 0) fail("W beat before its AW");
        a = aw_q[0].addr + 64 * aw_q[0].sent;
        resp = mem_err(aw_q[0].addr, aw_q[0].addr + 64 * aw_q[0].beats - 1);
        for (int k = 0; k < 64; k++) begin
          if (m_axi_wstrb[k]) begin
            wr_bytes_model_ctx[aw_q[0].ctx]++;
            if (resp == 2'b00) begin
              if (!exp_mem.exists(a + k)) fail($sformatf("store wrote unexpected byte %h", a + k));
              mem[a+k] = m_axi_wdata[k*8+:8];
            end
          end
        end
        aw_q[0].sent++;
        w_beats_ctx[aw_q[0].ctx]++;
        w_in_burst = !m_axi_wlast;
        if (m_axi_wlast != (aw_q[0].sent == aw_q[0].beats)) fail("WLAST misplaced");
        if (m_axi_wlast) begin
          burst_t b;
          b = aw_q.pop_front();
          b.ready_at = cycle + $urandom_range(wr_lat_max, wr_lat_min);
          b_q.push_back(b);
        end
      end
      if (m_axi_bvalid && m_axi_bready) begin
        m_axi_bvalid <= 1'b0;
      end else if (!m_axi_bvalid && b_q.size() > 0) begin
        int cand[$];
        cand.delete();
        foreach (b_q[i]) begin
          if (b_q[i].ready_at <= cycle &&
              (mem_err(b_q[i].addr, b_q[i].addr + 64 * b_q[i].beats - 1) == 2'b00 ||
               b_error_allowed())) begin
            cand.push_back(i);
          end
        end
        if (cand.size() > 0) begin
          int i;
          i = cand[$urandom_range(cand.size()-1)];
          m_axi_bvalid <= 1'b1;
          m_axi_bid <= MemIdW'(b_q[i].id);
          m_axi_bresp <= mem_err(b_q[i].addr, b_q[i].addr + 64 * b_q[i].beats - 1);
          wr_out_ctx[b_q[i].ctx]--;
          b_q.delete(i);
        end
      end
    end
  end

  always @(posedge clk) begin
    m_axi_arready <= rst_n && chance(ready_pct);
    m_axi_awready <= rst_n && chance(ready_pct);
    if (w_ready_every > 0) begin
      m_axi_wready <= rst_n && (cycle % w_ready_every == 0);
    end else begin
      m_axi_wready <= rst_n && chance(ready_pct + (100 - ready_pct) / 2);
    end
  end

  // --------------------------------------------------------------------------
  // Scratchpad model
  // --------------------------------------------------------------------------
  logic [7:0] spad[SpadBytes];
  logic [7:0] exp_spad[SpadBytes];
  int spad_writes[SpadBytes/16];
  logic [DmaRdLanes-1:0] rd_pipe_valid[SpadRdLatency];
  logic [SpadWordBits-1:0] rd_pipe_data[SpadRdLatency][DmaRdLanes];

  function automatic logic [7:0] spad_pattern(input int unsigned a);
    return 8'((a * 7) ^ (a >> 7) ^ 8'hC3);
  endfunction

  always @(posedge clk) begin
    for (int l = 0; l < DmaWrLanes; l++) begin
      if (rst_n && dma_spad_wr_req_valid[l] && spad_dma_wr_req_ready[l]) begin
        int unsigned w;
        w = dma_spad_wr_req[l].word_addr;
        if (!dma_spad_wr_req[l].write) fail("write lane request without write");
        spad_writes[w]++;
        for (int b = 0; b < 16; b++) spad[w*16+b] = dma_spad_wr_req[l].wdata[b*8+:8];
      end
      spad_dma_wr_req_ready[l] <= rst_n && chance(spad_ready_pct);
    end
    for (int s = SpadRdLatency - 1; s > 0; s--) begin
      rd_pipe_valid[s] <= rd_pipe_valid[s-1];
      rd_pipe_data[s]  <= rd_pipe_data[s-1];
    end
    for (int l = 0; l < DmaRdLanes; l++) begin
      rd_pipe_valid[0][l] <= rst_n && dma_spad_rd_req_valid[l] && spad_dma_rd_req_ready[l];
      if (rst_n && dma_spad_rd_req_valid[l] && spad_dma_rd_req_ready[l]) begin
        if (dma_spad_rd_req[l].write) fail("read lane request with write");
        for (int b = 0; b < 16; b++) begin
          rd_pipe_data[0][l][b*8+:8] <= spad[int'(dma_spad_rd_req[l].word_addr)*16+b];
        end
      end
      spad_dma_rd_req_ready[l] <= rst_n && chance(spad_ready_pct);
    end
    if (!rst_n) begin
      for (int s = 0; s < SpadRdLatency; s++) rd_pipe_valid[s] <= '0;
    end
  end

  always_comb begin
    spad_dma_rd_rdata_valid = rd_pipe_valid[SpadRdLatency-1];
    for (int l = 0; l < DmaRdLanes; l++) spad_dma_rd_rdata[l] = rd_pipe_data[SpadRdLatency-1][l];
  end

  // --------------------------------------------------------------------------
  // Jobs and reference model
  // --------------------------------------------------------------------------
  typedef struct {
    scn_dma_cmd_t cmd;
    bit           expect_fault;
    bit           done;
    bit           faulted;
  } job_t;

  job_t jobs[int];
  scn_dma_cmd_t job_q[NUM_CTX][$];
  int next_desc[NUM_CTX];
  int jobs_open;
  int dones;
  longint unsigned load_alloc[NUM_CTX];
  longint unsigned store_alloc[NUM_CTX];
  int spad_load_alloc[NUM_CTX];
  bit ctx_faulted[NUM_CTX];
  int offset_walk = 0;

  function automatic int job_key(input int c, input int d);
    return c * 65536 + d;
  endfunction

  function automatic int unsigned ceil16(input int unsigned v);
    return (v + 15) & ~32'hF;
  endfunction

  // Expected images of a job, from the descriptor fields alone
  task automatic model_job(input scn_dma_cmd_t j);
    for (int p = 0; p < j.planes; p++) begin
      for (int r = 0; r < j.rows; r++) begin
        longint unsigned ma;
        int unsigned sa;
        ma = j.mem_addr + longint'(p) * j.mem_plane_stride + longint'(r) * j.mem_row_stride;
        sa = (j.spad_addr + p * j.spad_plane_stride + r * j.spad_row_stride) % SpadBytes;
        for (int unsigned i = 0; i < ceil16(j.row_bytes); i++) begin
          if (j.store) begin
            if (i < j.row_bytes) exp_mem[ma+i] = spad[(sa+i)%SpadBytes];
          end else begin
            exp_spad[(sa+i)%SpadBytes] = (i < j.row_bytes) ? mem_read(ma + i) : 8'h00;
          end
        end
      end
    end
  endtask

  task automatic check_job(input scn_dma_cmd_t j);
    for (int p = 0; p < j.planes; p++) begin
      for (int r = 0; r < j.rows; r++) begin
        longint unsigned ma;
        int unsigned sa;
        ma = j.mem_addr + longint'(p) * j.mem_plane_stride + longint'(r) * j.mem_row_stride;
        sa = (j.spad_addr + p * j.spad_plane_stride + r * j.spad_row_stride) % SpadBytes;
        for (int unsigned i = 0; i < ceil16(j.row_bytes); i++) begin
          if (j.store) begin
            if (i < j.row_bytes && mem_read(ma + i) !== exp_mem[ma+i]) begin
              fail($sformatf(
                   "ctx %0d desc %0d store byte %h: got %h expected %h",
                   j.ctx,
                   j.desc_idx,
                   ma + i,
                   mem_read(
                       ma + i
                   ),
                   exp_mem[ma+i]
                   ));
            end
          end else if (spad[(sa+i)%SpadBytes] !== exp_spad[(sa+i)%SpadBytes]) begin
            fail($sformatf(
                 "ctx %0d desc %0d load spad %h: got %h expected %h",
                 j.ctx,
                 j.desc_idx,
                 (sa + i) % SpadBytes,
                 spad[(sa+i)%SpadBytes],
                 exp_spad[(sa+i)%SpadBytes]
                 ));
          end
        end
      end
    end
  endtask

  // Random load or store of context c. Offsets walk every value mod 64.
  task automatic make_job(input int c, input bit store, input int max_row, input int max_rows,
                          input int max_planes, output scn_dma_cmd_t j, input int fixed_row = 0);
    int unsigned span;
    bit as_store;
    j = '0;
    j.ctx = CtxW'(c);
    j.epoch = fault_all_epoch[c];
    j.high_prio = host_all_ctx_cfg[c].high_prio;
    j.store = store;
    j.desc_idx = RingIdxW'(next_desc[c]);
    next_desc[c] = (next_desc[c] + 1) % 4096;
    j.row_bytes = 20'((fixed_row > 0) ? fixed_row : $urandom_range(max_row, 1));
    j.rows = 16'((fixed_row > 0) ? max_rows : $urandom_range(max_rows, 1));
    j.planes = 16'((fixed_row > 0) ? max_planes : $urandom_range(max_planes, 1));
    j.mem_row_stride = j.row_bytes + $urandom_range(300);
    j.mem_plane_stride = j.mem_row_stride * j.rows + $urandom_range(500);
    j.spad_row_stride = SpadAddrW'(ceil16(j.row_bytes) + 16 * $urandom_range(2));
    j.spad_plane_stride = SpadAddrW'(j.spad_row_stride * j.rows + 16 * $urandom_range(2));
    span = (j.planes - 1) * j.spad_plane_stride + (j.rows - 1) * j.spad_row_stride +
        ceil16(j.row_bytes);
    // A load that does not fit the free load area runs as a store instead
    as_store = store || (fixed_row == 0 && spad_load_alloc[c] + span > StoreSrcOffset);
    j.store = as_store;
    if (as_store) begin
      j.spad_addr = SpadAddrW'(c * CtxSpadBytes + StoreSrcOffset +
                               16 * $urandom_range((CtxSpadBytes - StoreSrcOffset - span) / 16));
      store_alloc[c] = (store_alloc[c] + 64 + 4096 * $urandom_range(1)) & ~64'h3F;
      j.mem_addr = MemAddrW'(CtxMemBase + c * CtxMemSpan + StoreDstBase + store_alloc[c] +
                            (offset_walk % 64));
      store_alloc[c] += 64 + longint'(j.planes) * j.mem_plane_stride;
    end else begin
      if (spad_load_alloc[c] + span > StoreSrcOffset) fail("load area exhausted");
      j.spad_addr = SpadAddrW'(c * CtxSpadBytes + spad_load_alloc[c]);
      spad_load_alloc[c] += ceil16(span) + 16 * $urandom_range(3);
      j.mem_addr = MemAddrW
          '(CtxMemBase + c * CtxMemSpan + $urandom_range(LoadSrcSpan / 2) + (offset_walk % 64));
      j.mem_addr[5:0] = 6'(offset_walk % 64);
    end
    offset_walk += 1;
  endtask

  task automatic submit(input scn_dma_cmd_t j, input bit expect_fault);
    job_t rec;
    rec.cmd = j;
    rec.expect_fault = expect_fault;
    rec.done = 0;
    rec.faulted = 0;
    jobs[job_key(j.ctx, j.desc_idx)] = rec;
    job_q[j.ctx].push_back(j);
    jobs_open++;
  endtask

  // --------------------------------------------------------------------------
  // Command processor model
  // --------------------------------------------------------------------------
  int job_rr = 0;
  always @(posedge clk) begin
    if (!rst_n) begin
      cmd_dma_job_valid <= 1'b0;
    end else begin
      if (cmd_dma_job_valid && cmd_dma_job_ready) begin
        cmd_dma_job_valid <= 1'b0;
      end
      if (!(cmd_dma_job_valid && !cmd_dma_job_ready)) begin
        for (int k = 0; k < NUM_CTX; k++) begin
          int c;
          c = (job_rr + k) % NUM_CTX;
          if (!(cmd_dma_job_valid && cmd_dma_job_ready) && job_q[c].size() > 0 &&
              dma_cmd_slot_free[c] && !fault_all_stop[c] &&
              !(cmd_dma_job_valid && cmd_dma_job.ctx == CtxW'(c))) begin
            scn_dma_cmd_t j;
            j = job_q[c].pop_front();
            j.epoch = fault_all_epoch[c];
            // Data of a load source or store source is snapshotted at dispatch
            model_job(j);
            cmd_dma_job <= j;
            cmd_dma_job_valid <= 1'b1;
            job_rr = c + 1;
            break;
          end
        end
      end
    end
  end

  // Done port. A done may still leave in the first cycle of a stop.
  logic [NUM_CTX-1:0] stop_prev;
  always @(posedge clk) stop_prev <= fault_all_stop;

  always @(posedge clk) begin
    if (rst_n && dma_cmd_done_valid) begin
      int key;
      key = job_key(dma_cmd_done.ctx, dma_cmd_done.desc_idx);
      if (!jobs.exists(key)) fail("done for an unknown job");
      if (jobs[key].done) fail("done reported twice");
      if (jobs[key].expect_fault || stop_prev[dma_cmd_done.ctx]) begin
        fail($sformatf(
             "done for faulted job ctx %0d desc %0d", dma_cmd_done.ctx, dma_cmd_done.desc_idx));
      end
      check_job(jobs[key].cmd);
      if (!jobs[key].cmd.store) begin
        load_bytes_ctx[dma_cmd_done.ctx] += longint'(jobs[key].cmd.row_bytes) *
            jobs[key].cmd.rows * jobs[key].cmd.planes;
      end
      jobs[key].done = 1;
      jobs_open--;
      dones++;
    end
  end

  // --------------------------------------------------------------------------
  // Descriptor fetches
  // --------------------------------------------------------------------------
  longint unsigned fetch_expect[NUM_CTX][$];
  bit fetch_last_expect[NUM_CTX][$];
  scn_fetch_req_t fetch_pending[$];
  int fetch_beats_seen;
  bit fetch_error_ok[NUM_CTX];

  always @(posedge clk) begin
    if (!rst_n) begin
      cmd_dma_fetch_valid <= 1'b0;
    end else begin
      if (cmd_dma_fetch_valid && cmd_dma_fetch_ready) cmd_dma_fetch_valid <= 1'b0;
      if (!(cmd_dma_fetch_valid && !cmd_dma_fetch_ready) && fetch_pending.size() > 0 &&
          !fault_all_stop[fetch_pending[0].ctx]) begin
        scn_fetch_req_t f;
        f = fetch_pending.pop_front();
        for (int i = 0; i < f.beats; i++) begin
          fetch_expect[f.ctx].push_back(f.addr + 64 * i);
          fetch_last_expect[f.ctx].push_back(i == f.beats - 1);
        end
        cmd_dma_fetch <= f;
        cmd_dma_fetch_valid <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && dma_cmd_fetch_valid) begin
      longint unsigned a;
      int c;
      c = dma_cmd_fetch.ctx;
      if (fetch_expect[c].size() == 0) fail("unexpected fetch beat");
      a = fetch_expect[c].pop_front();
      if (dma_cmd_fetch.last != fetch_last_expect[c].pop_front()) fail("fetch last flag");
      if (dma_cmd_fetch.error && !fetch_error_ok[c]) fail("fetch error flag");
      for (int k = 0; k < 64 && !dma_cmd_fetch.error; k++) begin
        if (dma_cmd_fetch.data[k*8+:8] !== mem_read(a + k)) fail($sformatf("fetch data at %h", a));
      end
      fetch_beats_seen++;
      fetch_beats_ctx[c]++;
    end
  end

  task automatic add_fetch(input int c, input int beats, input int unsigned offset);
    scn_fetch_req_t f;
    f.ctx   = CtxW'(c);
    f.addr  = MemAddrW'(CtxMemBase + c * CtxMemSpan + RingBase + 64 * offset);
    f.beats = 5'(beats);
    fetch_pending.push_back(f);
  endtask

  // --------------------------------------------------------------------------
  // Fault unit model
  // --------------------------------------------------------------------------
  scn_fault_t faults[$];
  longint unsigned stop_since[NUM_CTX];
  bit auto_release = 1;
  int clears_done[NUM_CTX];

  always @(posedge clk) begin
    if (!rst_n) begin
      fault_all_stop  <= '0;
      fault_all_clear <= '0;
    end else begin
      fault_all_clear <= '0;
      if (dma_fault_valid) begin
        faults.push_back(dma_fault);
        if (dma_fault.unit != UNIT_DMA) fail("fault unit code");
        ctx_faulted[dma_fault.ctx] = 1;
        if (!fault_all_stop[dma_fault.ctx]) stop_since[dma_fault.ctx] = cycle;
        fault_all_stop[dma_fault.ctx] <= 1'b1;
      end
      for (int c = 0; c < NUM_CTX; c++) begin
        if (fault_all_stop[c] && auto_release) begin
          if (cycle - stop_since[c] > StopLimit) fail($sformatf("context %0d never drained", c));
          if (!dma_fault_busy[c] && cycle - stop_since[c] > 8 &&
              !(dma_fault_valid && dma_fault.ctx == CtxW'(c))) begin
            fault_all_clear[c] <= 1'b1;
            fault_all_stop[c]  <= 1'b0;
            fault_all_epoch[c] <= fault_all_epoch[c] + 1'b1;
            clears_done[c]++;
            job_q[c].delete();
            fetch_expect[c].delete();
            fetch_last_expect[c].delete();
          end
        end
      end
    end
  end

  task automatic stop_ctx(input int c);
    @(posedge clk);
    stop_since[c]  = cycle;
    ctx_faulted[c] = 1;
    fault_all_stop[c] <= 1'b1;
  endtask

  // --------------------------------------------------------------------------
  // Byte counters
  // --------------------------------------------------------------------------
  longint unsigned rd_bytes_ctr[NUM_CTX];
  longint unsigned wr_bytes_ctr[NUM_CTX];

  always @(posedge clk) begin
    if (rst_n) begin
      if (dma_fault_read_bytes_valid) begin
        if (dma_fault_read_bytes == 7'd0 || dma_fault_read_bytes > 7'd64) begin
          fail("read byte count outside 1 to 64");
        end
        rd_bytes_ctr[dma_fault_read_bytes_ctx] += dma_fault_read_bytes;
      end
      if (dma_fault_write_bytes_valid) begin
        wr_bytes_ctr[dma_fault_write_bytes_ctx] += dma_fault_write_bytes;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Reset checks
  // --------------------------------------------------------------------------
  // The first edge in reset applies the reset, so checks start one edge later
  bit reset_seen = 0;
  always @(posedge clk) begin
    reset_seen <= !rst_n;
    if (!rst_n && reset_seen) begin
      if (m_axi_arvalid || m_axi_awvalid || m_axi_wvalid || m_axi_rready || m_axi_bready ||
          cmd_dma_job_ready || cmd_dma_fetch_ready || dma_spad_rd_req_valid != '0 ||
          dma_spad_wr_req_valid != '0) begin
        fail("a valid or ready output is high in reset");
      end
    end
  end

  // --------------------------------------------------------------------------
  // Configuration
  // --------------------------------------------------------------------------
  task automatic config_default();
    host_all_glb_cfg = '0;
    host_all_glb_cfg.lp_read_tags = LpReadTagsReset;
    host_all_glb_cfg.lp_write_tags = LpWriteTagsReset;
    for (int c = 0; c < NUM_CTX; c++) begin
      longint unsigned base;
      host_all_ctx_cfg[c] = '0;
      host_all_ctx_cfg[c].enable = 1'b1;
      host_all_ctx_cfg[c].stream_id = 16'h100 + 16'(c * 17);
      host_all_ctx_cfg[c].tb_depth = 24'h4000;
      base = CtxMemBase + c * CtxMemSpan;
      host_all_ctx_cfg[c].window[0].read_en = 1'b1;
      host_all_ctx_cfg[c].window[0].base_page = PageW'(base >> 12);
      host_all_ctx_cfg[c].window[0].limit_page = PageW'((base + LoadSrcSpan - 1) >> 12);
      host_all_ctx_cfg[c].window[1].write_en = 1'b1;
      host_all_ctx_cfg[c].window[1].base_page = PageW'((base + StoreDstBase) >> 12);
      host_all_ctx_cfg[c].window[1].limit_page = PageW'((base + RingBase - 1) >> 12);
      host_all_ctx_cfg[c].window[2].read_en = 1'b1;
      host_all_ctx_cfg[c].window[2].base_page = PageW'((base + RingBase) >> 12);
      host_all_ctx_cfg[c].window[2].limit_page = PageW'((base + RingBase + 65535) >> 12);
      host_all_ctx_cfg[c].ring_base = MemAddrW'(base + RingBase);
      host_all_ctx_cfg[c].ring_log2 = 4'd12;
      stream_ctx[int'(host_all_ctx_cfg[c].stream_id)] = c;
    end
  endtask

  localparam int unsigned PageW = MemAddrW - 12;

  // --------------------------------------------------------------------------
  // Sequencing helpers
  // --------------------------------------------------------------------------
  task automatic wait_idle(input int limit);
    int n;
    n = 0;
    while (jobs_open_live() > 0 || fetch_open() > 0 || fetch_pending.size() > 0 ||
           dma_fault_busy != '0 || fault_all_stop != '0) begin
      @(posedge clk);
      n++;
      if (n > limit) begin
        foreach (jobs[k]) begin
          if (!jobs[k].done && !jobs[k].expect_fault) begin
            $display("open job ctx %0d desc %0d store %0d", k / 65536, k % 65536,
                     jobs[k].cmd.store);
          end
        end
        fail($sformatf(
             "no progress: %0d jobs open, busy %b, stop %b",
             jobs_open_live(),
             dma_fault_busy,
             fault_all_stop
             ));
      end
    end
    repeat (20) @(posedge clk);
  endtask

  function automatic int jobs_open_live();
    int n;
    n = 0;
    foreach (jobs[k]) begin
      if (!jobs[k].done && !jobs[k].expect_fault && !ctx_faulted[k/65536]) n++;
    end
    return n;
  endfunction

  function automatic int fetch_open();
    int n;
    n = 0;
    for (int c = 0; c < NUM_CTX; c++) if (!ctx_faulted[c]) n += fetch_expect[c].size();
    return n;
  endfunction

  // Loads write every scratchpad word once, and the load area is reused only
  // after everything before it has completed
  task automatic batch_end();
    batch_end_within(WatchdogCycles);
  endtask

  task automatic batch_end_within(input int limit);
    wait_idle(limit);
    check_single_writes();
    for (int w = 0; w < SpadBytes / 16; w++) spad_writes[w] = 0;
    for (int c = 0; c < NUM_CTX; c++) spad_load_alloc[c] = 0;
  endtask

  task automatic final_checks();
    // Every byte of every context that never faulted matches the model
    for (int c = 0; c < NUM_CTX; c++) begin
      if (ctx_faulted[c]) continue;
      for (int unsigned a = c * CtxSpadBytes; a < (c + 1) * CtxSpadBytes; a++) begin
        if (spad[a] !== exp_spad[a]) fail($sformatf("final spad byte %h of context %0d", a, c));
      end
    end
    foreach (exp_mem[a]) begin
      int c;
      c = int'((a - CtxMemBase) / CtxMemSpan);
      if (!ctx_faulted[c] && mem_read(a) !== exp_mem[a]) fail($sformatf("final memory byte %h", a));
    end
    foreach (jobs[k]) begin
      if (!jobs[k].done && !jobs[k].expect_fault && !ctx_faulted[k/65536]) fail("job never done");
    end
    for (int c = 0; c < NUM_CTX; c++) begin
      // A context counts the bytes that its loads and fetches use. A context
      // with a faulting job loses the rest of its bursts, so only the beat
      // bound holds there.
      bit partial;
      partial = ctx_faulted[c];
      foreach (jobs[k]) if (k / 65536 == c && jobs[k].expect_fault) partial = 1;
      if (partial) begin
        if (rd_bytes_ctr[c] > rd_beats_ctx[c] * 64) fail($sformatf("read byte counter ctx %0d", c));
      end else if (rd_bytes_ctr[c] != load_bytes_ctx[c] + fetch_beats_ctx[c] * 64) begin
        fail($sformatf("read byte counter ctx %0d: %0d, expected %0d loaded and %0d fetch beats", c,
                       rd_bytes_ctr[c], load_bytes_ctx[c], fetch_beats_ctx[c]));
      end
      if (wr_bytes_ctr[c] != wr_bytes_model_ctx[c])
        fail($sformatf("write byte counter ctx %0d", c));
    end
    if (w_gap_errors != 0) fail($sformatf("%0d gaps inside W bursts", w_gap_errors));
  endtask

  // Scratchpad words written by loads are written exactly once each
  task automatic check_single_writes();
    for (int w = 0; w < SpadBytes / 16; w++) begin
      if (spad_writes[w] > 1)
        fail($sformatf("scratchpad word %h written %0d times", w, spad_writes[w]));
    end
  endtask

  task automatic reset_dut(input int cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rd_q.delete();
    aw_q.delete();
    b_q.delete();
    for (int c = 0; c < NUM_CTX; c++) begin
      rd_out_ctx[c] = 0;
      wr_out_ctx[c] = 0;
    end
    rst_n <= 1'b1;
  endtask

  // --------------------------------------------------------------------------
  // Scenarios
  // --------------------------------------------------------------------------
  task automatic run_random(input int n_jobs, input int n_ctx, input int max_row);
    for (int i = 0; i < n_jobs; i++) begin
      scn_dma_cmd_t j;
      int c;
      c = $urandom_range(((n_ctx < NUM_CTX) ? n_ctx : NUM_CTX) - 1);
      make_job(c, chance(40), max_row, 3, 2, j);
      submit(j, 0);
      if (chance(20)) add_fetch(c, $urandom_range(16, 1), $urandom_range(200));
    end
  endtask

  task automatic scenario_basic();
    // Every memory offset mod 64, rows crossing 1 KiB and 4 KiB cuts
    for (int i = 0; i < 64; i++) begin
      scn_dma_cmd_t j;
      make_job(i % SpreadCtx, 0, 5000, 1, 1, j, 5000 - 37 * i);
      submit(j, 0);
    end
    add_fetch(0, 16, 60);
    add_fetch(1, 7, 3);
    batch_end();
    for (int b = 0; b < 3; b++) begin
      run_random(40, 4, 2500);
      batch_end();
    end
  endtask

  task automatic scenario_window();
    scn_dma_cmd_t j;
    run_random(20, 3, 2000);
    batch_end();
    // A load whose second row leaves the read window of context 1
    make_job(1, 0, 500, 3, 1, j, 500);
    j.mem_addr = MemAddrW'(CtxMemBase + CtxMemSpan + LoadSrcSpan - 1500 + 7);
    j.mem_row_stride = 1200;
    submit(j, 1);
    wait_idle(WatchdogCycles);
    check_fault(1, FAULT_WINDOW, CtxMemBase + CtxMemSpan + LoadSrcSpan);
    // A fetch outside every window of context 2, or of context 0 with two
    begin
      scn_fetch_req_t f;
      f.ctx   = CtxW'(2 % NUM_CTX);
      f.addr  = MemAddrW'(CtxMemBase + (2 % NUM_CTX) * CtxMemSpan + StoreDstBase);
      f.beats = 5'd4;
      fetch_pending.push_back(f);
    end
    wait_fault(2 % NUM_CTX);
    run_random(10, 4, 1000);
    batch_end();
  endtask

  // A scenario that needs more contexts than the engine has cannot run
  task automatic need_ctx(input int unsigned n);
    if (NUM_CTX < n) begin
      fail($sformatf("test %s needs %0d contexts, the engine has %0d", test_name, n, NUM_CTX));
    end
  endtask

  task automatic wait_fault(input int c);
    int n;
    n = 0;
    while (!ctx_faulted[c]) begin
      @(posedge clk);
      n++;
      if (n > 20000) fail("expected fault never reported");
    end
  endtask

  task automatic check_fault(input int c, input scn_fault_cause_e cause,
                             input longint unsigned addr);
    bit seen;
    seen = 0;
    foreach (faults[i]) begin
      if (faults[i].ctx == CtxW'(c) && faults[i].cause == cause) begin
        if (cause == FAULT_WINDOW && faults[i].addr != addr) begin
          fail($sformatf("window fault address %h, expected %h", faults[i].addr, addr));
        end
        seen = 1;
      end
    end
    if (!seen) fail($sformatf("no fault of cause %0d for context %0d", cause, c));
  endtask

  function automatic longint unsigned ring_addr(input int c, input int index);
    return CtxMemBase + c * CtxMemSpan + RingBase + 64 * index;
  endfunction

  task automatic check_fault_desc(input int c, input scn_fault_cause_e cause, input int index);
    bit seen;
    seen = 0;
    foreach (faults[i]) begin
      if (faults[i].ctx == CtxW'(c) && faults[i].cause == cause) begin
        if (faults[i].desc_idx != RingIdxW'(index)) begin
          fail($sformatf("context %0d fault cause %0d descriptor index %0d, expected %0d", c,
                         cause, faults[i].desc_idx, index));
        end
        seen = 1;
      end
    end
    if (!seen) fail($sformatf("no fault of cause %0d for context %0d", cause, c));
  endtask

  task automatic scenario_fetch_fault();
    scn_fetch_req_t f;
    // SLVERR on the third beat of the second burst of a fetch split at a page
    need_ctx(5);
    run_random(20, 2, 2000);
    fetch_error_ok[3] = 1;
    err_lo.push_back(ring_addr(3, 66));
    err_hi.push_back(ring_addr(3, 66));
    err_resp.push_back(2'b10);
    add_fetch(3, 8, 60);
    wait_fault(3);
    // DECERR on the first beat of a fetch
    fetch_error_ok[4] = 1;
    err_lo.push_back(ring_addr(4, 10));
    err_hi.push_back(ring_addr(4, 10));
    err_resp.push_back(2'b11);
    add_fetch(4, 5, 10);
    wait_fault(4);
    // A ring index past the read window of the ring
    f.ctx   = 3'd2;
    f.addr  = MemAddrW'(ring_addr(2, 2000));
    f.beats = 5'd4;
    fetch_pending.push_back(f);
    wait_fault(2);
    batch_end();
    check_fault_desc(3, FAULT_SLVERR, 66);
    check_fault_desc(4, FAULT_DECERR, 10);
    check_fault_desc(2, FAULT_WINDOW, 2000);
    check_fault(2, FAULT_WINDOW, ring_addr(2, 2000));
    run_random(10, 2, 1000);
    batch_end();
  endtask

  task automatic scenario_buserr();
    scn_dma_cmd_t j;
    longint unsigned bad;
    // Context 1 loads through an SLVERR beat while 0 and 2 keep loading
    run_random(30, 3, 3000);
    make_job(1, 0, 4000, 1, 1, j, 4000);
    bad = j.mem_addr + 2100;
    err_lo.push_back(bad);
    err_hi.push_back(bad);
    err_resp.push_back(2'b10);
    submit(j, 1);
    run_random(20, 3, 2000);
    wait_idle(WatchdogCycles);
    check_fault(1, FAULT_SLVERR, 0);
    foreach (faults[i]) begin
      if (faults[i].ctx == 3'd1 && faults[i].cause == FAULT_SLVERR &&
          !(faults[i].addr <= bad && bad - faults[i].addr < 1024)) begin
        fail("SLVERR fault address is not its burst");
      end
    end
    // A store of context 2, or of context 0 with two, that gets DECERR
    batch_end();
    make_job(2 % NUM_CTX, 1, 800, 1, 1, j, 800);
    err_lo.push_back(j.mem_addr);
    err_hi.push_back(j.mem_addr);
    err_resp.push_back(2'b11);
    submit(j, 1);
    run_random(20, 4, 2000);
    batch_end();
    check_fault(2 % NUM_CTX, FAULT_DECERR, 0);
  endtask

  // Both paths offer a bus error report in one cycle
  int unsigned berr_meets = 0;

  always @(posedge clk) begin
    if (rst_n && u_dut.rd_fault_pending && u_dut.wr_fault_valid) berr_meets++;
  end

  task automatic scenario_buserr_both();
    scn_dma_cmd_t j;
    int unsigned first;
    int unsigned load_ctx[2] = '{1, 3};
    int unsigned store_ctx[2] = '{2, 4};
    scn_fault_cause_e cause[2] = '{FAULT_SLVERR, FAULT_DECERR};
    // Loads and stores of four contexts meet bus errors together while
    // context 0 keeps running, and each faulting context must report its own
    need_ctx(5);
    pair_errors = 1;
    for (int round = 0; round < 16; round++) begin
      first = faults.size();
      run_random(6, 1, 2000);
      for (int k = 0; k < 2; k++) begin
        make_job(int'(load_ctx[k]), 0, 2048, 2, 1, j, 2048);
        err_lo.push_back(j.mem_addr + 64 * $urandom_range(8));
        err_hi.push_back(j.mem_addr + 8192);
        err_resp.push_back((cause[k] == FAULT_SLVERR) ? 2'b10 : 2'b11);
        submit(j, 1);
        make_job(int'(store_ctx[k]), 1, 2048, 2, 1, j, 2048);
        err_lo.push_back(j.mem_addr + 64 * $urandom_range(8));
        err_hi.push_back(j.mem_addr + 8192);
        err_resp.push_back((cause[1-k] == FAULT_SLVERR) ? 2'b10 : 2'b11);
        submit(j, 1);
      end
      batch_end();
      for (int k = 0; k < 2; k++) begin
        bit load_seen;
        bit store_seen;
        load_seen  = 0;
        store_seen = 0;
        for (int unsigned i = first; i < faults.size(); i++) begin
          if (faults[i].ctx == CtxW'(load_ctx[k]) && faults[i].cause == cause[k]) load_seen = 1;
          if (faults[i].ctx == CtxW'(store_ctx[k]) && faults[i].cause == cause[1-k]) begin
            store_seen = 1;
          end
          if (faults[i].ctx == '0) fail("bus error reported for context 0");
        end
        if (!load_seen) fail($sformatf("round %0d: no load fault of context %0d", round,
                                       load_ctx[k]));
        if (!store_seen) fail($sformatf("round %0d: no store fault of context %0d", round,
                                        store_ctx[k]));
      end
    end
    pair_errors = 0;
    $display("read and write bus errors offered together in %0d cycles", berr_meets);
    if (berr_meets == 0) fail("read and write bus errors never met");
  endtask

  task automatic scenario_stop();
    scn_dma_cmd_t j;
    // Stop context 1 in the middle of unaligned loads, then run it again
    for (int i = 0; i < 6; i++) begin
      make_job(1, 0, 3000, 2, 2, j, 3001 + i);
      submit(j, 0);
    end
    run_random(30, 1, 3000);
    for (int i = 0; i < 10; i++) begin
      make_job(2 % NUM_CTX, chance(50), 3000, 2, 2, j);
      submit(j, 0);
    end
    repeat (300) @(posedge clk);
    stop_ctx(1);
    wait_idle(WatchdogCycles);
    if (clears_done[1] == 0) fail("context 1 was never cleared");
    foreach (jobs[k]) if (k / 65536 == 1 && !jobs[k].done) jobs[k].expect_fault = 1;
    ctx_faulted[1] = 0;
    for (int w = 0; w < SpadBytes / 16; w++) spad_writes[w] = 0;
    for (int c = 0; c < NUM_CTX; c++) spad_load_alloc[c] = 0;
    for (int unsigned a = CtxSpadBytes; a < 2 * CtxSpadBytes; a++) exp_spad[a] = spad[a];
    for (int i = 0; i < 8; i++) begin
      make_job(1, chance(50), 3000, 2, 2, j);
      submit(j, 0);
    end
    batch_end();
  endtask

  task automatic scenario_tbkt();
    scn_dma_cmd_t j;
    longint unsigned t0, t1, bytes0;
    int rate;
    // Context 0 at 4 bytes per cycle with a 4 KiB bucket beside an unlimited context 1
    rate = 16'h0400;
    host_all_ctx_cfg[0].tb_rate = 16'(rate);
    host_all_ctx_cfg[0].tb_depth = 24'd4096;
    rd_lat_max = 20;
    for (int i = 0; i < 12; i++) begin
      make_job(0, 0, 4000, 2, 1, j, 3900);
      submit(j, 0);
      make_job(1, chance(50), 4000, 2, 1, j);
      submit(j, 0);
    end
    repeat (200) @(posedge clk);
    t0 = cycle;
    bytes0 = ar_bytes_ctx[0];
    repeat (6000) @(posedge clk);
    t1 = cycle;
    begin
      longint unsigned moved, allowed, floor;
      moved   = ar_bytes_ctx[0] - bytes0;
      allowed = 4096 + 1024 + (t1 - t0) * 4;
      floor   = (t1 - t0) * 4 - 4096 - 1024;
      $display("token bucket: %0d bytes in %0d cycles (limit %0d)", moved, t1 - t0, allowed);
      if (moved > allowed) fail("token bucket lets too much through");
      if (moved < floor) fail("token bucket too slow");
    end
    batch_end();
    host_all_ctx_cfg[0].tb_rate = '0;
  endtask

  // --------------------------------------------------------------------------
  // Bucket at the port
  // --------------------------------------------------------------------------
  // The bucket of one watched context, charged in the first cycle of each of
  // its AR and AW, and every address of the context in order
  bit watch_on = 0;
  int watch_ctx = 0;
  longint watch_content;
  longint watch_depth;
  longint watch_rate;
  longint unsigned watch_cycle[$];
  int unsigned watch_bytes[$];
  bit ar_held = 0;
  bit aw_held = 0;

  task automatic watch_bucket(input int c, input int rate, input int depth);
    host_all_ctx_cfg[c].tb_rate  = 16'(rate);
    host_all_ctx_cfg[c].tb_depth = 24'(depth);
    @(posedge clk);
    watch_ctx     = c;
    watch_rate    = rate;
    watch_depth   = longint'(depth) * 256;
    watch_content = watch_depth;
    watch_cycle.delete();
    watch_bytes.delete();
    watch_on = 1;
  endtask

  task automatic watch_charge(input string kind, input int bytes);
    if (watch_content < 0) begin
      fail($sformatf("%s of %0d bytes while the bucket of context %0d holds %0.1f bytes", kind,
                     bytes, watch_ctx, real'(watch_content) / 256.0));
    end
    watch_content -= longint'(bytes) * 256;
    watch_cycle.push_back(cycle);
    watch_bytes.push_back(bytes);
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_held = 0;
      aw_held = 0;
    end else begin
      if (watch_on) begin
        watch_content += watch_rate;
        if (watch_content > watch_depth) watch_content = watch_depth;
        if (m_axi_arvalid && !ar_held && ctx_of_user(m_axi_aruser) == watch_ctx) begin
          watch_charge("AR", 64 * (int'(m_axi_arlen) + 1));
        end
        if (m_axi_awvalid && !aw_held && ctx_of_user(m_axi_awuser) == watch_ctx) begin
          watch_charge("AW", 64 * (int'(m_axi_awlen) + 1));
        end
      end
      ar_held = m_axi_arvalid && !m_axi_arready;
      aw_held = m_axi_awvalid && !m_axi_awready;
    end
  end

  // Every interval from one address to a later one, both included
  task automatic check_watch_bound();
    longint worst;
    worst = -(64'sd1 << 40);
    for (int i = 0; i < watch_cycle.size(); i++) begin
      longint unsigned bytes;
      bytes = 0;
      for (int k = i; k < watch_cycle.size(); k++) begin
        longint unsigned span;
        longint limit;
        bytes += watch_bytes[k];
        span  = watch_cycle[k] - watch_cycle[i] + 1;
        limit = (watch_depth + longint'(span) * watch_rate) / 256 + 1024;
        if (longint'(bytes) - limit > worst) worst = longint'(bytes) - limit;
        if (longint'(bytes) > limit) begin
          fail($sformatf("context %0d issued %0d bytes in %0d cycles from cycle %0d, bound %0d",
                         watch_ctx, bytes, span, watch_cycle[i], limit));
        end
      end
    end
    $display("bucket rate %0d depth %0d: %0d addresses, worst interval %0d bytes under the bound",
             watch_rate, watch_depth / 256, watch_cycle.size(), -worst);
    if (watch_cycle.size() < 20) fail("too few addresses under the bucket");
  endtask

  // A limited context stores and then loads, so its write addresses and the
  // first read addresses after them meet in the bucket, beside an unlimited
  // context that shares the write buffers
  task automatic scenario_tbkt_mix();
    scn_dma_cmd_t j;
    int rates[3] = '{5899, 16'h0800, 16'h1800};
    int depths[3] = '{3205, 2048, 4096};
    rd_lat_min = 2;
    rd_lat_max = 12;
    wr_lat_min = 2;
    wr_lat_max = 12;
    for (int round = 0; round < 3; round++) begin
      watch_bucket(0, rates[round], depths[round]);
      make_job(0, 1, 16000, 1, 1, j, 16000);
      submit(j, 0);
      make_job(0, 0, 16000, 1, 1, j, 16000);
      submit(j, 0);
      for (int i = 0; i < 6; i++) begin
        make_job(1, chance(70), 3000, 2, 1, j);
        submit(j, 0);
      end
      batch_end();
      watch_on = 0;
      check_watch_bound();
    end
    host_all_ctx_cfg[0].tb_rate = '0;
  endtask

  // A limited context has stores in the write buffers when its bucket is
  // cut below them, while an unlimited context stores beside it. After the
  // cut the limited context gets 4/256 bytes per cycle, so its next burst
  // after the one that empties the bucket waits about 960 x 64 = 61,440
  // cycles for tokens. The other context must not wait with it.
  task automatic scenario_tbkt_cut();
    localparam int unsigned WPace = 10;
    localparam int unsigned StoreBytes = 16000;
    localparam int unsigned CutDepth = 64;
    localparam int unsigned CutRate = 4;
    localparam int unsigned Slack = 1000;
    scn_dma_cmd_t store0;
    scn_dma_cmd_t store1;
    int key0;
    int key1;
    int unsigned aw0_base;
    int unsigned aw0_at_cut;
    int unsigned beats1;
    longint unsigned cut_cycle;
    longint unsigned beats0_at_cut;
    longint unsigned limit;
    longint unsigned waited;

    w_ready_every = WPace;
    wr_lat_min = 2;
    wr_lat_max = 20;
    watch_bucket(0, 16'h4000, 16384);

    // Context 0 stores, context 1 follows after its second write address
    aw0_base = aw_count_ctx[0];
    make_job(0, 1, StoreBytes, 1, 1, store0, StoreBytes);
    submit(store0, 0);
    key0 = job_key(0, store0.desc_idx);
    waited = 0;
    while (aw_count_ctx[0] < aw0_base + 2) begin
      @(posedge clk);
      if (++waited > 20000) fail("context 0 never issued two write addresses");
    end
    repeat ($urandom_range(200, 20)) @(posedge clk);
    make_job(1, 1, StoreBytes, 1, 1, store1, StoreBytes);
    submit(store1, 0);
    key1 = job_key(1, store1.desc_idx);
    beats1 = (int'(store1.mem_addr[5:0]) + StoreBytes + 63) / 64;
    while (job_q[1].size() > 0 || cmd_dma_job_valid) @(posedge clk);

    // Cut the bucket of context 0, and its model at the port with it
    @(posedge clk);
    host_all_ctx_cfg[0].tb_depth = 24'(CutDepth);
    host_all_ctx_cfg[0].tb_rate = 16'(CutRate);
    watch_depth = longint'(CutDepth) * 256;
    watch_rate = CutRate;
    if (watch_content > watch_depth) watch_content = watch_depth;
    cut_cycle = cycle;
    beats0_at_cut = w_beats_ctx[0];
    aw0_at_cut = aw_count_ctx[0];

    // W takes one beat every WPace cycles. Context 1 must be done within
    // twice the W time of its own beats and of the context 0 beats sent in
    // the same window, plus Slack cycles for reads, addresses and responses.
    forever begin
      limit = 2 * WPace * (beats1 + (w_beats_ctx[0] - beats0_at_cut)) + Slack;
      if (jobs[key1].done) break;
      if (cycle - cut_cycle > limit) begin
        fail($sformatf("context 1 store not done %0d cycles after the cut (%0d of %0d beats)",
                       cycle - cut_cycle, w_beats_ctx[1], beats1));
      end
      @(posedge clk);
    end
    $display("bucket cut: context 1 done after %0d cycles (limit %0d), context 0 sent %0d addresses",
             cycle - cut_cycle, limit, aw_count_ctx[0] - aw0_at_cut);

    // Context 0 is still waiting for tokens, and the bucket model at the
    // port has checked each of its addresses
    if (jobs[key0].done) fail("context 0 finished its store against a cut bucket");
    if (watch_content >= 0) fail("context 0 never emptied its cut bucket");

    watch_on = 0;
    host_all_ctx_cfg[0].tb_rate = '0;
    host_all_ctx_cfg[0].tb_depth = 24'h4000;
    batch_end();
    w_ready_every = 0;
  endtask

  task automatic scenario_lpcap();
    scn_dma_cmd_t j;
    // Context 0 is high priority; 1 to 3 are low and limited to 6 reads and 2
    // writes, or fewer when the engine has fewer tags
    host_all_ctx_cfg[0].high_prio = 1'b1;
    host_all_glb_cfg.lp_read_tags = 6'(LowReadCap);
    host_all_glb_cfg.lp_write_tags = 5'(LowWriteCap);
    rd_lat_min = 100;
    rd_lat_max = 200;
    wr_lat_min = 100;
    wr_lat_max = 200;
    for (int i = 0; i < 30; i++) begin
      make_job(1 + i % LowCtx, chance(40), 4000, 2, 1, j);
      submit(j, 0);
    end
    for (int i = 0; i < 10; i++) begin
      make_job(0, chance(40), 4000, 2, 1, j);
      submit(j, 0);
    end
    batch_end();
    $display("low class peaks: %0d reads, %0d writes", rd_out_low_max, wr_out_low_max);
    if (rd_out_low_max != LowReadCap) fail("low-class read cap never reached");
    host_all_ctx_cfg[0].high_prio  = 1'b0;
    host_all_glb_cfg.lp_read_tags  = LpReadTagsReset;
    host_all_glb_cfg.lp_write_tags = LpWriteTagsReset;
  endtask

  // Loads 5 bytes past a 64-byte boundary leave a tail seam at every 1 KiB
  // cut, and the burst before each cut must not hold a low-class read slot
  // until the next burst's first beat. One low context under a cap of one
  // read, then every low context under a cap of one read each.
  task automatic scenario_lpseam();
    scn_dma_cmd_t j;
    host_all_ctx_cfg[0].high_prio = 1'b1;
    rd_lat_min = 60;
    rd_lat_max = 60;
    for (int round = 0; round < 2; round++) begin
      int unsigned low_ctx;
      low_ctx = (round == 0) ? 1 : LowCtx;
      host_all_glb_cfg.lp_read_tags = 6'(low_ctx);
      for (int c = 1; c <= int'(low_ctx); c++) begin
        for (int i = 0; i < 3; i++) begin
          make_job(c, 0, 2000, 1, 1, j, 2000);
          j.mem_addr[5:0] = 6'd5;
          submit(j, 0);
        end
      end
      batch_end_within(20000);
    end
    $display("low class peak: %0d reads", rd_out_low_max);
    host_all_ctx_cfg[0].high_prio = 1'b0;
    host_all_glb_cfg.lp_read_tags = LpReadTagsReset;
  endtask

  task automatic scenario_reset();
    scn_dma_cmd_t j;
    // Reset in mid-traffic, then a job in the first cycle after reset ends
    run_random(20, 4, 3000);
    repeat (400) @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    jobs.delete();
    for (int c = 0; c < NUM_CTX; c++) begin
      job_q[c].delete();
      fetch_expect[c].delete();
      fetch_last_expect[c].delete();
    end
    fetch_pending.delete();
    reset_dut(5);
    // The scratchpad and memory keep whatever landed before the reset
    for (int a = 0; a < SpadBytes; a++) exp_spad[a] = spad[a];
    foreach (exp_mem[a]) exp_mem[a] = mem_read(a);
    for (int c = 0; c < NUM_CTX; c++) begin
      rd_bytes_ctr[c] = 0;
      rd_beats_ctx[c] = 0;
      load_bytes_ctx[c] = 0;
      fetch_beats_ctx[c] = 0;
      wr_bytes_ctr[c] = 0;
      wr_bytes_model_ctx[c] = 0;
    end
    for (int w = 0; w < SpadBytes / 16; w++) spad_writes[w] = 0;
    make_job(3 % NUM_CTX, 0, 2000, 2, 1, j);
    j.epoch = fault_all_epoch[3%NUM_CTX];
    model_job(j);
    begin
      job_t rec;
      rec.cmd = j;
      rec.expect_fault = 0;
      rec.done = 0;
      rec.faulted = 0;
      jobs[job_key(j.ctx, j.desc_idx)] = rec;
    end
    force cmd_dma_job_valid = 1'b1;
    force cmd_dma_job = j;
    begin
      int n;
      n = 0;
      @(negedge clk);
      while (!cmd_dma_job_ready) begin
        n++;
        if (n > 4) fail("job offered in the first cycle after reset is not taken");
        @(negedge clk);
      end
      // Release after the accepting edge, away from the flops' own edge
      @(posedge clk);
      @(negedge clk);
    end
    release cmd_dma_job_valid;
    release cmd_dma_job;
    cmd_dma_job_valid = 1'b0;
    for (int c = 0; c < NUM_CTX; c++) spad_load_alloc[c] = 64 * 1024;
    run_random(20, 4, 2000);
    batch_end();
  endtask

  // --------------------------------------------------------------------------
  // Main
  // --------------------------------------------------------------------------
  initial begin
    rst_n = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int a = 0; a < SpadBytes; a++) begin
      spad[a] = spad_pattern(a);
      exp_spad[a] = spad[a];
    end
    for (int c = 0; c < NUM_CTX; c++) fault_all_epoch[c] = '0;
    config_default();
    cmd_dma_job_valid = 1'b0;
    cmd_dma_fetch_valid = 1'b0;
    m_axi_rvalid = 1'b0;
    m_axi_bvalid = 1'b0;
    reset_dut(4);
    @(posedge clk);
    case (test_name)
      "basic":  scenario_basic();
      "window": scenario_window();
      "buserr": scenario_buserr();
      "fetch_fault": scenario_fetch_fault();
      "buserr_both": scenario_buserr_both();
      "stop":   scenario_stop();
      "tbkt":   scenario_tbkt();
      "lpcap":  scenario_lpcap();
      "reset":  scenario_reset();
      "lpseam": scenario_lpseam();
      "tbkt_mix": scenario_tbkt_mix();
      "tbkt_cut": scenario_tbkt_cut();
      "all": begin
        scenario_basic();
        scenario_tbkt();
        scenario_lpcap();
        scenario_stop();
      end
      default:  fail({"unknown test ", test_name});
    endcase
    final_checks();
    $display("jobs done %0d, fetch beats %0d, faults %0d, cycles %0d", dones, fetch_beats_seen,
             faults.size(), cycle);
    if (dones == 0) fail("no job completed");
    $display("TEST %s PASS", TestName);
    $finish;
  end

  initial begin
    #(WatchdogCycles * 2 * 4);
    fail("watchdog");
  end

endmodule
