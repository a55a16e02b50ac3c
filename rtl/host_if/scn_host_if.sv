// ============================================================================
// scn_host_if.sv
// Host register file, page decode and interrupt lines
// ============================================================================

module scn_host_if
  import scn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Host port
    input  logic                 s_axil_awvalid,
    output logic                 s_axil_awready,
    input  logic [HostAddrW-1:0] s_axil_awaddr,
    input  logic [          2:0] s_axil_awprot,
    input  logic                 s_axil_wvalid,
    output logic                 s_axil_wready,
    input  logic [HostDataW-1:0] s_axil_wdata,
    input  logic [HostStrbW-1:0] s_axil_wstrb,
    output logic                 s_axil_bvalid,
    input  logic                 s_axil_bready,
    output logic [          1:0] s_axil_bresp,
    input  logic                 s_axil_arvalid,
    output logic                 s_axil_arready,
    input  logic [HostAddrW-1:0] s_axil_araddr,
    input  logic [          2:0] s_axil_arprot,
    output logic                 s_axil_rvalid,
    input  logic                 s_axil_rready,
    output logic [HostDataW-1:0] s_axil_rdata,
    output logic [          1:0] s_axil_rresp,
    output logic [   NumCtx-1:0] irq,

    // Configuration
    output scn_ctx_cfg_t [NumCtx-1:0] host_all_ctx_cfg,
    output scn_glb_cfg_t              host_all_glb_cfg,

    // Command processor
    output logic                              host_cmd_doorbell_valid,
    output logic [    CtxW-1:0]               host_cmd_doorbell_ctx,
    output logic [RingPtrW-1:0]               host_cmd_doorbell_tail,
    output logic [  NumCtx-1:0]               host_cmd_ring_reset,
    input  logic [  NumCtx-1:0][RingPtrW-1:0] cmd_host_tail,
    input  logic [  NumCtx-1:0][RingPtrW-1:0] cmd_host_head,
    input  logic [  NumCtx-1:0][RingPtrW-1:0] cmd_host_retire,
    input  logic [  NumCtx-1:0]               cmd_host_done_irq,

    // Fault and counter unit
    output logic           [NumCtx-1:0]               host_fault_reset_req,
    input  logic           [NumCtx-1:0]               fault_all_clear,
    input  scn_ctx_state_e [NumCtx-1:0]               fault_host_state,
    input  logic           [NumCtx-1:0]               fault_host_busy,
    input  scn_fault_t     [NumCtx-1:0]               fault_host_syndrome,
    input  logic           [NumCtx-1:0]               fault_host_overflow,
    input  logic           [NumCtx-1:0]               fault_host_irq,
    input  logic           [NumCtx-1:0][CounterW-1:0] fault_host_busy_cycles,
    input  logic           [NumCtx-1:0][CounterW-1:0] fault_host_stall_cycles,
    input  logic           [NumCtx-1:0][CounterW-1:0] fault_host_read_bytes,
    input  logic           [NumCtx-1:0][CounterW-1:0] fault_host_write_bytes
);

  // ----------------------------------------------------------------------------
  // Register map
  // ----------------------------------------------------------------------------

  localparam logic [HostDataW-1:0] IdValue = 32'h5C10_0100;

  // Manager page, global registers
  localparam logic [PageAddrW-1:0] GlbId = 12'h000;
  localparam logic [PageAddrW-1:0] GlbQuantum = 12'h004;
  localparam logic [PageAddrW-1:0] GlbLpTags = 12'h008;
  localparam logic [PageAddrW-1:0] GlbHpWindow = 12'h00C;
  localparam logic [PageAddrW-1:0] GlbCtxStatus = 12'h010;

  // Isolation block of one context
  localparam logic [PageAddrW-1:0] IsoCtrl = 12'h000;
  localparam logic [PageAddrW-1:0] IsoMask = 12'h004;
  localparam logic [PageAddrW-1:0] IsoStream = 12'h008;
  localparam logic [PageAddrW-1:0] IsoWdog = 12'h00C;
  localparam logic [PageAddrW-1:0] IsoTbRate = 12'h010;
  localparam logic [PageAddrW-1:0] IsoTbDepth = 12'h014;
  localparam logic [PageAddrW-1:0] IsoHpBudget = 12'h018;
  localparam logic [PageAddrW-1:0] IsoWinFirst = 12'h020;
  localparam logic [PageAddrW-1:0] IsoWinLast = 12'h05C;

  // Window register within its 16-byte group
  localparam logic [1:0] WinBaseLo = 2'd0;
  localparam logic [1:0] WinBaseHi = 2'd1;
  localparam logic [1:0] WinLimitLo = 2'd2;
  localparam logic [1:0] WinLimitHi = 2'd3;

  // Context page
  localparam logic [PageAddrW-1:0] PageDoorbell = 12'h000;
  localparam logic [PageAddrW-1:0] PageTail = 12'h004;
  localparam logic [PageAddrW-1:0] PageHead = 12'h008;
  localparam logic [PageAddrW-1:0] PageRetire = 12'h00C;
  localparam logic [PageAddrW-1:0] PageRingLo = 12'h010;
  localparam logic [PageAddrW-1:0] PageRingHi = 12'h014;
  localparam logic [PageAddrW-1:0] PageRingSize = 12'h018;
  localparam logic [PageAddrW-1:0] PageSaveBase = 12'h01C;
  localparam logic [PageAddrW-1:0] PageStatus = 12'h020;
  localparam logic [PageAddrW-1:0] PageControl = 12'h024;
  localparam logic [PageAddrW-1:0] PageIrqStatus = 12'h028;
  localparam logic [PageAddrW-1:0] PageIrqEnable = 12'h02C;
  localparam logic [PageAddrW-1:0] PageCause = 12'h030;
  localparam logic [PageAddrW-1:0] PageAddrLo = 12'h034;
  localparam logic [PageAddrW-1:0] PageAddrHi = 12'h038;
  localparam logic [PageAddrW-1:0] PageCtrFirst = 12'h040;
  localparam logic [PageAddrW-1:0] PageCtrLast = 12'h05C;

  // Counter words, in order BUSY, STALL, RD_BYTES, WR_BYTES, each LO then HI
  localparam int unsigned CtrWords = 8;

  // Field limits
  localparam logic [3:0] RingLog2Low = 4'(RingLog2Min);
  localparam logic [3:0] RingLog2High = 4'(RingLog2Max);
  localparam logic [5:0] LpReadMax = 6'd30;
  localparam logic [4:0] LpWriteMax = 5'd16;
  localparam int unsigned WinPageHiW = MemAddrW - 32;
  localparam int unsigned RingBaseHiW = MemAddrW - 32;
  localparam int unsigned SaveBaseW = SpadAddrW - 12;

  // ----------------------------------------------------------------------------
  // Address decode
  // ----------------------------------------------------------------------------

  typedef struct packed {
    logic                 decerr;
    logic                 glb;
    logic                 iso;
    logic                 ctr;
    logic                 page;
    logic [CtxW-1:0]      ctx;
    logic [PageAddrW-1:0] offset;
  } host_dec_t;

  // Manager page: globals below 0x100, isolation blocks 0x100 to 0x4FF,
  // counters 0x800 to 0x8FF. Context pages 0x1000 to 0x8FFF.
  function automatic host_dec_t host_decode(input logic [HostAddrW-1:2] addr);
    host_dec_t dec;
    dec        = '0;
    dec.offset = {addr[PageAddrW-1:2], 2'b00};
    if (addr[15:12] == 4'h0) begin
      if (addr[11:8] == 4'h0) begin
        dec.glb = 1'b1;
      end else if (addr[11:8] <= 4'h4) begin
        dec.iso    = 1'b1;
        dec.ctx    = CtxW'(addr[11:7] - 5'd2);
        dec.offset = {5'b0, addr[6:2], 2'b00};
      end else if (addr[11:8] == 4'h8) begin
        dec.ctr    = 1'b1;
        dec.ctx    = addr[7:5];
        dec.offset = {7'b0, addr[4:2], 2'b00};
      end
    end else if (addr[15:12] <= 4'h8) begin
      dec.page = 1'b1;
      dec.ctx  = CtxW'(addr[15:12] - 4'h1);
    end else begin
      dec.decerr = 1'b1;
    end
    return dec;
  endfunction

  // ----------------------------------------------------------------------------
  // AXI4-Lite channels
  // ----------------------------------------------------------------------------

  logic                 axi_reg_wr_valid;
  logic [HostAddrW-1:0] axi_reg_wr_addr;
  logic [HostDataW-1:0] axi_reg_wr_data;
  logic [HostStrbW-1:0] axi_reg_wr_strb;
  logic [          1:0] reg_axi_wr_resp;
  logic                 axi_reg_rd_valid;
  logic [HostAddrW-1:0] axi_reg_rd_addr;
  logic [HostDataW-1:0] reg_axi_rd_data;
  logic [          1:0] reg_axi_rd_resp;

  scn_host_if_axi u_axi (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_axil_awvalid  (s_axil_awvalid),
      .s_axil_awready  (s_axil_awready),
      .s_axil_awaddr   (s_axil_awaddr),
      .s_axil_wvalid   (s_axil_wvalid),
      .s_axil_wready   (s_axil_wready),
      .s_axil_wdata    (s_axil_wdata),
      .s_axil_wstrb    (s_axil_wstrb),
      .s_axil_bvalid   (s_axil_bvalid),
      .s_axil_bready   (s_axil_bready),
      .s_axil_bresp    (s_axil_bresp),
      .s_axil_arvalid  (s_axil_arvalid),
      .s_axil_arready  (s_axil_arready),
      .s_axil_araddr   (s_axil_araddr),
      .s_axil_rvalid   (s_axil_rvalid),
      .s_axil_rready   (s_axil_rready),
      .s_axil_rdata    (s_axil_rdata),
      .s_axil_rresp    (s_axil_rresp),
      .axi_reg_wr_valid(axi_reg_wr_valid),
      .axi_reg_wr_addr (axi_reg_wr_addr),
      .axi_reg_wr_data (axi_reg_wr_data),
      .axi_reg_wr_strb (axi_reg_wr_strb),
      .reg_axi_wr_resp (reg_axi_wr_resp),
      .axi_reg_rd_valid(axi_reg_rd_valid),
      .axi_reg_rd_addr (axi_reg_rd_addr),
      .reg_axi_rd_data (reg_axi_rd_data),
      .reg_axi_rd_resp (reg_axi_rd_resp)
  );

  // ----------------------------------------------------------------------------
  // Register storage
  // ----------------------------------------------------------------------------

  logic [           15:0] quantum_q;
  logic [           15:0] quantum_eff_q;
  logic [            5:0] lp_read_tags_q;
  logic [            4:0] lp_write_tags_q;
  logic [           31:0] hp_window_q;

  logic                   ctx_enable_q      [NumCtx];
  logic                   ctx_high_prio_q   [NumCtx];
  logic [    WeightW-1:0] ctx_weight_q      [NumCtx];
  logic [    WeightW-1:0] ctx_weight_eff_q  [NumCtx];
  logic [NumGranules-1:0] ctx_granule_mask_q[NumCtx];
  logic [  StreamIdW-1:0] ctx_stream_id_q   [NumCtx];
  logic [           31:0] ctx_wdog_limit_q  [NumCtx];
  logic [           15:0] ctx_tb_rate_q     [NumCtx];
  logic [           23:0] ctx_tb_depth_q    [NumCtx];
  logic [           31:0] ctx_hp_budget_q   [NumCtx];
  logic                   ctx_win_read_q    [NumCtx] [NumWindows];
  logic                   ctx_win_write_q   [NumCtx] [NumWindows];
  logic [           19:0] ctx_win_base_lo_q [NumCtx] [NumWindows];
  logic [ WinPageHiW-1:0] ctx_win_base_hi_q [NumCtx] [NumWindows];
  logic [           19:0] ctx_win_limit_lo_q[NumCtx] [NumWindows];
  logic [ WinPageHiW-1:0] ctx_win_limit_hi_q[NumCtx] [NumWindows];
  logic [           25:0] ctx_ring_base_lo_q[NumCtx];
  logic [RingBaseHiW-1:0] ctx_ring_base_hi_q[NumCtx];
  logic [            3:0] ctx_ring_log2_q   [NumCtx];
  logic [  SaveBaseW-1:0] ctx_save_base_q   [NumCtx];
  logic [            1:0] ctx_irq_status_q  [NumCtx];
  logic [            1:0] ctx_irq_enable_q  [NumCtx];
  logic                   ctx_busy_q        [NumCtx];
  logic                   ctx_ring_idle_q   [NumCtx];
  logic                   irq_q             [NumCtx];
  logic [     NumCtx-1:0] busy_lines;
  logic [     NumCtx-1:0] irq_lines;
  logic [     NumCtx-1:0] enable_lines;

  for (genvar c = 0; c < NumCtx; c++) begin : g_lines
    assign busy_lines[c]   = ctx_busy_q[c];
    assign irq_lines[c]    = irq_q[c];
    assign enable_lines[c] = ctx_enable_q[c];
  end

  // ----------------------------------------------------------------------------
  // Register words
  // ----------------------------------------------------------------------------

  logic [HostDataW-1:0] glb_word;
  logic [HostDataW-1:0] iso_word [NumCtx];
  logic [HostDataW-1:0] page_word[NumCtx];
  logic [HostDataW-1:0] ctr_word [NumCtx];
  logic [HostDataW-1:0] ctr_words[NumCtx] [CtrWords];

  // Word of the global register at a page offset
  function automatic logic [HostDataW-1:0] glb_read(
      input logic [PageAddrW-1:0] offset, input logic [15:0] quantum, input logic [5:0] lp_read,
      input logic [4:0] lp_write, input logic [31:0] hp_window, input logic [NumCtx-1:0] busy,
      input logic [NumCtx-1:0] line);
    logic [HostDataW-1:0] word;
    word = '0;
    case (offset)
      GlbId:        word = IdValue;
      GlbQuantum:   word = {16'b0, quantum};
      GlbLpTags:    word = {19'b0, lp_write, 2'b0, lp_read};
      GlbHpWindow:  word = hp_window;
      GlbCtxStatus: word = {16'b0, line, busy};
      default:      word = '0;
    endcase
    return word;
  endfunction

  // Words of every context at the offsets of the access being decoded. The
  // write and the read port never use them in the same cycle, so they share
  // one set of multiplexers.
  logic      [PageAddrW-1:0] word_offset;
  host_dec_t                 wr_dec;
  host_dec_t                 rd_dec;

  assign wr_dec = host_decode(axi_reg_wr_addr[HostAddrW-1:2]);
  assign rd_dec = host_decode(axi_reg_rd_addr[HostAddrW-1:2]);
  assign word_offset = axi_reg_wr_valid ? wr_dec.offset : rd_dec.offset;

  assign glb_word = glb_read(
      word_offset, quantum_q, lp_read_tags_q, lp_write_tags_q, hp_window_q, busy_lines, irq_lines
  );

  for (genvar c = 0; c < NumCtx; c++) begin : g_words
    assign ctr_words[c][0] = fault_host_busy_cycles[c][31:0];
    assign ctr_words[c][1] = {16'b0, fault_host_busy_cycles[c][CounterW-1:32]};
    assign ctr_words[c][2] = fault_host_stall_cycles[c][31:0];
    assign ctr_words[c][3] = {16'b0, fault_host_stall_cycles[c][CounterW-1:32]};
    assign ctr_words[c][4] = fault_host_read_bytes[c][31:0];
    assign ctr_words[c][5] = {16'b0, fault_host_read_bytes[c][CounterW-1:32]};
    assign ctr_words[c][6] = fault_host_write_bytes[c][31:0];
    assign ctr_words[c][7] = {16'b0, fault_host_write_bytes[c][CounterW-1:32]};

    assign ctr_word[c]     = ctr_words[c][word_offset[4:2]];

    // Isolation block
    always_comb begin
      logic [1:0] window;
      window      = 2'(word_offset[5:4] - 2'd2);
      iso_word[c] = '0;
      if (word_offset >= IsoWinFirst && word_offset <= IsoWinLast) begin
        case (word_offset[3:2])
          WinBaseLo: begin
            iso_word[c] = {
              ctx_win_base_lo_q[c][window],
              10'b0,
              ctx_win_write_q[c][window],
              ctx_win_read_q[c][window]
            };
          end
          WinBaseHi:  iso_word[c] = {16'b0, ctx_win_base_hi_q[c][window]};
          WinLimitLo: iso_word[c] = {ctx_win_limit_lo_q[c][window], 12'b0};
          default:    iso_word[c] = {16'b0, ctx_win_limit_hi_q[c][window]};
        endcase
      end else begin
        case (word_offset)
          IsoCtrl: begin
            iso_word[c] = {20'b0, ctx_weight_q[c], 6'b0, ctx_high_prio_q[c], ctx_enable_q[c]};
          end
          IsoMask:     iso_word[c] = ctx_granule_mask_q[c];
          IsoStream:   iso_word[c] = {16'b0, ctx_stream_id_q[c]};
          IsoWdog:     iso_word[c] = ctx_wdog_limit_q[c];
          IsoTbRate:   iso_word[c] = {16'b0, ctx_tb_rate_q[c]};
          IsoTbDepth:  iso_word[c] = {8'b0, ctx_tb_depth_q[c]};
          IsoHpBudget: iso_word[c] = ctx_hp_budget_q[c];
          default:     iso_word[c] = '0;
        endcase
      end
    end

    // Context page
    always_comb begin
      page_word[c] = '0;
      if (word_offset >= PageCtrFirst && word_offset <= PageCtrLast) begin
        page_word[c] = ctr_words[c][word_offset[4:2]];
      end else begin
        case (word_offset)
          PageTail:      page_word[c] = {19'b0, cmd_host_tail[c]};
          PageHead:      page_word[c] = {19'b0, cmd_host_head[c]};
          PageRetire:    page_word[c] = {19'b0, cmd_host_retire[c]};
          PageRingLo:    page_word[c] = {ctx_ring_base_lo_q[c], 6'b0};
          PageRingHi:    page_word[c] = {16'b0, ctx_ring_base_hi_q[c]};
          PageRingSize:  page_word[c] = {28'b0, ctx_ring_log2_q[c]};
          PageSaveBase:  page_word[c] = {12'b0, ctx_save_base_q[c], 12'b0};
          PageStatus:    page_word[c] = {28'b0, ctx_busy_q[c], fault_host_state[c]};
          PageIrqStatus: page_word[c] = {30'b0, ctx_irq_status_q[c]};
          PageIrqEnable: page_word[c] = {30'b0, ctx_irq_enable_q[c]};
          PageCause: begin
            page_word[c] = {
              4'b0,
              fault_host_syndrome[c].desc_idx,
              7'b0,
              fault_host_overflow[c],
              fault_host_syndrome[c].unit,
              fault_host_syndrome[c].cause
            };
          end
          PageAddrLo:    page_word[c] = fault_host_syndrome[c].addr[31:0];
          PageAddrHi:    page_word[c] = {16'b0, fault_host_syndrome[c].addr[MemAddrW-1:32]};
          default:       page_word[c] = '0;
        endcase
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Write checks
  // ----------------------------------------------------------------------------

  logic           [  HostDataW-1:0] wr_bit_mask;
  logic                             wr_any_strobe;
  logic           [  HostDataW-1:0] wr_old_word;
  logic           [  HostDataW-1:0] wr_new_word;
  logic           [NumGranules-1:0] wr_other_masks;
  logic                             wr_enabled;
  logic                             wr_busy;
  logic                             wr_ring_idle;
  scn_ctx_state_e                   wr_state;
  logic                             wr_iso_window;
  logic                             wr_iso_error;
  logic                             wr_page_error;
  logic                             wr_ring_reg;
  logic                             wr_ring_writable;
  logic                             wr_error;
  logic                             wr_apply;
  logic                             wr_ctrl_reset;
  logic                             wr_page_reset;
  logic           [   RingPtrW-1:0] wr_doorbell_tail;

  for (genvar b = 0; b < HostStrbW; b++) begin : g_bit_mask
    assign wr_bit_mask[8*b+:8] = {8{axi_reg_wr_strb[b]}};
  end

  assign wr_any_strobe = |axi_reg_wr_strb;

  always_comb begin
    wr_old_word = '0;
    if (wr_dec.glb) begin
      wr_old_word = glb_word;
    end else if (wr_dec.iso) begin
      wr_old_word = iso_word[wr_dec.ctx];
    end else if (wr_dec.page) begin
      wr_old_word = page_word[wr_dec.ctx];
    end
  end

  assign wr_new_word = (wr_old_word & ~wr_bit_mask) | (axi_reg_wr_data & wr_bit_mask);

  // Masks of the enabled contexts other than the one written
  always_comb begin
    wr_other_masks = '0;
    for (int j = 0; j < NumCtx; j++) begin
      if (enable_lines[j] && wr_dec.ctx != CtxW'(j)) begin
        wr_other_masks = wr_other_masks | ctx_granule_mask_q[j];
      end
    end
  end

  assign wr_enabled    = ctx_enable_q[wr_dec.ctx];
  assign wr_busy       = ctx_busy_q[wr_dec.ctx];
  assign wr_ring_idle  = ctx_ring_idle_q[wr_dec.ctx];
  assign wr_state      = fault_host_state[wr_dec.ctx];
  assign wr_iso_window = (wr_dec.offset >= IsoWinFirst) && (wr_dec.offset <= IsoWinLast);

  // Isolation registers are frozen while enabled. An enable needs a mask
  // disjoint from every enabled context, and a disable needs an idle context.
  always_comb begin
    wr_iso_error = 1'b0;
    case (wr_dec.offset)
      IsoCtrl: begin
        wr_iso_error = (wr_enabled && wr_new_word[1] != ctx_high_prio_q[wr_dec.ctx])
            || (!wr_enabled && wr_new_word[0]
                && |(ctx_granule_mask_q[wr_dec.ctx] & wr_other_masks))
            || (wr_enabled && !wr_new_word[0] && wr_busy);
      end
      IsoMask:   wr_iso_error = wr_enabled || |(wr_new_word & wr_other_masks);
      IsoStream: wr_iso_error = wr_enabled;
      default:   wr_iso_error = wr_enabled && wr_iso_window;
    endcase
  end

  assign wr_ring_reg = (wr_dec.offset == PageRingLo) || (wr_dec.offset == PageRingHi)
      || (wr_dec.offset == PageRingSize) || (wr_dec.offset == PageSaveBase);

  assign wr_ring_writable = (wr_state == CTX_DISABLED)
      || (wr_state == CTX_ACTIVE && wr_ring_idle && !wr_busy);

  assign wr_page_error = (wr_state == CTX_RESETTING && wr_dec.offset != PageIrqStatus)
      || (wr_ring_reg && !wr_ring_writable);

  // A write with no strobe set changes nothing and is answered OKAY
  assign wr_error = wr_any_strobe
      && ((wr_dec.iso && wr_iso_error) || (wr_dec.page && wr_page_error));

  assign wr_apply = axi_reg_wr_valid && wr_any_strobe && !wr_error && !wr_dec.decerr;

  always_comb begin
    reg_axi_wr_resp = AxiRespOkay;
    if (wr_dec.decerr) begin
      reg_axi_wr_resp = AxiRespDecErr;
    end else if (wr_error) begin
      reg_axi_wr_resp = AxiRespSlvErr;
    end
  end

  assign wr_ctrl_reset = axi_reg_wr_data[16] && axi_reg_wr_strb[2];
  assign wr_page_reset = axi_reg_wr_data[0] && axi_reg_wr_strb[0];

  // Unstrobed doorbell bytes keep the current tail
  assign wr_doorbell_tail = RingPtrW'(({19'b0, cmd_host_tail[wr_dec.ctx]} & ~wr_bit_mask)
                                      | (axi_reg_wr_data & wr_bit_mask));

  // ----------------------------------------------------------------------------
  // Global registers
  // ----------------------------------------------------------------------------

  logic glb_apply;

  assign glb_apply = wr_apply && wr_dec.glb;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quantum_q     <= QuantumReset;
      quantum_eff_q <= QuantumReset;
    end else if (glb_apply && wr_dec.offset == GlbQuantum) begin
      quantum_q     <= wr_new_word[15:0];
      quantum_eff_q <= (wr_new_word[15:0] == '0) ? 16'd1 : wr_new_word[15:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lp_read_tags_q  <= LpReadTagsReset;
      lp_write_tags_q <= LpWriteTagsReset;
    end else if (glb_apply && wr_dec.offset == GlbLpTags) begin
      lp_read_tags_q  <= (wr_new_word[5:0] > LpReadMax) ? LpReadMax : wr_new_word[5:0];
      lp_write_tags_q <= (wr_new_word[12:8] > LpWriteMax) ? LpWriteMax : wr_new_word[12:8];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hp_window_q <= HpWindowReset;
    end else if (glb_apply && wr_dec.offset == GlbHpWindow) begin
      hp_window_q <= wr_new_word;
    end
  end

  // ----------------------------------------------------------------------------
  // Per-context registers
  // ----------------------------------------------------------------------------

  logic [NumCtx-1:0] doorbell_fire;
  logic [NumCtx-1:0] ring_reset_fire;
  logic [NumCtx-1:0] reset_req_fire;

  for (genvar c = 0; c < NumCtx; c++) begin : g_ctx
    logic       ctx_hit;
    logic       iso_apply;
    logic       page_apply;
    logic [1:0] irq_set;
    logic [1:0] irq_clear;
    logic [1:0] irq_status_d;
    logic [1:0] irq_enable_d;
    logic       irq_enable_we;

    assign ctx_hit    = wr_dec.ctx == CtxW'(c);
    assign iso_apply  = wr_apply && wr_dec.iso && ctx_hit;
    assign page_apply = wr_apply && wr_dec.page && ctx_hit;

    // Control and isolation
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ctx_enable_q[c]     <= 1'b0;
        ctx_high_prio_q[c]  <= 1'b0;
        ctx_weight_q[c]     <= WeightW'(1);
        ctx_weight_eff_q[c] <= WeightW'(1);
      end else if (iso_apply && wr_dec.offset == IsoCtrl) begin
        ctx_enable_q[c]     <= wr_new_word[0];
        ctx_high_prio_q[c]  <= wr_new_word[1];
        ctx_weight_q[c]     <= wr_new_word[11:8];
        ctx_weight_eff_q[c] <= (wr_new_word[11:8] == '0) ? WeightW'(1) : wr_new_word[11:8];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ctx_granule_mask_q[c] <= '0;
      end else if (iso_apply && wr_dec.offset == IsoMask) begin
        ctx_granule_mask_q[c] <= wr_new_word;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ctx_stream_id_q[c] <= '0;
      end else if (iso_apply && wr_dec.offset == IsoStream) begin
        ctx_stream_id_q[c] <= wr_new_word[StreamIdW-1:0];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ctx_wdog_limit_q[c] <= '0;
      end else if (iso_apply && wr_dec.offset == IsoWdog) begin
        ctx_wdog_limit_q[c] <= wr_new_word;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ctx_tb_rate_q[c] <= '0;
      end else if (iso_apply && wr_dec.offset == IsoTbRate) begin
        ctx_tb_rate_q[c] <= wr_new_word[15:0];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ctx_tb_depth_q[c] <= 24'h00_4000;
      end else if (iso_apply && wr_dec.offset == IsoTbDepth) begin
        ctx_tb_depth_q[c] <= wr_new_word[23:0];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ctx_hp_budget_q[c] <= HpBudgetReset;
      end else if (iso_apply && wr_dec.offset == IsoHpBudget) begin
        ctx_hp_budget_q[c] <= wr_new_word;
      end
    end

    // Windows
    for (genvar w = 0; w < NumWindows; w++) begin : g_win
      logic win_hit;

      assign win_hit = iso_apply && wr_iso_window && (wr_dec.offset[5:4] == 2'(w + 2));

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ctx_win_read_q[c][w]    <= 1'b0;
          ctx_win_write_q[c][w]   <= 1'b0;
          ctx_win_base_lo_q[c][w] <= '0;
        end else if (win_hit && wr_dec.offset[3:2] == WinBaseLo) begin
          ctx_win_read_q[c][w]    <= wr_new_word[0];
          ctx_win_write_q[c][w]   <= wr_new_word[1];
          ctx_win_base_lo_q[c][w] <= wr_new_word[31:12];
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ctx_win_base_hi_q[c][w] <= '0;
        end else if (win_hit && wr_dec.offset[3:2] == WinBaseHi) begin
          ctx_win_base_hi_q[c][w] <= wr_new_word[15:0];
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ctx_win_limit_lo_q[c][w] <= '0;
        end else if (win_hit && wr_dec.offset[3:2] == WinLimitLo) begin
          ctx_win_limit_lo_q[c][w] <= wr_new_word[31:12];
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ctx_win_limit_hi_q[c][w] <= '0;
        end else if (win_hit && wr_dec.offset[3:2] == WinLimitHi) begin
          ctx_win_limit_hi_q[c][w] <= wr_new_word[15:0];
        end
      end
    end

    // Ring and save area
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ctx_ring_base_lo_q[c] <= '0;
      end else if (page_apply && wr_dec.offset == PageRingLo) begin
        ctx_ring_base_lo_q[c] <= wr_new_word[31:6];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ctx_ring_base_hi_q[c] <= '0;
      end else if (page_apply && wr_dec.offset == PageRingHi) begin
        ctx_ring_base_hi_q[c] <= wr_new_word[15:0];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ctx_ring_log2_q[c] <= RingLog2Low;
      end else if (page_apply && wr_dec.offset == PageRingSize) begin
        if (wr_new_word[3:0] < RingLog2Low) begin
          ctx_ring_log2_q[c] <= RingLog2Low;
        end else if (wr_new_word[3:0] > RingLog2High) begin
          ctx_ring_log2_q[c] <= RingLog2High;
        end else begin
          ctx_ring_log2_q[c] <= wr_new_word[3:0];
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ctx_save_base_q[c] <= '0;
      end else if (page_apply && wr_dec.offset == PageSaveBase) begin
        ctx_save_base_q[c] <= wr_new_word[SpadAddrW-1:12];
      end
    end

    // Interrupt status and enable
    assign irq_set = {fault_host_irq[c], cmd_host_done_irq[c]};
    assign irq_clear     = (page_apply && wr_dec.offset == PageIrqStatus)
        ? (axi_reg_wr_data[1:0] & {2{axi_reg_wr_strb[0]}}) : 2'b00;
    assign irq_enable_we = page_apply && wr_dec.offset == PageIrqEnable;

    // A set in the same cycle as a clear or a context reset wins
    assign irq_status_d  = fault_all_clear[c] ? irq_set
        : ((ctx_irq_status_q[c] & ~irq_clear) | irq_set);
    assign irq_enable_d = irq_enable_we ? wr_new_word[1:0] : ctx_irq_enable_q[c];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ctx_irq_status_q[c] <= '0;
      end else if (fault_all_clear[c] || |irq_set || |irq_clear) begin
        ctx_irq_status_q[c] <= irq_status_d;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ctx_irq_enable_q[c] <= '0;
      end else if (irq_enable_we) begin
        ctx_irq_enable_q[c] <= irq_enable_d;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        irq_q[c] <= 1'b0;
      end else begin
        irq_q[c] <= |(irq_status_d & irq_enable_d);
      end
    end

    // Status seen by the checks
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ctx_busy_q[c]      <= 1'b0;
        ctx_ring_idle_q[c] <= 1'b1;
      end else begin
        ctx_busy_q[c] <= fault_host_busy[c] || (cmd_host_tail[c] != cmd_host_retire[c]);
        ctx_ring_idle_q[c] <= (cmd_host_tail[c] == cmd_host_head[c])
            && (cmd_host_head[c] == cmd_host_retire[c]);
      end
    end

    // Side effects
    assign doorbell_fire[c] = page_apply && wr_dec.offset == PageDoorbell
        && fault_host_state[c] != CTX_DISABLED;
    assign ring_reset_fire[c] = page_apply
        && (wr_dec.offset == PageRingLo || wr_dec.offset == PageRingHi
            || wr_dec.offset == PageRingSize);
    assign reset_req_fire[c] = (iso_apply && wr_dec.offset == IsoCtrl && wr_ctrl_reset)
        || (page_apply && wr_dec.offset == PageControl && wr_page_reset);
  end

  // ----------------------------------------------------------------------------
  // Pulses to other units
  // ----------------------------------------------------------------------------

  logic                doorbell_valid_q;
  logic [    CtxW-1:0] doorbell_ctx_q;
  logic [RingPtrW-1:0] doorbell_tail_q;
  logic [  NumCtx-1:0] ring_reset_q;
  logic [  NumCtx-1:0] reset_req_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      doorbell_valid_q <= 1'b0;
      ring_reset_q     <= '0;
      reset_req_q      <= '0;
    end else begin
      doorbell_valid_q <= |doorbell_fire;
      ring_reset_q     <= ring_reset_fire;
      reset_req_q      <= reset_req_fire;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      doorbell_ctx_q  <= '0;
      doorbell_tail_q <= '0;
    end else if (|doorbell_fire) begin
      doorbell_ctx_q  <= wr_dec.ctx;
      doorbell_tail_q <= wr_doorbell_tail;
    end
  end

  // ----------------------------------------------------------------------------
  // Read sampling
  // ----------------------------------------------------------------------------

  logic [HostDataW-1:0] rd_word_d;
  logic [HostDataW-1:0] rd_word_q;
  logic [          1:0] rd_resp_q;

  always_comb begin
    rd_word_d = '0;
    if (rd_dec.glb) begin
      rd_word_d = glb_word;
    end else if (rd_dec.iso) begin
      rd_word_d = iso_word[rd_dec.ctx];
    end else if (rd_dec.ctr) begin
      rd_word_d = ctr_word[rd_dec.ctx];
    end else if (rd_dec.page) begin
      rd_word_d = page_word[rd_dec.ctx];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_word_q <= '0;
      rd_resp_q <= AxiRespOkay;
    end else if (axi_reg_rd_valid) begin
      rd_word_q <= rd_word_d;
      rd_resp_q <= rd_dec.decerr ? AxiRespDecErr : AxiRespOkay;
    end
  end

  assign reg_axi_rd_data = rd_word_q;
  assign reg_axi_rd_resp = rd_resp_q;

  // ----------------------------------------------------------------------------
  // Outputs
  // ----------------------------------------------------------------------------

  for (genvar c = 0; c < NumCtx; c++) begin : g_cfg
    always_comb begin
      host_all_ctx_cfg[c]              = '0;
      host_all_ctx_cfg[c].enable       = ctx_enable_q[c];
      host_all_ctx_cfg[c].high_prio    = ctx_high_prio_q[c];
      host_all_ctx_cfg[c].weight       = ctx_weight_eff_q[c];
      host_all_ctx_cfg[c].granule_mask = ctx_granule_mask_q[c];
      host_all_ctx_cfg[c].stream_id    = ctx_stream_id_q[c];
      host_all_ctx_cfg[c].wdog_limit   = ctx_wdog_limit_q[c];
      host_all_ctx_cfg[c].tb_rate      = ctx_tb_rate_q[c];
      host_all_ctx_cfg[c].tb_depth     = ctx_tb_depth_q[c];
      host_all_ctx_cfg[c].hp_budget    = ctx_hp_budget_q[c];
      host_all_ctx_cfg[c].ring_base    = {ctx_ring_base_hi_q[c], ctx_ring_base_lo_q[c], 6'b0};
      host_all_ctx_cfg[c].ring_log2    = ctx_ring_log2_q[c];
      host_all_ctx_cfg[c].save_base    = {ctx_save_base_q[c], 12'b0};
      for (int w = 0; w < NumWindows; w++) begin
        host_all_ctx_cfg[c].window[w].read_en = ctx_win_read_q[c][w];
        host_all_ctx_cfg[c].window[w].write_en = ctx_win_write_q[c][w];
        host_all_ctx_cfg[c].window[w].base_page = {
          ctx_win_base_hi_q[c][w], ctx_win_base_lo_q[c][w]
        };
        host_all_ctx_cfg[c].window[w].limit_page = {
          ctx_win_limit_hi_q[c][w], ctx_win_limit_lo_q[c][w]
        };
      end
    end
  end

  assign host_all_glb_cfg.quantum       = quantum_eff_q;
  assign host_all_glb_cfg.lp_read_tags  = lp_read_tags_q;
  assign host_all_glb_cfg.lp_write_tags = lp_write_tags_q;
  assign host_all_glb_cfg.hp_window     = hp_window_q;

  assign host_cmd_doorbell_valid        = doorbell_valid_q;
  assign host_cmd_doorbell_ctx          = doorbell_ctx_q;
  assign host_cmd_doorbell_tail         = doorbell_tail_q;
  assign host_cmd_ring_reset            = ring_reset_q;
  assign host_fault_reset_req           = reset_req_q;
  assign irq                            = irq_lines;

  // Protection and byte-lane address bits carry no meaning for this slave
  logic unused_bits;
  assign unused_bits = ^{s_axil_awprot, s_axil_arprot, axi_reg_wr_addr[1:0], axi_reg_rd_addr[1:0],
                         wr_dec.ctr};

endmodule
