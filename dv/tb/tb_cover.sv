// ============================================================================
// tb_cover.sv
// Cover points of the top-level test plan
// ============================================================================

module tb_cover
  import tb_top_pkg::*;
#(
    parameter int unsigned HostAddrW = 16,
    parameter int unsigned IdW       = 5,
    parameter int unsigned AddrW     = 48,
    parameter int unsigned DataW     = 512,
    parameter int unsigned UserW     = 16
) (
    input logic            clk,
    input logic            rst_n,
    input longint unsigned cycle,

    // Host port
    input logic                 s_axil_awvalid,
    input logic                 s_axil_awready,
    input logic [HostAddrW-1:0] s_axil_awaddr,
    input logic                 s_axil_wvalid,
    input logic                 s_axil_wready,
    input logic [         31:0] s_axil_wdata,
    input logic                 s_axil_bvalid,
    input logic                 s_axil_bready,
    input logic [          1:0] s_axil_bresp,
    input logic                 s_axil_arvalid,
    input logic                 s_axil_arready,
    input logic [HostAddrW-1:0] s_axil_araddr,
    input logic                 s_axil_rvalid,
    input logic                 s_axil_rready,
    input logic [         31:0] s_axil_rdata,
    input logic [          1:0] s_axil_rresp,

    // Memory port
    input logic             m_axi_awvalid,
    input logic             m_axi_awready,
    input logic [  IdW-1:0] m_axi_awid,
    input logic [      7:0] m_axi_awlen,
    input logic [UserW-1:0] m_axi_awuser,
    input logic             m_axi_bvalid,
    input logic             m_axi_bready,
    input logic [  IdW-1:0] m_axi_bid,
    input logic [      1:0] m_axi_bresp,
    input logic             m_axi_arvalid,
    input logic             m_axi_arready,
    input logic [  IdW-1:0] m_axi_arid,
    input logic [AddrW-1:0] m_axi_araddr,
    input logic [      7:0] m_axi_arlen,
    input logic [UserW-1:0] m_axi_aruser,
    input logic             m_axi_rvalid,
    input logic             m_axi_rready,
    input logic [  IdW-1:0] m_axi_rid,
    input logic [DataW-1:0] m_axi_rdata,
    input logic [      1:0] m_axi_rresp,
    input logic             m_axi_rlast,

    input logic [NumLines-1:0] irq
);

  localparam int unsigned NumCtx = 8;
  localparam int unsigned DescBytes = 64;
  // A fault is recorded a few cycles before its interrupt rises, so the state
  // of the context is taken over the cycles before the rise
  localparam longint unsigned FaultLookback = 32;

  // Register offsets of the interface specification, section 5
  localparam int unsigned RegDoorbell = 'h000;
  localparam int unsigned RegRingBaseLo = 'h010;
  localparam int unsigned RegRingBaseHi = 'h014;
  localparam int unsigned RegRingSize = 'h018;
  localparam int unsigned RegStatus = 'h020;
  localparam int unsigned RegControl = 'h024;
  localparam int unsigned RegFaultCause = 'h030;
  localparam int unsigned RegCtxCtrl = 'h00;
  localparam int unsigned RegTbRate = 'h10;
  localparam int unsigned RegTbDepth = 'h14;
  localparam int unsigned StateFaulted = 3;

  typedef enum int unsigned {
    StateFetching,
    StateDmaOpen,
    StateTileInArray,
    StateSaving,
    StateRestoring,
    StateIdle
  } fault_state_e;

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------
  // Every point is one bit of point_q with its own cover property, so that
  // its count comes from the coverage database. Covergroups were not used,
  // because Verilator 5.052 leaves the bin counters of a covergroup that
  // is never sampled uninitialized, and they can read as large counts.
  localparam int unsigned PointPairingOut = 0;
  localparam int unsigned PointTileGemm = 42;
  localparam int unsigned PointTileConv = 43;
  localparam int unsigned PointTileAttn = 44;
  localparam int unsigned PointNanScale = 45;
  localparam int unsigned PointScaleSumOver = 46;
  localparam int unsigned PointScaleSumUnder = 47;
  localparam int unsigned PointKRagged = 48;
  localparam int unsigned PointConvKCut = 49;
  localparam int unsigned PointConvRowCut = 50;
  localparam int unsigned PointConvPadded = 51;
  localparam int unsigned PointOpcode = 52;
  localparam int unsigned PointFault = 59;
  localparam int unsigned PointPreempt = 84;
  localparam int unsigned PointDoorbell = 90;
  localparam int unsigned PointCtxReset = 92;
  localparam int unsigned PointResp = 96;
  localparam int unsigned PointBucket = 112;
  localparam int unsigned PointDoorbellFaulted = 114;
  localparam int unsigned NumPoints = 115;

  localparam int unsigned NumPairings = 7;
  localparam int unsigned NumOutFormats = 6;
  localparam int unsigned NumFaultStates = 5;

  bit   [NumPoints-1:0] point_pending;
  logic [NumPoints-1:0] point_q;

  initial begin
    point_pending = '0;
    point_q = '0;
  end

  function automatic void mark(input int unsigned point);
    point_pending[point] = 1'b1;
  endfunction

  // Fault causes 1, 3, 4, 5 and 6 in the order of the points
  function automatic int fault_cause_index(input int unsigned cause);
    case (cause)
      1: return 0;
      3: return 1;
      4: return 2;
      5: return 3;
      6: return 4;
      default: return -1;
    endcase
  endfunction

  // --------------------------------------------------------------------------
  // Context settings seen on the host port
  // --------------------------------------------------------------------------
  longint unsigned                 ring_base     [NumCtx];
  int unsigned                     ring_log2     [NumCtx];
  int                              ctx_of_user   [int unsigned];
  int unsigned                     bucket_rate   [NumCtx];
  longint                          bucket_depth  [NumCtx];
  // Bucket content in 1/256 bytes by the rule of interface section 6.12
  longint                          bucket_content[NumCtx];
  bit                              bucket_emptied[NumCtx];

  logic            [HostAddrW-1:0] host_aw_queue [     $];
  logic            [         31:0] host_w_queue  [     $];
  logic            [HostAddrW-1:0] host_ar_queue [     $];

  // --------------------------------------------------------------------------
  // Memory bursts per context
  // --------------------------------------------------------------------------
  typedef struct {
    int              ctx;
    bit              fetch;
    longint unsigned addr;
    bit              ends_ring;
    bit              from_base;
  } read_burst_t;

  read_burst_t                    read_bursts     [2**IdW];
  int                             write_ctx       [2**IdW];
  int unsigned                    fetches_open    [NumCtx];
  int unsigned                    reads_open      [NumCtx];
  int unsigned                    writes_open     [NumCtx];
  int unsigned                    end_bursts_open [NumCtx];
  int unsigned                    base_bursts_open[NumCtx];
  bit                             wrap_started    [NumCtx];
  longint unsigned                fetch_seen      [NumCtx];
  longint unsigned                dma_seen        [NumCtx];

  // Fault state at the last interrupt rise, sampled when its cause is read
  bit                             fault_pending   [NumCtx];
  // Only a context reset leaves FAULTED, so a STATUS read of FAULTED holds
  // until the next accepted reset request
  bit                             faulted_seen    [NumCtx];
  bit              [ StateIdle:0] fault_states    [NumCtx];
  logic            [NumLines-1:0] irq_q;

  longint unsigned                commit_seen = 0;
  longint unsigned                cancel_seen = 0;

  initial begin
    irq_q = '0;
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      ring_base[ctx]      = 0;
      ring_log2[ctx]      = 4;
      bucket_rate[ctx]    = 0;
      bucket_depth[ctx]   = 'h4000;
      bucket_content[ctx] = 'h4000 * 256;
      bucket_emptied[ctx] = 1'b0;
      fault_pending[ctx]  = 1'b0;
      faulted_seen[ctx]   = 1'b0;
      fault_states[ctx]   = '0;
      fetch_seen[ctx]     = 0;
      dma_seen[ctx]       = 0;
    end
    clear_bursts();
  end

  function automatic void clear_bursts();
    foreach (read_bursts[id])
    read_bursts[id] = '{ctx: -1, fetch: 1'b0, addr: 0, ends_ring: 1'b0, from_base: 1'b0};
    foreach (write_ctx[id]) write_ctx[id] = -1;
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      fetches_open[ctx]     = 0;
      reads_open[ctx]       = 0;
      writes_open[ctx]      = 0;
      end_bursts_open[ctx]  = 0;
      base_bursts_open[ctx] = 0;
      wrap_started[ctx]     = 1'b0;
    end
  endfunction

  function automatic int ring_ctx(input longint unsigned addr);
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      longint unsigned size;
      size = longint'(DescBytes) << ring_log2[ctx];
      if (ring_base[ctx] != 0 && addr >= ring_base[ctx] && addr < ring_base[ctx] + size) return ctx;
    end
    return -1;
  endfunction

  function automatic int user_ctx(input int unsigned user);
    return ctx_of_user.exists(user) ? ctx_of_user[user] : -1;
  endfunction

  // Whether the context's latest tile on the array timeline overlaps the
  // cycles from low to now
  function automatic bit tile_active_since(input int unsigned ctx, input longint unsigned low);
    for (int i = tb_tile_pkg::runs.size() - 1; i >= 0; i--) begin
      longint unsigned stop;
      if (tb_tile_pkg::runs[i].ctx != ctx) continue;
      stop = tb_tile_pkg::runs[i].start + longint'(tb_tile_pkg::runs[i].cycles);
      if (i + 1 < tb_tile_pkg::runs.size() && tb_tile_pkg::runs[i+1].start < stop) begin
        stop = tb_tile_pkg::runs[i+1].start;
      end
      return stop > low;
    end
    return 1'b0;
  endfunction

  function automatic bit recent(input longint unsigned seen);
    return seen != 0 && seen + FaultLookback >= cycle;
  endfunction

  // --------------------------------------------------------------------------
  // Host port
  // --------------------------------------------------------------------------
  task automatic host_written(input logic [HostAddrW-1:0] addr, input logic [31:0] data);
    int unsigned page;
    int unsigned offset;
    page   = int'(addr) >> 12;
    offset = int'(addr) & 'hFFF;

    // Context pages
    if (page >= 1 && page <= NumCtx) begin
      int unsigned ctx;
      ctx = page - 1;
      case (offset)
        RegRingBaseLo: ring_base[ctx] = {ring_base[ctx][63:32], data & 32'hFFFF_FFC0};
        RegRingBaseHi: ring_base[ctx] = {16'h0, data[15:0], ring_base[ctx][31:0]};
        RegRingSize:   ring_log2[ctx] = data[3:0] < 4 ? 4 : (data[3:0] > 12 ? 12 : int'(data[3:0]));
        RegDoorbell: begin
          if (faulted_seen[ctx]) mark(PointDoorbellFaulted);
          if (end_bursts_open[ctx] > 0) mark(PointDoorbell + 0);
          else if (wrap_started[ctx] && base_bursts_open[ctx] > 0) mark(PointDoorbell + 1);
        end
        RegControl:    if (data[0]) ctx_reset(ctx);
        default: ;
      endcase
    end

    // Context blocks of the manager page
    if (page == 0 && offset >= 'h100 && offset < 'h100 + NumCtx * 'h80) begin
      int unsigned ctx;
      int unsigned field;
      ctx   = (offset - 'h100) / 'h80;
      field = (offset - 'h100) % 'h80;
      case (field)
        RegCtxCtrl: if (data[16]) ctx_reset(ctx);
        // An unlimited bucket is taken as full when a rate is set
        RegTbRate: begin
          if (bucket_rate[ctx] == 0) bucket_content[ctx] = bucket_depth[ctx] * 256;
          bucket_rate[ctx] = int'(data[15:0]);
        end
        RegTbDepth: begin
          bucket_depth[ctx] = longint'(data[23:0]);
          if (bucket_rate[ctx] == 0 || bucket_content[ctx] > bucket_depth[ctx] * 256) begin
            bucket_content[ctx] = bucket_depth[ctx] * 256;
          end
        end
        default: ;
      endcase
    end
  endtask

  function automatic void ctx_reset(input int unsigned ctx);
    faulted_seen[ctx] = 1'b0;
    if (reads_open[ctx] > 0) mark(PointCtxReset + 0);
    if (writes_open[ctx] > 0) mark(PointCtxReset + 1);
    if (fetches_open[ctx] > 0) mark(PointCtxReset + 2);
    if (tile_active_since(ctx, cycle)) mark(PointCtxReset + 3);
  endfunction

  function automatic void host_read_done(input logic [HostAddrW-1:0] addr, input logic [31:0] data);
    int unsigned page;
    int unsigned ctx;
    page = int'(addr) >> 12;
    if (page < 1 || page > NumCtx) return;
    ctx = page - 1;
    if ((int'(addr) & 'hFFF) == RegStatus && int'(data[2:0]) == StateFaulted) begin
      faulted_seen[ctx] = 1'b1;
    end
    if ((int'(addr) & 'hFFF) != RegFaultCause) return;
    if (!fault_pending[ctx] || data[3:0] == 0) return;
    fault_pending[ctx] = 1'b0;
    if (fault_cause_index(int'(data[3:0])) < 0) return;
    for (int state = 0; state < StateIdle; state++) begin
      if (fault_states[ctx][state]) begin
        mark(PointFault + NumFaultStates * fault_cause_index(int'(data[3:0])) + state);
      end
    end
  endfunction

  function automatic void mark_opcode(input int unsigned opcode);
    if (opcode <= 6) mark(PointOpcode + opcode);
  endfunction

  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      if (s_axil_awvalid && s_axil_awready) host_aw_queue.push_back(s_axil_awaddr);
      if (s_axil_wvalid && s_axil_wready) host_w_queue.push_back(s_axil_wdata);
      if (s_axil_arvalid && s_axil_arready) host_ar_queue.push_back(s_axil_araddr);
      if (s_axil_bvalid && s_axil_bready && host_aw_queue.size() > 0 && host_w_queue.size() > 0) begin
        logic [HostAddrW-1:0] addr;
        logic [31:0] data;
        addr = host_aw_queue.pop_front();
        data = host_w_queue.pop_front();
        mark(PointResp + 12 + int'(s_axil_bresp));
        if (s_axil_bresp == RespOkay) host_written(addr, data);
      end
      if (s_axil_rvalid && s_axil_rready && host_ar_queue.size() > 0) begin
        logic [HostAddrW-1:0] addr;
        addr = host_ar_queue.pop_front();
        mark(PointResp + 8 + int'(s_axil_rresp));
        if (s_axil_rresp == RespOkay) host_read_done(addr, s_axil_rdata);
      end
    end else begin
      host_aw_queue.delete();
      host_w_queue.delete();
      host_ar_queue.delete();
      for (int ctx = 0; ctx < NumCtx; ctx++) faulted_seen[ctx] = 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Memory port
  // --------------------------------------------------------------------------
  function automatic void take_tokens(input int ctx, input logic [7:0] len);
    if (ctx < 0 || bucket_rate[ctx] == 0) return;
    bucket_content[ctx] -= 256 * 64 * (longint'(len) + 1);
    if (bucket_content[ctx] < 0 && !bucket_emptied[ctx]) begin
      bucket_emptied[ctx] = 1'b1;
      mark(PointBucket + 0);
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      clear_bursts();
    end else begin
      for (int ctx = 0; ctx < NumCtx; ctx++) begin
        if (bucket_rate[ctx] != 0) begin
          bucket_content[ctx] += longint'(bucket_rate[ctx]);
          if (bucket_content[ctx] >= bucket_depth[ctx] * 256) begin
            bucket_content[ctx] = bucket_depth[ctx] * 256;
            if (bucket_emptied[ctx]) mark(PointBucket + 1);
            bucket_emptied[ctx] = 1'b0;
          end
        end
      end

      // Read addresses: descriptor fetches fall inside a ring
      if (m_axi_arvalid && m_axi_arready) begin
        read_burst_t burst;
        longint unsigned addr;
        int ctx;
        addr  = 64'(m_axi_araddr);
        ctx   = ring_ctx(addr);
        burst = '{ctx: -1, fetch: 1'b0, addr: addr, ends_ring: 1'b0, from_base: 1'b0};
        if (ctx >= 0) begin
          longint unsigned ring_end;
          ring_end = ring_base[ctx] + (longint'(DescBytes) << ring_log2[ctx]);
          ctx_of_user[int'(m_axi_aruser)] = ctx;
          burst.ctx = ctx;
          burst.fetch = 1'b1;
          burst.ends_ring = addr + DescBytes * (longint'(m_axi_arlen) + 1) == ring_end;
          burst.from_base = addr == ring_base[ctx];
          fetches_open[ctx]++;
          if (burst.ends_ring) begin
            end_bursts_open[ctx]++;
            wrap_started[ctx] = 1'b1;
          end
          if (burst.from_base) base_bursts_open[ctx]++;
          fetch_seen[ctx] = cycle;
        end else begin
          burst.ctx = user_ctx(int'(m_axi_aruser));
          if (burst.ctx >= 0) begin
            reads_open[burst.ctx]++;
            dma_seen[burst.ctx] = cycle;
          end
        end
        read_bursts[m_axi_arid] = burst;
        take_tokens(burst.ctx, m_axi_arlen);
      end

      // Read data: each beat of a fetch is one descriptor
      if (m_axi_rvalid && m_axi_rready) begin
        read_burst_t burst;
        burst = read_bursts[m_axi_rid];
        mark(PointResp + 0 + int'(m_axi_rresp));
        if (burst.fetch && m_axi_rresp == RespOkay) mark_opcode(int'(m_axi_rdata[3:0]));
        if (burst.ctx >= 0) begin
          if (burst.fetch) fetch_seen[burst.ctx] = cycle;
          else dma_seen[burst.ctx] = cycle;
        end
        if (m_axi_rlast && burst.ctx >= 0) begin
          if (burst.fetch) begin
            if (fetches_open[burst.ctx] > 0) fetches_open[burst.ctx]--;
            if (burst.ends_ring && end_bursts_open[burst.ctx] > 0) end_bursts_open[burst.ctx]--;
            if (burst.from_base && base_bursts_open[burst.ctx] > 0) begin
              base_bursts_open[burst.ctx]--;
              wrap_started[burst.ctx] = 1'b0;
            end
          end else if (reads_open[burst.ctx] > 0) begin
            reads_open[burst.ctx]--;
          end
        end
      end

      if (m_axi_awvalid && m_axi_awready) begin
        int ctx;
        ctx = user_ctx(int'(m_axi_awuser));
        write_ctx[m_axi_awid] = ctx;
        if (ctx >= 0) begin
          writes_open[ctx]++;
          dma_seen[ctx] = cycle;
        end
        take_tokens(ctx, m_axi_awlen);
      end
      if (m_axi_bvalid && m_axi_bready) begin
        int ctx;
        ctx = write_ctx[m_axi_bid];
        mark(PointResp + 4 + int'(m_axi_bresp));
        if (ctx >= 0) begin
          dma_seen[ctx] = cycle;
          if (writes_open[ctx] > 0) writes_open[ctx]--;
        end
      end

      for (int ctx = 0; ctx < NumCtx; ctx++) begin
        if (fetches_open[ctx] > 0) fetch_seen[ctx] = cycle;
        if (reads_open[ctx] > 0 || writes_open[ctx] > 0) dma_seen[ctx] = cycle;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Interrupts: state of the context before the rise
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      if (irq[ctx] === 1'b1 && irq_q[ctx] !== 1'b1) begin
        longint unsigned low;
        bit [StateIdle:0] states;
        low                      = cycle > FaultLookback ? cycle - FaultLookback : 0;
        states                   = '0;
        states[StateFetching]    = recent(fetch_seen[ctx]);
        states[StateDmaOpen]     = recent(dma_seen[ctx]);
        states[StateTileInArray] = tile_active_since(ctx, low);
        states[StateSaving]      = recent(tb_tile_pkg::save_cycle[ctx]);
        states[StateRestoring]   = recent(tb_tile_pkg::restore_cycle[ctx]);
        states[StateIdle]        = states[StateRestoring:StateFetching] == '0;
        fault_states[ctx]        = states;
        fault_pending[ctx]       = 1'b1;
      end
    end
    irq_q <= irq;
  end

  // --------------------------------------------------------------------------
  // Tile commits and cancels at the stager
  // --------------------------------------------------------------------------
  // Taken on the falling edge, after the probe has recorded the commit, and
  // moved into point_q with the points of the rising edge before
  always @(negedge clk) begin
    if (tb_tile_pkg::commit_sequence != commit_seen) begin
      tb_tile_pkg::commit_event_t commit;
      commit_seen = tb_tile_pkg::commit_sequence;
      commit = tb_tile_pkg::last_event;
      if (commit.checked) tile_points(commit.tile);
      if (commit.saved_ctx >= 0) begin
        if (commit.saved_tile.opcode == 5) mark(PointPreempt + 2);
        else mark(PointPreempt + (commit.saved_tile.out_fmt == 0 ? 0 : 1));
      end
      if (commit.restore) mark(PointPreempt + 3);
      if (commit.resumed_after_job_end) mark(PointPreempt + 4);
    end
    if (tb_tile_pkg::cancel_sequence != cancel_seen) begin
      cancel_seen = tb_tile_pkg::cancel_sequence;
      if (tb_tile_pkg::cancel_of_restore) mark(PointPreempt + 5);
    end
    point_q <= point_pending;
    point_pending = '0;
  end

  function automatic void tile_points(input tb_tile_pkg::tile_t tile);
    if (tile.pairing < NumPairings && tile.out_fmt < NumOutFormats) begin
      mark(PointPairingOut + NumOutFormats * tile.pairing + tile.out_fmt);
    end
    case (tile.opcode)
      3: mark(PointTileGemm);
      4: mark(PointTileConv);
      5: mark(PointTileAttn);
      default: ;
    endcase
    if (tile.notes[0]) mark(PointNanScale);
    if (tile.notes[1]) mark(PointScaleSumOver);
    if (tile.notes[2]) mark(PointScaleSumUnder);
    if (tile.notes[3]) mark(PointKRagged);
    if (tile.opcode == 4 && tile.notes[4]) mark(PointConvKCut);
    if (tile.opcode == 4 && tile.notes[5]) mark(PointConvRowCut);
    if (tile.opcode == 4 && tile.notes[6]) mark(PointConvPadded);
  endfunction

  // --------------------------------------------------------------------------
  // Cover properties
  // --------------------------------------------------------------------------
  // Element pairing by output format of committed tiles
  tile_int8_x_fp32:                 cover property (@(posedge clk) point_q[PointPairingOut + 0]);
  tile_int8_x_int8:                 cover property (@(posedge clk) point_q[PointPairingOut + 1]);
  tile_int8_x_mxfp8_e4m3:           cover property (@(posedge clk) point_q[PointPairingOut + 2]);
  tile_int8_x_mxfp8_e5m2:           cover property (@(posedge clk) point_q[PointPairingOut + 3]);
  tile_int8_x_mxfp4:                cover property (@(posedge clk) point_q[PointPairingOut + 4]);
  tile_int8_x_e2m1_e4m3_16:         cover property (@(posedge clk) point_q[PointPairingOut + 5]);
  tile_e4m3_e4m3_x_fp32:            cover property (@(posedge clk) point_q[PointPairingOut + 6]);
  tile_e4m3_e4m3_x_int8:            cover property (@(posedge clk) point_q[PointPairingOut + 7]);
  tile_e4m3_e4m3_x_mxfp8_e4m3:      cover property (@(posedge clk) point_q[PointPairingOut + 8]);
  tile_e4m3_e4m3_x_mxfp8_e5m2:      cover property (@(posedge clk) point_q[PointPairingOut + 9]);
  tile_e4m3_e4m3_x_mxfp4:           cover property (@(posedge clk) point_q[PointPairingOut + 10]);
  tile_e4m3_e4m3_x_e2m1_e4m3_16:    cover property (@(posedge clk) point_q[PointPairingOut + 11]);
  tile_e4m3_e5m2_x_fp32:            cover property (@(posedge clk) point_q[PointPairingOut + 12]);
  tile_e4m3_e5m2_x_int8:            cover property (@(posedge clk) point_q[PointPairingOut + 13]);
  tile_e4m3_e5m2_x_mxfp8_e4m3:      cover property (@(posedge clk) point_q[PointPairingOut + 14]);
  tile_e4m3_e5m2_x_mxfp8_e5m2:      cover property (@(posedge clk) point_q[PointPairingOut + 15]);
  tile_e4m3_e5m2_x_mxfp4:           cover property (@(posedge clk) point_q[PointPairingOut + 16]);
  tile_e4m3_e5m2_x_e2m1_e4m3_16:    cover property (@(posedge clk) point_q[PointPairingOut + 17]);
  tile_e5m2_e4m3_x_fp32:            cover property (@(posedge clk) point_q[PointPairingOut + 18]);
  tile_e5m2_e4m3_x_int8:            cover property (@(posedge clk) point_q[PointPairingOut + 19]);
  tile_e5m2_e4m3_x_mxfp8_e4m3:      cover property (@(posedge clk) point_q[PointPairingOut + 20]);
  tile_e5m2_e4m3_x_mxfp8_e5m2:      cover property (@(posedge clk) point_q[PointPairingOut + 21]);
  tile_e5m2_e4m3_x_mxfp4:           cover property (@(posedge clk) point_q[PointPairingOut + 22]);
  tile_e5m2_e4m3_x_e2m1_e4m3_16:    cover property (@(posedge clk) point_q[PointPairingOut + 23]);
  tile_e5m2_e5m2_x_fp32:            cover property (@(posedge clk) point_q[PointPairingOut + 24]);
  tile_e5m2_e5m2_x_int8:            cover property (@(posedge clk) point_q[PointPairingOut + 25]);
  tile_e5m2_e5m2_x_mxfp8_e4m3:      cover property (@(posedge clk) point_q[PointPairingOut + 26]);
  tile_e5m2_e5m2_x_mxfp8_e5m2:      cover property (@(posedge clk) point_q[PointPairingOut + 27]);
  tile_e5m2_e5m2_x_mxfp4:           cover property (@(posedge clk) point_q[PointPairingOut + 28]);
  tile_e5m2_e5m2_x_e2m1_e4m3_16:    cover property (@(posedge clk) point_q[PointPairingOut + 29]);
  tile_mxfp4_x_fp32:                cover property (@(posedge clk) point_q[PointPairingOut + 30]);
  tile_mxfp4_x_int8:                cover property (@(posedge clk) point_q[PointPairingOut + 31]);
  tile_mxfp4_x_mxfp8_e4m3:          cover property (@(posedge clk) point_q[PointPairingOut + 32]);
  tile_mxfp4_x_mxfp8_e5m2:          cover property (@(posedge clk) point_q[PointPairingOut + 33]);
  tile_mxfp4_x_mxfp4:               cover property (@(posedge clk) point_q[PointPairingOut + 34]);
  tile_mxfp4_x_e2m1_e4m3_16:        cover property (@(posedge clk) point_q[PointPairingOut + 35]);
  tile_e2m1_e4m3_16_x_fp32:         cover property (@(posedge clk) point_q[PointPairingOut + 36]);
  tile_e2m1_e4m3_16_x_int8:         cover property (@(posedge clk) point_q[PointPairingOut + 37]);
  tile_e2m1_e4m3_16_x_mxfp8_e4m3:   cover property (@(posedge clk) point_q[PointPairingOut + 38]);
  tile_e2m1_e4m3_16_x_mxfp8_e5m2:   cover property (@(posedge clk) point_q[PointPairingOut + 39]);
  tile_e2m1_e4m3_16_x_mxfp4:        cover property (@(posedge clk) point_q[PointPairingOut + 40]);
  tile_e2m1_e4m3_16_x_e2m1_e4m3_16: cover property (@(posedge clk) point_q[PointPairingOut + 41]);

  // Job kinds and classes of committed tiles
  tile_gemm:                        cover property (@(posedge clk) point_q[PointTileGemm]);
  tile_conv:                        cover property (@(posedge clk) point_q[PointTileConv]);
  tile_attn:                        cover property (@(posedge clk) point_q[PointTileAttn]);
  tile_nan_scale:                   cover property (@(posedge clk) point_q[PointNanScale]);
  tile_scale_sum_over:              cover property (@(posedge clk) point_q[PointScaleSumOver]);
  tile_scale_sum_under:             cover property (@(posedge clk) point_q[PointScaleSumUnder]);
  tile_k_ragged:                    cover property (@(posedge clk) point_q[PointKRagged]);
  conv_window_k_cut:                cover property (@(posedge clk) point_q[PointConvKCut]);
  conv_window_row_cut:              cover property (@(posedge clk) point_q[PointConvRowCut]);
  conv_window_padded:               cover property (@(posedge clk) point_q[PointConvPadded]);

  // Opcodes of fetched descriptors
  fetch_nop:                        cover property (@(posedge clk) point_q[PointOpcode + 0]);
  fetch_dma_load:                   cover property (@(posedge clk) point_q[PointOpcode + 1]);
  fetch_dma_store:                  cover property (@(posedge clk) point_q[PointOpcode + 2]);
  fetch_gemm:                       cover property (@(posedge clk) point_q[PointOpcode + 3]);
  fetch_conv:                       cover property (@(posedge clk) point_q[PointOpcode + 4]);
  fetch_attn:                       cover property (@(posedge clk) point_q[PointOpcode + 5]);
  fetch_vector:                     cover property (@(posedge clk) point_q[PointOpcode + 6]);

  // Fault cause by context state
  fault_window_x_fetching:          cover property (@(posedge clk) point_q[PointFault + 0]);
  fault_window_x_dma_open:          cover property (@(posedge clk) point_q[PointFault + 1]);
  fault_window_x_tile_in_array:     cover property (@(posedge clk) point_q[PointFault + 2]);
  fault_window_x_saving:            cover property (@(posedge clk) point_q[PointFault + 3]);
  fault_window_x_restoring:         cover property (@(posedge clk) point_q[PointFault + 4]);
  fault_malformed_x_fetching:       cover property (@(posedge clk) point_q[PointFault + 5]);
  fault_malformed_x_dma_open:       cover property (@(posedge clk) point_q[PointFault + 6]);
  fault_malformed_x_tile_in_array:  cover property (@(posedge clk) point_q[PointFault + 7]);
  fault_malformed_x_saving:         cover property (@(posedge clk) point_q[PointFault + 8]);
  fault_malformed_x_restoring:      cover property (@(posedge clk) point_q[PointFault + 9]);
  fault_watchdog_x_fetching:        cover property (@(posedge clk) point_q[PointFault + 10]);
  fault_watchdog_x_dma_open:        cover property (@(posedge clk) point_q[PointFault + 11]);
  fault_watchdog_x_tile_in_array:   cover property (@(posedge clk) point_q[PointFault + 12]);
  fault_watchdog_x_saving:          cover property (@(posedge clk) point_q[PointFault + 13]);
  fault_watchdog_x_restoring:       cover property (@(posedge clk) point_q[PointFault + 14]);
  fault_slverr_x_fetching:          cover property (@(posedge clk) point_q[PointFault + 15]);
  fault_slverr_x_dma_open:          cover property (@(posedge clk) point_q[PointFault + 16]);
  fault_slverr_x_tile_in_array:     cover property (@(posedge clk) point_q[PointFault + 17]);
  fault_slverr_x_saving:            cover property (@(posedge clk) point_q[PointFault + 18]);
  fault_slverr_x_restoring:         cover property (@(posedge clk) point_q[PointFault + 19]);
  fault_decerr_x_fetching:          cover property (@(posedge clk) point_q[PointFault + 20]);
  fault_decerr_x_dma_open:          cover property (@(posedge clk) point_q[PointFault + 21]);
  fault_decerr_x_tile_in_array:     cover property (@(posedge clk) point_q[PointFault + 22]);
  fault_decerr_x_saving:            cover property (@(posedge clk) point_q[PointFault + 23]);
  fault_decerr_x_restoring:         cover property (@(posedge clk) point_q[PointFault + 24]);

  // Preemption
  preempt_save_gemm_fp32_out:       cover property (@(posedge clk) point_q[PointPreempt + 0]);
  preempt_save_gemm_other_out:      cover property (@(posedge clk) point_q[PointPreempt + 1]);
  preempt_save_attn:                cover property (@(posedge clk) point_q[PointPreempt + 2]);
  preempt_restore:                  cover property (@(posedge clk) point_q[PointPreempt + 3]);
  preempt_switch_at_job_end:        cover property (@(posedge clk) point_q[PointPreempt + 4]);
  preempt_cancel_of_restore:        cover property (@(posedge clk) point_q[PointPreempt + 5]);

  // Doorbell while the fetch wraps
  doorbell_end_burst_open:          cover property (@(posedge clk) point_q[PointDoorbell + 0]);
  doorbell_base_burst_after_end:    cover property (@(posedge clk) point_q[PointDoorbell + 1]);

  // Context reset with work in flight
  ctx_reset_reads_open:             cover property (@(posedge clk) point_q[PointCtxReset + 0]);
  ctx_reset_writes_open:            cover property (@(posedge clk) point_q[PointCtxReset + 1]);
  ctx_reset_fetch_open:             cover property (@(posedge clk) point_q[PointCtxReset + 2]);
  ctx_reset_tile_in_array:          cover property (@(posedge clk) point_q[PointCtxReset + 3]);

  // Responses
  resp_mem_read_okay:               cover property (@(posedge clk) point_q[PointResp + 0]);
  resp_mem_read_exokay:             cover property (@(posedge clk) point_q[PointResp + 1]);
  resp_mem_read_slverr:             cover property (@(posedge clk) point_q[PointResp + 2]);
  resp_mem_read_decerr:             cover property (@(posedge clk) point_q[PointResp + 3]);
  resp_mem_write_okay:              cover property (@(posedge clk) point_q[PointResp + 4]);
  resp_mem_write_exokay:            cover property (@(posedge clk) point_q[PointResp + 5]);
  resp_mem_write_slverr:            cover property (@(posedge clk) point_q[PointResp + 6]);
  resp_mem_write_decerr:            cover property (@(posedge clk) point_q[PointResp + 7]);
  resp_host_read_okay:              cover property (@(posedge clk) point_q[PointResp + 8]);
  resp_host_read_exokay:            cover property (@(posedge clk) point_q[PointResp + 9]);
  resp_host_read_slverr:            cover property (@(posedge clk) point_q[PointResp + 10]);
  resp_host_read_decerr:            cover property (@(posedge clk) point_q[PointResp + 11]);
  resp_host_write_okay:             cover property (@(posedge clk) point_q[PointResp + 12]);
  resp_host_write_exokay:           cover property (@(posedge clk) point_q[PointResp + 13]);
  resp_host_write_slverr:           cover property (@(posedge clk) point_q[PointResp + 14]);
  resp_host_write_decerr:           cover property (@(posedge clk) point_q[PointResp + 15]);

  // Token bucket
  bucket_empty:                     cover property (@(posedge clk) point_q[PointBucket + 0]);
  bucket_refilled:                  cover property (@(posedge clk) point_q[PointBucket + 1]);

  // Doorbell to a faulted context
  doorbell_faulted:                 cover property (@(posedge clk) point_q[PointDoorbellFaulted]);

endmodule
