// ============================================================================
// scn_host_if_ctx.sv
// Registers, interrupt and read words of one context
// ============================================================================

module scn_host_if_ctx
  import scn_pkg::*;
  import scn_host_if_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Write of this context, checks passed
    input logic                 wr_iso_apply,
    input logic                 wr_page_apply,
    input logic [PageAddrW-1:0] wr_offset,
    input logic [HostDataW-1:0] wr_data,
    input logic [HostStrbW-1:0] wr_strb,

    // Read words at the offset being read
    input  logic [PageAddrW-1:0] rd_offset,
    output logic [HostDataW-1:0] ctx_iso_word,
    output logic [HostDataW-1:0] ctx_page_word,

    // Configuration and status
    output scn_ctx_cfg_t ctx_cfg,
    output logic [WeightW-1:0] ctx_weight_raw,
    output logic ctx_busy,
    output logic ctx_ring_idle,
    output logic ctx_irq,

    // Side effects of the write
    output logic ctx_doorbell_fire,
    output logic ctx_ring_reset_fire,
    output logic ctx_reset_req_fire,

    // Command processor
    input logic [RingPtrW-1:0] cmd_host_tail,
    input logic [RingPtrW-1:0] cmd_host_head,
    input logic [RingPtrW-1:0] cmd_host_retire,
    input logic                cmd_host_done_irq,

    // Fault and counter unit
    input logic           fault_all_clear,
    input scn_ctx_state_e fault_host_state,
    input logic           fault_host_busy,
    input logic           fault_host_irq
);

  // ----------------------------------------------------------------------------
  // Register storage
  // ----------------------------------------------------------------------------

  logic                   enable_q;
  logic                   high_prio_q;
  logic [    WeightW-1:0] weight_q;
  logic [    WeightW-1:0] weight_eff_q;
  logic [NumGranules-1:0] granule_mask_q;
  logic [  StreamIdW-1:0] stream_id_q;
  logic [           31:0] wdog_limit_q;
  logic [           15:0] tb_rate_q;
  logic [           23:0] tb_depth_q;
  logic [           31:0] hp_budget_q;
  logic [ NumWindows-1:0] win_read_q;
  logic [ NumWindows-1:0] win_write_q;
  logic [           19:0] win_base_lo_q  [NumWindows];
  logic [ WinPageHiW-1:0] win_base_hi_q  [NumWindows];
  logic [           19:0] win_limit_lo_q [NumWindows];
  logic [ WinPageHiW-1:0] win_limit_hi_q [NumWindows];
  logic [           25:0] ring_base_lo_q;
  logic [RingBaseHiW-1:0] ring_base_hi_q;
  logic [            3:0] ring_log2_q;
  logic [  SaveBaseW-1:0] save_base_q;
  logic [            1:0] irq_status_q;
  logic [            1:0] irq_enable_q;
  logic                   busy_q;
  logic                   ring_idle_q;
  logic                   irq_q;

  // ----------------------------------------------------------------------------
  // Write decode
  // ----------------------------------------------------------------------------

  logic                   iso_window;

  assign iso_window = (wr_offset >= IsoWinFirst) && (wr_offset <= IsoWinLast);

  // ----------------------------------------------------------------------------
  // Control and isolation
  // ----------------------------------------------------------------------------

  logic [HostDataW-1:0] ctrl_new;
  logic [HostDataW-1:0] mask_new;
  logic [HostDataW-1:0] stream_new;
  logic [HostDataW-1:0] wdog_new;
  logic [HostDataW-1:0] tb_rate_new;
  logic [HostDataW-1:0] tb_depth_new;
  logic [HostDataW-1:0] hp_budget_new;

  assign ctrl_new = host_merge({20'b0, weight_q, 6'b0, high_prio_q, enable_q}, wr_data, wr_strb);
  assign mask_new = host_merge(granule_mask_q, wr_data, wr_strb);
  assign stream_new = host_merge({16'b0, stream_id_q}, wr_data, wr_strb);
  assign wdog_new = host_merge(wdog_limit_q, wr_data, wr_strb);
  assign tb_rate_new = host_merge({16'b0, tb_rate_q}, wr_data, wr_strb);
  assign tb_depth_new = host_merge({8'b0, tb_depth_q}, wr_data, wr_strb);
  assign hp_budget_new = host_merge(hp_budget_q, wr_data, wr_strb);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q     <= 1'b0;
      high_prio_q  <= 1'b0;
      weight_q     <= WeightW'(1);
      weight_eff_q <= WeightW'(1);
    end else if (wr_iso_apply && wr_offset == IsoCtrl) begin
      enable_q     <= ctrl_new[0];
      high_prio_q  <= ctrl_new[1];
      weight_q     <= ctrl_new[11:8];
      weight_eff_q <= (ctrl_new[11:8] == '0) ? WeightW'(1) : ctrl_new[11:8];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      granule_mask_q <= '0;
    end else if (wr_iso_apply && wr_offset == IsoMask) begin
      granule_mask_q <= mask_new;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_id_q <= '0;
    end else if (wr_iso_apply && wr_offset == IsoStream) begin
      stream_id_q <= stream_new[StreamIdW-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wdog_limit_q <= '0;
    end else if (wr_iso_apply && wr_offset == IsoWdog) begin
      wdog_limit_q <= wdog_new;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tb_rate_q <= '0;
    end else if (wr_iso_apply && wr_offset == IsoTbRate) begin
      tb_rate_q <= tb_rate_new[15:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tb_depth_q <= 24'h00_4000;
    end else if (wr_iso_apply && wr_offset == IsoTbDepth) begin
      tb_depth_q <= tb_depth_new[23:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hp_budget_q <= HpBudgetReset;
    end else if (wr_iso_apply && wr_offset == IsoHpBudget) begin
      hp_budget_q <= hp_budget_new;
    end
  end

  // ----------------------------------------------------------------------------
  // Windows
  // ----------------------------------------------------------------------------

  for (genvar w = 0; w < NumWindows; w++) begin : g_win
    logic                 win_hit;
    logic [HostDataW-1:0] base_lo_new;
    logic [HostDataW-1:0] base_hi_new;
    logic [HostDataW-1:0] limit_lo_new;
    logic [HostDataW-1:0] limit_hi_new;

    assign win_hit = wr_iso_apply && iso_window && (wr_offset[5:4] == 2'(w + 2));
    assign base_lo_new = host_merge(
        {win_base_lo_q[w], 10'b0, win_write_q[w], win_read_q[w]}, wr_data, wr_strb
    );
    assign base_hi_new = host_merge({16'b0, win_base_hi_q[w]}, wr_data, wr_strb);
    assign limit_lo_new = host_merge({win_limit_lo_q[w], 12'b0}, wr_data, wr_strb);
    assign limit_hi_new = host_merge({16'b0, win_limit_hi_q[w]}, wr_data, wr_strb);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        win_read_q[w]    <= 1'b0;
        win_write_q[w]   <= 1'b0;
        win_base_lo_q[w] <= '0;
      end else if (win_hit && wr_offset[3:2] == WinBaseLo) begin
        win_read_q[w]    <= base_lo_new[0];
        win_write_q[w]   <= base_lo_new[1];
        win_base_lo_q[w] <= base_lo_new[31:12];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        win_base_hi_q[w] <= '0;
      end else if (win_hit && wr_offset[3:2] == WinBaseHi) begin
        win_base_hi_q[w] <= base_hi_new[15:0];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        win_limit_lo_q[w] <= '0;
      end else if (win_hit && wr_offset[3:2] == WinLimitLo) begin
        win_limit_lo_q[w] <= limit_lo_new[31:12];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        win_limit_hi_q[w] <= '0;
      end else if (win_hit && wr_offset[3:2] == WinLimitHi) begin
        win_limit_hi_q[w] <= limit_hi_new[15:0];
      end
    end

    logic unused_window_bits;
    assign unused_window_bits = ^{base_lo_new[11:2], base_hi_new[31:16], limit_lo_new[11:0],
                                  limit_hi_new[31:16]};
  end

  // ----------------------------------------------------------------------------
  // Ring and save area
  // ----------------------------------------------------------------------------

  logic [HostDataW-1:0] ring_lo_new;
  logic [HostDataW-1:0] ring_hi_new;
  logic [HostDataW-1:0] ring_size_new;
  logic [HostDataW-1:0] save_base_new;

  assign ring_lo_new   = host_merge({ring_base_lo_q, 6'b0}, wr_data, wr_strb);
  assign ring_hi_new   = host_merge({16'b0, ring_base_hi_q}, wr_data, wr_strb);
  assign ring_size_new = host_merge({28'b0, ring_log2_q}, wr_data, wr_strb);
  assign save_base_new = host_merge({12'b0, save_base_q, 12'b0}, wr_data, wr_strb);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_base_lo_q <= '0;
    end else if (wr_page_apply && wr_offset == PageRingLo) begin
      ring_base_lo_q <= ring_lo_new[31:6];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_base_hi_q <= '0;
    end else if (wr_page_apply && wr_offset == PageRingHi) begin
      ring_base_hi_q <= ring_hi_new[15:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_log2_q <= RingLog2Low;
    end else if (wr_page_apply && wr_offset == PageRingSize) begin
      if (ring_size_new[3:0] < RingLog2Low) begin
        ring_log2_q <= RingLog2Low;
      end else if (ring_size_new[3:0] > RingLog2High) begin
        ring_log2_q <= RingLog2High;
      end else begin
        ring_log2_q <= ring_size_new[3:0];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      save_base_q <= '0;
    end else if (wr_page_apply && wr_offset == PageSaveBase) begin
      save_base_q <= save_base_new[SpadAddrW-1:12];
    end
  end

  // ----------------------------------------------------------------------------
  // Interrupt status and enable
  // ----------------------------------------------------------------------------

  logic [          1:0] irq_set;
  logic [          1:0] irq_clear;
  logic [          1:0] irq_status_d;
  logic [          1:0] irq_enable_d;
  logic                 irq_enable_we;
  logic [HostDataW-1:0] irq_enable_new;

  assign irq_set = {fault_host_irq, cmd_host_done_irq};
  assign irq_clear = (wr_page_apply && wr_offset == PageIrqStatus) ?
      (wr_data[1:0] & {2{wr_strb[0]}}) : 2'b00;
  assign irq_enable_we = wr_page_apply && wr_offset == PageIrqEnable;
  assign irq_enable_new = host_merge({30'b0, irq_enable_q}, wr_data, wr_strb);

  // A set in the same cycle as a clear or a context reset wins
  assign irq_status_d = fault_all_clear ? irq_set : ((irq_status_q & ~irq_clear) | irq_set);
  assign irq_enable_d = irq_enable_we ? irq_enable_new[1:0] : irq_enable_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
    end else if (fault_all_clear || |irq_set || |irq_clear) begin
      irq_status_q <= irq_status_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_enable_q <= '0;
    end else if (irq_enable_we) begin
      irq_enable_q <= irq_enable_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |(irq_status_d & irq_enable_d);
    end
  end

  // ----------------------------------------------------------------------------
  // Status seen by the write checks
  // ----------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q      <= 1'b0;
      ring_idle_q <= 1'b1;
    end else begin
      busy_q      <= fault_host_busy || (cmd_host_tail != cmd_host_retire);
      ring_idle_q <= (cmd_host_tail == cmd_host_head) && (cmd_host_head == cmd_host_retire);
    end
  end

  // ----------------------------------------------------------------------------
  // Side effects
  // ----------------------------------------------------------------------------

  assign ctx_doorbell_fire = wr_page_apply && wr_offset == PageDoorbell &&
      fault_host_state != CTX_DISABLED;
  assign ctx_ring_reset_fire = wr_page_apply &&
      (wr_offset == PageRingLo || wr_offset == PageRingHi || wr_offset == PageRingSize);
  assign ctx_reset_req_fire = (wr_iso_apply && wr_offset == IsoCtrl && wr_data[16] && wr_strb[2])
      || (wr_page_apply && wr_offset == PageControl && wr_data[0] && wr_strb[0]);

  // ----------------------------------------------------------------------------
  // Read words
  // ----------------------------------------------------------------------------

  // Isolation block
  always_comb begin
    logic [1:0] window;
    window       = 2'(rd_offset[5:4] - 2'd2);
    ctx_iso_word = '0;
    if (rd_offset >= IsoWinFirst && rd_offset <= IsoWinLast) begin
      case (rd_offset[3:2])
        WinBaseLo: begin
          ctx_iso_word = {win_base_lo_q[window], 10'b0, win_write_q[window], win_read_q[window]};
        end
        WinBaseHi:  ctx_iso_word = {16'b0, win_base_hi_q[window]};
        WinLimitLo: ctx_iso_word = {win_limit_lo_q[window], 12'b0};
        default:    ctx_iso_word = {16'b0, win_limit_hi_q[window]};
      endcase
    end else begin
      case (rd_offset)
        IsoCtrl:     ctx_iso_word = {20'b0, weight_q, 6'b0, high_prio_q, enable_q};
        IsoMask:     ctx_iso_word = granule_mask_q;
        IsoStream:   ctx_iso_word = {16'b0, stream_id_q};
        IsoWdog:     ctx_iso_word = wdog_limit_q;
        IsoTbRate:   ctx_iso_word = {16'b0, tb_rate_q};
        IsoTbDepth:  ctx_iso_word = {8'b0, tb_depth_q};
        IsoHpBudget: ctx_iso_word = hp_budget_q;
        default:     ctx_iso_word = '0;
      endcase
    end
  end

  // Context page. The syndrome and counter words are read from the fault
  // unit instead.
  always_comb begin
    ctx_page_word = '0;
    case (rd_offset)
      PageTail:      ctx_page_word = {19'b0, cmd_host_tail};
      PageHead:      ctx_page_word = {19'b0, cmd_host_head};
      PageRetire:    ctx_page_word = {19'b0, cmd_host_retire};
      PageRingLo:    ctx_page_word = {ring_base_lo_q, 6'b0};
      PageRingHi:    ctx_page_word = {16'b0, ring_base_hi_q};
      PageRingSize:  ctx_page_word = {28'b0, ring_log2_q};
      PageSaveBase:  ctx_page_word = {12'b0, save_base_q, 12'b0};
      PageStatus:    ctx_page_word = {28'b0, busy_q, fault_host_state};
      PageIrqStatus: ctx_page_word = {30'b0, irq_status_q};
      PageIrqEnable: ctx_page_word = {30'b0, irq_enable_q};
      default:       ctx_page_word = '0;
    endcase
  end

  // ----------------------------------------------------------------------------
  // Outputs
  // ----------------------------------------------------------------------------

  always_comb begin
    ctx_cfg              = '0;
    ctx_cfg.enable       = enable_q;
    ctx_cfg.high_prio    = high_prio_q;
    ctx_cfg.weight       = weight_eff_q;
    ctx_cfg.granule_mask = granule_mask_q;
    ctx_cfg.stream_id    = stream_id_q;
    ctx_cfg.wdog_limit   = wdog_limit_q;
    ctx_cfg.tb_rate      = tb_rate_q;
    ctx_cfg.tb_depth     = tb_depth_q;
    ctx_cfg.hp_budget    = hp_budget_q;
    ctx_cfg.ring_base    = {ring_base_hi_q, ring_base_lo_q, 6'b0};
    ctx_cfg.ring_log2    = ring_log2_q;
    ctx_cfg.save_base    = {save_base_q, 12'b0};
    for (int w = 0; w < NumWindows; w++) begin
      ctx_cfg.window[w].read_en    = win_read_q[w];
      ctx_cfg.window[w].write_en   = win_write_q[w];
      ctx_cfg.window[w].base_page  = {win_base_hi_q[w], win_base_lo_q[w]};
      ctx_cfg.window[w].limit_page = {win_limit_hi_q[w], win_limit_lo_q[w]};
    end
  end

  assign ctx_weight_raw = weight_q;
  assign ctx_busy       = busy_q;
  assign ctx_ring_idle  = ring_idle_q;
  assign ctx_irq        = irq_q;

  // Merged words are wider than their fields
  logic unused_bits;
  assign unused_bits = ^{ctrl_new[31:12], ctrl_new[7:2], stream_new[31:16], tb_rate_new[31:16],
                         tb_depth_new[31:24], ring_lo_new[5:0], ring_hi_new[31:16],
                         ring_size_new[31:4], save_base_new[31:20], save_base_new[11:0],
                         irq_enable_new[31:2]};

endmodule
