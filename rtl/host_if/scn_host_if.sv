// ============================================================================
// scn_host_if.sv
// Host register file, page decode and interrupt lines
// ============================================================================

module scn_host_if
  import scn_pkg::*;
  import scn_host_if_pkg::*;
#(
    parameter int unsigned NUM_CTX = NumCtx
) (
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
    output logic [  NUM_CTX-1:0] irq,

    // Configuration
    output scn_ctx_cfg_t [NUM_CTX-1:0] host_all_ctx_cfg,
    output scn_glb_cfg_t               host_all_glb_cfg,

    // Command processor
    output logic                              host_cmd_doorbell_valid,
    output logic [    CtxW-1:0]               host_cmd_doorbell_ctx,
    output logic [RingPtrW-1:0]               host_cmd_doorbell_tail,
    output logic [ NUM_CTX-1:0]               host_cmd_ring_reset,
    input  logic [ NUM_CTX-1:0][RingPtrW-1:0] cmd_host_tail,
    input  logic [ NUM_CTX-1:0][RingPtrW-1:0] cmd_host_head,
    input  logic [ NUM_CTX-1:0][RingPtrW-1:0] cmd_host_retire,
    input  logic [ NUM_CTX-1:0]               cmd_host_done_irq,

    // Fault and counter unit
    output logic           [NUM_CTX-1:0] host_fault_reset_req,
    input  logic           [NUM_CTX-1:0] fault_all_clear,
    input  scn_ctx_state_e [NUM_CTX-1:0] fault_host_state,
    input  logic           [NUM_CTX-1:0] fault_host_busy,
    input  logic           [NUM_CTX-1:0] fault_host_irq,

    // Syndrome and counter reads
    output logic                  host_fault_rd_valid,
    output logic [      CtxW-1:0] host_fault_rd_ctx,
    output logic [FaultWordW-1:0] host_fault_rd_word,
    input  logic                  fault_host_rd_valid,
    input  logic [ HostDataW-1:0] fault_host_rd_data
);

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
  logic                 reg_axi_rd_done;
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
      .reg_axi_rd_done (reg_axi_rd_done),
      .reg_axi_rd_data (reg_axi_rd_data),
      .reg_axi_rd_resp (reg_axi_rd_resp)
  );

  // ----------------------------------------------------------------------------
  // Address decode
  // ----------------------------------------------------------------------------

  host_dec_t wr_dec;
  host_dec_t rd_dec;
  host_dec_t wr_dec_raw;
  host_dec_t rd_dec_raw;
  logic      wr_absent;
  logic      rd_absent;

  assign wr_dec_raw = host_decode(axi_reg_wr_addr[HostAddrW-1:2]);
  assign rd_dec_raw = host_decode(axi_reg_rd_addr[HostAddrW-1:2]);

  // A build with fewer contexts answers the pages of the missing ones with
  // DECERR
  if (NUM_CTX < (1 << CtxW)) begin : g_absent
    assign wr_absent = (wr_dec_raw.iso || wr_dec_raw.ctr || wr_dec_raw.page)
        && 32'(wr_dec_raw.ctx) >= NUM_CTX;
    assign rd_absent = (rd_dec_raw.iso || rd_dec_raw.ctr || rd_dec_raw.page)
        && 32'(rd_dec_raw.ctx) >= NUM_CTX;
  end else begin : g_present
    assign wr_absent = 1'b0;
    assign rd_absent = 1'b0;
  end

  always_comb begin
    wr_dec = wr_dec_raw;
    rd_dec = rd_dec_raw;
    if (wr_absent) begin
      wr_dec = '0;
      wr_dec.decerr = 1'b1;
    end
    if (rd_absent) begin
      rd_dec = '0;
      rd_dec.decerr = 1'b1;
    end
  end

  // ----------------------------------------------------------------------------
  // Contexts
  // ----------------------------------------------------------------------------

  logic [NUM_CTX-1:0]                ctx_iso_apply;
  logic [NUM_CTX-1:0]                ctx_page_apply;
  logic [NUM_CTX-1:0][HostDataW-1:0] ctx_iso_word;
  logic [NUM_CTX-1:0][HostDataW-1:0] ctx_page_word;
  logic [NUM_CTX-1:0][  WeightW-1:0] ctx_weight_raw;
  logic [NUM_CTX-1:0]                ctx_busy;
  logic [NUM_CTX-1:0]                ctx_ring_idle;
  logic [NUM_CTX-1:0]                ctx_irq;
  logic [NUM_CTX-1:0]                doorbell_fire;
  logic [NUM_CTX-1:0]                ring_reset_fire;
  logic [NUM_CTX-1:0]                reset_req_fire;
  logic [NUM_CTX-1:0]                enable_lines;
  logic                              wr_apply;

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_ctx
    assign ctx_iso_apply[c]  = wr_apply && wr_dec.iso && (wr_dec.ctx == CtxW'(c));
    assign ctx_page_apply[c] = wr_apply && wr_dec.page && (wr_dec.ctx == CtxW'(c));

    scn_host_if_ctx u_ctx (
        .clk                (clk),
        .rst_n              (rst_n),
        .wr_iso_apply       (ctx_iso_apply[c]),
        .wr_page_apply      (ctx_page_apply[c]),
        .wr_offset          (wr_dec.offset),
        .wr_data            (axi_reg_wr_data),
        .wr_strb            (axi_reg_wr_strb),
        .rd_offset          (rd_dec.offset),
        .ctx_iso_word       (ctx_iso_word[c]),
        .ctx_page_word      (ctx_page_word[c]),
        .ctx_cfg            (host_all_ctx_cfg[c]),
        .ctx_weight_raw     (ctx_weight_raw[c]),
        .ctx_busy           (ctx_busy[c]),
        .ctx_ring_idle      (ctx_ring_idle[c]),
        .ctx_irq            (ctx_irq[c]),
        .ctx_doorbell_fire  (doorbell_fire[c]),
        .ctx_ring_reset_fire(ring_reset_fire[c]),
        .ctx_reset_req_fire (reset_req_fire[c]),
        .cmd_host_tail      (cmd_host_tail[c]),
        .cmd_host_head      (cmd_host_head[c]),
        .cmd_host_retire    (cmd_host_retire[c]),
        .cmd_host_done_irq  (cmd_host_done_irq[c]),
        .fault_all_clear    (fault_all_clear[c]),
        .fault_host_state   (fault_host_state[c]),
        .fault_host_busy    (fault_host_busy[c]),
        .fault_host_irq     (fault_host_irq[c])
    );

    assign enable_lines[c] = host_all_ctx_cfg[c].enable;
  end

  // ----------------------------------------------------------------------------
  // Write checks
  // ----------------------------------------------------------------------------

  // Only the control and mask words of the context written enter the checks,
  // merged with the write data like the registers themselves
  logic                             wr_any_strobe;
  logic           [  HostDataW-1:0] wr_ctrl_new;
  logic           [  HostDataW-1:0] wr_mask_new;
  logic           [NumGranules-1:0] wr_own_mask;
  logic           [NumGranules-1:0] wr_other_masks;
  logic                             wr_enabled;
  logic                             wr_high_prio;
  logic                             wr_busy;
  logic                             wr_ring_idle;
  scn_ctx_state_e                   wr_state;
  logic                             wr_iso_window;
  logic                             wr_iso_error;
  logic                             wr_page_error;
  logic                             wr_ring_reg;
  logic                             wr_ring_writable;
  logic                             wr_error;
  logic           [   RingPtrW-1:0] wr_doorbell_tail;

  assign wr_any_strobe = |axi_reg_wr_strb;
  assign wr_enabled = host_all_ctx_cfg[wr_dec.ctx].enable;
  assign wr_high_prio = host_all_ctx_cfg[wr_dec.ctx].high_prio;
  assign wr_own_mask = host_all_ctx_cfg[wr_dec.ctx].granule_mask;
  assign wr_busy = ctx_busy[wr_dec.ctx];
  assign wr_ring_idle = ctx_ring_idle[wr_dec.ctx];
  assign wr_state = fault_host_state[wr_dec.ctx];
  assign wr_iso_window = (wr_dec.offset >= IsoWinFirst) && (wr_dec.offset <= IsoWinLast);

  assign wr_ctrl_new = host_merge(
      {
        20'b0, ctx_weight_raw[wr_dec.ctx], 6'b0, wr_high_prio, wr_enabled
      },
      axi_reg_wr_data,
      axi_reg_wr_strb
  );
  assign wr_mask_new = host_merge(wr_own_mask, axi_reg_wr_data, axi_reg_wr_strb);

  // Masks of the enabled contexts other than the one written
  always_comb begin
    wr_other_masks = '0;
    for (int j = 0; j < NUM_CTX; j++) begin
      if (enable_lines[j] && wr_dec.ctx != CtxW'(j)) begin
        wr_other_masks = wr_other_masks | host_all_ctx_cfg[j].granule_mask;
      end
    end
  end

  // Isolation registers are frozen while enabled. An enable needs a mask
  // disjoint from every enabled context, and a disable needs an idle context.
  always_comb begin
    wr_iso_error = 1'b0;
    case (wr_dec.offset)
      IsoCtrl: begin
        wr_iso_error = (wr_enabled && wr_ctrl_new[1] != wr_high_prio)
            || (!wr_enabled && wr_ctrl_new[0] && |(wr_own_mask & wr_other_masks))
            || (wr_enabled && !wr_ctrl_new[0] && wr_busy);
      end
      IsoMask:   wr_iso_error = wr_enabled || |(wr_mask_new & wr_other_masks);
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

  // Unstrobed doorbell bytes keep the current tail
  assign wr_doorbell_tail = RingPtrW'(host_merge(
      {19'b0, cmd_host_tail[wr_dec.ctx]}, axi_reg_wr_data, axi_reg_wr_strb
  ));

  // ----------------------------------------------------------------------------
  // Global registers
  // ----------------------------------------------------------------------------

  logic [         15:0] quantum_q;
  logic [         15:0] quantum_eff_q;
  logic [          5:0] lp_read_tags_q;
  logic [          4:0] lp_write_tags_q;
  logic [         31:0] hp_window_q;
  logic                 glb_apply;
  logic [HostDataW-1:0] quantum_new;
  logic [HostDataW-1:0] lp_tags_new;
  logic [HostDataW-1:0] hp_window_new;

  assign glb_apply = wr_apply && wr_dec.glb;
  assign quantum_new = host_merge({16'b0, quantum_q}, axi_reg_wr_data, axi_reg_wr_strb);
  assign lp_tags_new = host_merge(
      {19'b0, lp_write_tags_q, 2'b0, lp_read_tags_q}, axi_reg_wr_data, axi_reg_wr_strb
  );
  assign hp_window_new = host_merge(hp_window_q, axi_reg_wr_data, axi_reg_wr_strb);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quantum_q     <= QuantumReset;
      quantum_eff_q <= QuantumReset;
    end else if (glb_apply && wr_dec.offset == GlbQuantum) begin
      quantum_q     <= quantum_new[15:0];
      quantum_eff_q <= (quantum_new[15:0] == '0) ? 16'd1 : quantum_new[15:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lp_read_tags_q  <= LpReadTagsReset;
      lp_write_tags_q <= LpWriteTagsReset;
    end else if (glb_apply && wr_dec.offset == GlbLpTags) begin
      lp_read_tags_q  <= (lp_tags_new[5:0] > LpReadMax) ? LpReadMax : lp_tags_new[5:0];
      lp_write_tags_q <= (lp_tags_new[12:8] > LpWriteMax) ? LpWriteMax : lp_tags_new[12:8];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hp_window_q <= HpWindowReset;
    end else if (glb_apply && wr_dec.offset == GlbHpWindow) begin
      hp_window_q <= hp_window_new;
    end
  end

  // ----------------------------------------------------------------------------
  // Pulses to other units
  // ----------------------------------------------------------------------------

  logic                doorbell_valid_q;
  logic [    CtxW-1:0] doorbell_ctx_q;
  logic [RingPtrW-1:0] doorbell_tail_q;
  logic [ NUM_CTX-1:0] ring_reset_q;
  logic [ NUM_CTX-1:0] reset_req_q;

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

  logic [  HostDataW-1:0] glb_word;
  logic [  HostDataW-1:0] rd_word_d;
  logic [  HostDataW-1:0] rd_word_q;
  logic [            1:0] rd_resp_q;
  logic                   rd_done_q;
  logic [(1 << CtxW)-1:0] status_busy;
  logic [(1 << CtxW)-1:0] status_irq;

  always_comb begin
    status_busy = '0;
    status_irq = '0;
    status_busy[NUM_CTX-1:0] = ctx_busy;
    status_irq[NUM_CTX-1:0] = ctx_irq;
  end

  always_comb begin
    glb_word = '0;
    case (rd_dec.offset)
      GlbId:        glb_word = IdValue;
      GlbQuantum:   glb_word = {16'b0, quantum_q};
      GlbLpTags:    glb_word = {19'b0, lp_write_tags_q, 2'b0, lp_read_tags_q};
      GlbHpWindow:  glb_word = hp_window_q;
      GlbCtxStatus: glb_word = {16'b0, status_irq, status_busy};
      default:      glb_word = '0;
    endcase
  end

  always_comb begin
    rd_word_d = '0;
    if (rd_dec.glb) begin
      rd_word_d = glb_word;
    end else if (rd_dec.iso) begin
      rd_word_d = ctx_iso_word[rd_dec.ctx];
    end else if (rd_dec.page) begin
      rd_word_d = ctx_page_word[rd_dec.ctx];
    end
  end

  // Syndrome and counter words
  logic                  rd_fault;
  logic [FaultWordW-1:0] rd_fault_word;
  logic                  fault_rd_valid_q;
  logic [      CtxW-1:0] fault_rd_ctx_q;
  logic [FaultWordW-1:0] fault_rd_word_q;

  assign rd_fault = rd_dec.ctr || (rd_dec.page && (rd_dec.offset == PageCause
      || rd_dec.offset == PageAddrLo || rd_dec.offset == PageAddrHi
      || (rd_dec.offset >= PageCtrFirst && rd_dec.offset <= PageCtrLast)));

  assign rd_fault_word = rd_dec.ctr ? FaultWordBusyLo + FaultWordW'(rd_dec.offset[4:2])
      : rd_dec.offset[FaultWordW+1:2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fault_rd_valid_q <= 1'b0;
    end else begin
      fault_rd_valid_q <= axi_reg_rd_valid && rd_fault;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fault_rd_ctx_q  <= '0;
      fault_rd_word_q <= '0;
    end else if (axi_reg_rd_valid && rd_fault) begin
      fault_rd_ctx_q  <= rd_dec.ctx;
      fault_rd_word_q <= rd_fault_word;
    end
  end

  // Local words are taken in the sampling cycle, and a fault unit word when
  // its answer arrives
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_done_q <= 1'b0;
    end else begin
      rd_done_q <= (axi_reg_rd_valid && !rd_fault) || fault_host_rd_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_word_q <= '0;
    end else if (axi_reg_rd_valid && !rd_fault) begin
      rd_word_q <= rd_word_d;
    end else if (fault_host_rd_valid) begin
      rd_word_q <= fault_host_rd_data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_resp_q <= AxiRespOkay;
    end else if (axi_reg_rd_valid) begin
      rd_resp_q <= rd_dec.decerr ? AxiRespDecErr : AxiRespOkay;
    end
  end

  assign reg_axi_rd_done                = rd_done_q;
  assign reg_axi_rd_data                = rd_word_q;
  assign reg_axi_rd_resp                = rd_resp_q;

  assign host_fault_rd_valid            = fault_rd_valid_q;
  assign host_fault_rd_ctx              = fault_rd_ctx_q;
  assign host_fault_rd_word             = fault_rd_word_q;

  // ----------------------------------------------------------------------------
  // Outputs
  // ----------------------------------------------------------------------------

  assign host_all_glb_cfg.quantum       = quantum_eff_q;
  assign host_all_glb_cfg.lp_read_tags  = lp_read_tags_q;
  assign host_all_glb_cfg.lp_write_tags = lp_write_tags_q;
  assign host_all_glb_cfg.hp_window     = hp_window_q;

  assign host_cmd_doorbell_valid        = doorbell_valid_q;
  assign host_cmd_doorbell_ctx          = doorbell_ctx_q;
  assign host_cmd_doorbell_tail         = doorbell_tail_q;
  assign host_cmd_ring_reset            = ring_reset_q;
  assign host_fault_reset_req           = reset_req_q;
  assign irq                            = ctx_irq;

  // Protection and byte-lane address bits carry no meaning for this slave
  logic unused_bits;
  assign unused_bits = ^{s_axil_awprot, s_axil_arprot, axi_reg_wr_addr[1:0], axi_reg_rd_addr[1:0],
                         wr_dec.ctr, wr_ctrl_new[31:2], quantum_new[31:16], lp_tags_new[31:13],
                         lp_tags_new[7:6]};

endmodule
