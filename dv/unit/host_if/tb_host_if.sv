// ============================================================================
// tb_host_if.sv
// Register model test of scn_host_if
// ============================================================================

module tb_host_if;
  import scn_pkg::*;
  import scn_host_if_pkg::FaultWordW;
  import scn_host_if_pkg::FaultReadLatency;

  localparam string TestName = "host_if";
  localparam int unsigned Ctxs = 8;
  localparam int unsigned RandomOps = 6000;
  localparam int unsigned AccessTimeout = 400;
  localparam int unsigned Watchdog = 2_000_000;

  // Register offsets, taken from the register tables
  localparam bit [15:0] MgrId = 16'h000;
  localparam bit [15:0] MgrQuantum = 16'h004;
  localparam bit [15:0] MgrLpTags = 16'h008;
  localparam bit [15:0] MgrHpWindow = 16'h00C;
  localparam bit [15:0] MgrCtxStatus = 16'h010;
  localparam bit [15:0] CtxDoorbell = 16'h000;
  localparam bit [15:0] CtxTail = 16'h004;
  localparam bit [15:0] CtxHead = 16'h008;
  localparam bit [15:0] CtxRetire = 16'h00C;
  localparam bit [15:0] CtxRingLo = 16'h010;
  localparam bit [15:0] CtxRingHi = 16'h014;
  localparam bit [15:0] CtxRingSize = 16'h018;
  localparam bit [15:0] CtxSaveBase = 16'h01C;
  localparam bit [15:0] CtxStatus = 16'h020;
  localparam bit [15:0] CtxControl = 16'h024;
  localparam bit [15:0] CtxIrqStatus = 16'h028;
  localparam bit [15:0] CtxIrqEnable = 16'h02C;
  localparam bit [15:0] CtxCause = 16'h030;
  localparam bit [15:0] CtxAddrLo = 16'h034;
  localparam bit [15:0] CtxAddrHi = 16'h038;

  // Cycles from the read address handshake to the read response of an idle
  // port, for registers of the host interface and for those of the fault unit
  localparam int unsigned LocalReadCycles = 3;
  localparam int unsigned FaultReadCycles = 6;
  localparam int unsigned StreamReadCycles = 16;

  localparam bit [1:0] Okay = 2'b00;
  localparam bit [1:0] SlvErr = 2'b10;
  localparam bit [1:0] DecErr = 2'b11;

  // ----------------------------------------------------------------------------
  // DUT
  // ----------------------------------------------------------------------------

  logic                                          clk;
  logic                                          rst_n;
  logic                                          awvalid;
  logic                                          awready;
  logic           [          15:0]               awaddr;
  logic                                          wvalid;
  logic                                          wready;
  logic           [          31:0]               wdata;
  logic           [           3:0]               wstrb;
  logic                                          bvalid;
  logic                                          bready;
  logic           [           1:0]               bresp;
  logic                                          arvalid;
  logic                                          arready;
  logic           [          15:0]               araddr;
  logic                                          rvalid;
  logic                                          rready;
  logic           [          31:0]               rdata;
  logic           [           1:0]               rresp;
  logic           [    NumCtx-1:0]               irq;
  scn_ctx_cfg_t   [    NumCtx-1:0]               ctx_cfg;
  scn_glb_cfg_t                                  glb_cfg;
  logic                                          doorbell_valid;
  logic           [      CtxW-1:0]               doorbell_ctx;
  logic           [  RingPtrW-1:0]               doorbell_tail;
  logic           [    NumCtx-1:0]               ring_reset;
  logic           [    NumCtx-1:0]               reset_req;
  logic           [    NumCtx-1:0][RingPtrW-1:0] env_tail;
  logic           [    NumCtx-1:0][RingPtrW-1:0] env_head;
  logic           [    NumCtx-1:0][RingPtrW-1:0] env_retire;
  logic           [    NumCtx-1:0]               env_done_irq;
  logic           [    NumCtx-1:0]               env_clear;
  scn_ctx_state_e [    NumCtx-1:0]               env_state;
  logic           [    NumCtx-1:0]               env_busy;
  scn_fault_t     [    NumCtx-1:0]               env_syndrome;
  logic           [    NumCtx-1:0]               env_overflow;
  logic           [    NumCtx-1:0]               env_fault_irq;
  logic           [    NumCtx-1:0][CounterW-1:0] env_busy_cycles;
  logic           [    NumCtx-1:0][CounterW-1:0] env_stall_cycles;
  logic           [    NumCtx-1:0][CounterW-1:0] env_read_bytes;
  logic           [    NumCtx-1:0][CounterW-1:0] env_write_bytes;
  logic                                          port_req_valid;
  logic           [      CtxW-1:0]               port_req_ctx;
  logic           [FaultWordW-1:0]               port_req_word;
  logic                                          port_answer_valid;
  logic           [          31:0]               port_answer_data;

  scn_host_if u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .s_axil_awvalid         (awvalid),
      .s_axil_awready         (awready),
      .s_axil_awaddr          (awaddr),
      .s_axil_awprot          (3'b000),
      .s_axil_wvalid          (wvalid),
      .s_axil_wready          (wready),
      .s_axil_wdata           (wdata),
      .s_axil_wstrb           (wstrb),
      .s_axil_bvalid          (bvalid),
      .s_axil_bready          (bready),
      .s_axil_bresp           (bresp),
      .s_axil_arvalid         (arvalid),
      .s_axil_arready         (arready),
      .s_axil_araddr          (araddr),
      .s_axil_arprot          (3'b000),
      .s_axil_rvalid          (rvalid),
      .s_axil_rready          (rready),
      .s_axil_rdata           (rdata),
      .s_axil_rresp           (rresp),
      .irq                    (irq),
      .host_all_ctx_cfg       (ctx_cfg),
      .host_all_glb_cfg       (glb_cfg),
      .host_cmd_doorbell_valid(doorbell_valid),
      .host_cmd_doorbell_ctx  (doorbell_ctx),
      .host_cmd_doorbell_tail (doorbell_tail),
      .host_cmd_ring_reset    (ring_reset),
      .cmd_host_tail          (env_tail),
      .cmd_host_head          (env_head),
      .cmd_host_retire        (env_retire),
      .cmd_host_done_irq      (env_done_irq),
      .host_fault_reset_req   (reset_req),
      .fault_all_clear        (env_clear),
      .fault_host_state       (env_state),
      .fault_host_busy        (env_busy),
      .fault_host_irq         (env_fault_irq),
      .host_fault_rd_valid    (port_req_valid),
      .host_fault_rd_ctx      (port_req_ctx),
      .host_fault_rd_word     (port_req_word),
      .fault_host_rd_valid    (port_answer_valid),
      .fault_host_rd_data     (port_answer_data)
  );

  // ----------------------------------------------------------------------------
  // Clock, watchdog and failure
  // ----------------------------------------------------------------------------

  task automatic fail(input string reason);
    $display("TEST %s FAIL: %s", TestName, reason);
    $fatal(1);
  endtask

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    repeat (Watchdog) @(posedge clk);
    fail("watchdog expired");
  end

  // ----------------------------------------------------------------------------
  // Register model
  // ----------------------------------------------------------------------------

  // Words as software reads them
  bit          [31:0] m_quantum;
  bit          [31:0] m_lp_tags;
  bit          [31:0] m_hp_window;
  bit          [31:0] m_iso                [Ctxs] [24];
  bit          [31:0] m_ring_lo            [Ctxs];
  bit          [31:0] m_ring_hi            [Ctxs];
  bit          [31:0] m_ring_size          [Ctxs];
  bit          [31:0] m_save               [Ctxs];
  bit          [ 1:0] m_irq_stat           [Ctxs];
  bit          [ 1:0] m_irq_en             [Ctxs];

  // Pulses the model expects from the last write
  bit                 x_doorbell;
  bit          [ 2:0] x_doorbell_ctx;
  bit          [12:0] x_doorbell_tail;
  bit          [ 7:0] x_ring_reset;
  bit          [ 7:0] x_reset_req;

  // Pulses seen at the outputs
  int unsigned        o_doorbells;
  bit          [ 2:0] o_doorbell_ctx;
  bit          [12:0] o_doorbell_tail;
  bit          [ 7:0] o_ring_reset;
  bit          [ 7:0] o_reset_req;
  int unsigned        o_reset_req_count;

  // Coverage of the interesting cases
  int unsigned        cov_slverr_iso;
  int unsigned        cov_slverr_overlap;
  int unsigned        cov_slverr_enable;
  int unsigned        cov_slverr_disable;
  int unsigned        cov_slverr_resetting;
  int unsigned        cov_slverr_ring;
  int unsigned        cov_decerr;
  int unsigned        cov_same_cycle;
  int unsigned        cov_overlap;
  int unsigned        cov_irq_race;
  int unsigned        cov_reset_mid;
  int unsigned        cov_first_cycle;
  int unsigned        cov_doorbell;
  int unsigned        cov_doorbell_ignored;
  int unsigned        cov_partial_strobe;
  int unsigned        cov_zero_strobe;
  int unsigned        cov_irq_line;
  int unsigned        cov_fault_read;

  function automatic void model_reset();
    m_quantum   = 32'h0000_0100;
    m_lp_tags   = 32'h0000_040E;
    m_hp_window = 32'h0001_86A0;
    for (int c = 0; c < Ctxs; c++) begin
      for (int r = 0; r < 24; r++) m_iso[c][r] = '0;
      m_iso[c][0]    = 32'h0000_0100;
      m_iso[c][5]    = 32'h0000_4000;
      m_iso[c][6]    = 32'h0000_C350;
      m_ring_lo[c]   = '0;
      m_ring_hi[c]   = '0;
      m_ring_size[c] = 32'h4;
      m_save[c]      = '0;
      m_irq_stat[c]  = '0;
      m_irq_en[c]    = '0;
    end
  endfunction

  function automatic bit [31:0] strobe_mask(input bit [3:0] strb);
    bit [31:0] mask;
    for (int b = 0; b < 4; b++) mask[8*b+:8] = {8{strb[b]}};
    return mask;
  endfunction

  function automatic bit env_busy_bit(input int c);
    return env_busy[c] || (env_tail[c] != env_retire[c]);
  endfunction

  function automatic bit [31:0] counter_word(input int c, input int index);
    bit [47:0] value;
    case (index / 2)
      0: value = env_busy_cycles[c];
      1: value = env_stall_cycles[c];
      2: value = env_read_bytes[c];
      default: value = env_write_bytes[c];
    endcase
    return (index % 2 == 0) ? value[31:0] : {16'b0, value[47:32]};
  endfunction

  function automatic bit [7:0] irq_lines_expected();
    bit [7:0] lines;
    for (int c = 0; c < Ctxs; c++) lines[c] = |(m_irq_stat[c] & m_irq_en[c]);
    return lines;
  endfunction

  // Expected read data and response
  function automatic void model_read(input bit [15:0] addr, output bit [31:0] data,
                                     output bit [1:0] resp);
    int unsigned off;
    int unsigned c;
    data = '0;
    resp = Okay;
    off  = addr & 16'h0FFC;
    if (addr >= 16'h9000) begin
      resp = DecErr;
    end else if (addr < 16'h1000) begin
      if (off < 'h100) begin
        case (off)
          MgrId:       data = 32'h5C10_0100;
          MgrQuantum:  data = m_quantum;
          MgrLpTags:   data = m_lp_tags;
          MgrHpWindow: data = m_hp_window;
          MgrCtxStatus: begin
            for (int j = 0; j < Ctxs; j++) data[j] = env_busy_bit(j);
            data[15:8] = irq_lines_expected();
          end
          default:     data = '0;
        endcase
      end else if (off < 'h500) begin
        c = (off - 'h100) / 'h80;
        if (((off - 'h100) % 'h80) < 'h60) data = m_iso[c][((off-'h100)%'h80)/4];
      end else if (off >= 'h800 && off < 'h900) begin
        c    = (off - 'h800) / 'h20;
        data = counter_word(c, ((off - 'h800) % 'h20) / 4);
      end
    end else begin
      c = addr / 16'h1000 - 1;
      case (off)
        CtxTail:      data = {19'b0, env_tail[c]};
        CtxHead:      data = {19'b0, env_head[c]};
        CtxRetire:    data = {19'b0, env_retire[c]};
        CtxRingLo:    data = m_ring_lo[c];
        CtxRingHi:    data = m_ring_hi[c];
        CtxRingSize:  data = m_ring_size[c];
        CtxSaveBase:  data = m_save[c];
        CtxStatus:    data = {28'b0, env_busy_bit(c), 3'(env_state[c])};
        CtxIrqStatus: data = {30'b0, m_irq_stat[c]};
        CtxIrqEnable: data = {30'b0, m_irq_en[c]};
        CtxCause: begin
          data = {
            4'b0,
            env_syndrome[c].desc_idx,
            7'b0,
            env_overflow[c],
            4'(env_syndrome[c].unit),
            4'(env_syndrome[c].cause)
          };
        end
        CtxAddrLo:    data = env_syndrome[c].addr[31:0];
        CtxAddrHi:    data = {16'b0, env_syndrome[c].addr[47:32]};
        default: begin
          if (off >= 'h40 && off < 'h60) data = counter_word(c, (off - 'h40) / 4);
        end
      endcase
    end
  endfunction

  // Applies a write to the model and returns the expected response
  function automatic bit [1:0] model_write(input bit [15:0] addr, input bit [31:0] data,
                                           input bit [3:0] strb);
    bit          [31:0] mask;
    bit          [31:0] old_word;
    bit          [31:0] new_word;
    bit          [31:0] others;
    bit                 enabled;
    int unsigned        off;
    int unsigned        c;
    int unsigned        r;

    x_doorbell   = 1'b0;
    x_ring_reset = '0;
    x_reset_req  = '0;
    mask         = strobe_mask(strb);
    off          = addr & 16'h0FFC;

    if (addr >= 16'h9000) return DecErr;
    if (strb == '0) return Okay;

    if (addr < 16'h1000) begin
      if (off < 'h100) begin
        case (off)
          MgrQuantum: m_quantum = ((m_quantum & ~mask) | (data & mask)) & 32'hFFFF;
          MgrHpWindow: m_hp_window = (m_hp_window & ~mask) | (data & mask);
          MgrLpTags: begin
            new_word = (m_lp_tags & ~mask) | (data & mask);
            if (new_word[5:0] > 30) new_word[5:0] = 30;
            if (new_word[12:8] > 16) new_word[12:8] = 16;
            m_lp_tags = new_word & 32'h1F3F;
          end
          default: ;
        endcase
        return Okay;
      end
      if (off >= 'h500) return Okay;

      // Isolation block
      c = (off - 'h100) / 'h80;
      r = ((off - 'h100) % 'h80) / 4;
      if (r >= 24) return Okay;
      enabled = m_iso[c][0][0];
      others  = '0;
      for (int j = 0; j < Ctxs; j++) begin
        if (j != c && m_iso[j][0][0]) others |= m_iso[j][1];
      end
      old_word = m_iso[c][r];
      new_word = (old_word & ~mask) | (data & mask);
      case (r)
        0: begin
          if (enabled && new_word[1] != old_word[1]) begin
            cov_slverr_iso++;
            return SlvErr;
          end
          if (!enabled && new_word[0] && (m_iso[c][1] & others) != 0) begin
            cov_slverr_enable++;
            return SlvErr;
          end
          if (enabled && !new_word[0] && env_busy_bit(c)) begin
            cov_slverr_disable++;
            return SlvErr;
          end
          m_iso[c][0] = new_word & 32'h0000_0F03;
          if (data[16] && strb[2]) x_reset_req[c] = 1'b1;
        end
        1: begin
          if (enabled) begin
            cov_slverr_iso++;
            return SlvErr;
          end
          if ((new_word & others) != 0) begin
            cov_slverr_overlap++;
            return SlvErr;
          end
          m_iso[c][1] = new_word;
        end
        2: begin
          if (enabled) begin
            cov_slverr_iso++;
            return SlvErr;
          end
          m_iso[c][2] = new_word & 32'hFFFF;
        end
        3: m_iso[c][3] = new_word;
        4: m_iso[c][4] = new_word & 32'hFFFF;
        5: m_iso[c][5] = new_word & 32'hFF_FFFF;
        6: m_iso[c][6] = new_word;
        7: ;
        default: begin
          if (enabled) begin
            cov_slverr_iso++;
            return SlvErr;
          end
          case (r % 4)
            0: m_iso[c][r] = new_word & 32'hFFFF_F003;
            2: m_iso[c][r] = new_word & 32'hFFFF_F000;
            default: m_iso[c][r] = new_word & 32'hFFFF;
          endcase
        end
      endcase
      return Okay;
    end

    // Context page
    c = addr / 16'h1000 - 1;
    if (env_state[c] == CTX_RESETTING && off != CtxIrqStatus) begin
      cov_slverr_resetting++;
      return SlvErr;
    end
    case (off)
      CtxDoorbell: begin
        if (env_state[c] != CTX_DISABLED) begin
          x_doorbell      = 1'b1;
          x_doorbell_ctx  = 3'(c);
          new_word        = ({19'b0, env_tail[c]} & ~mask) | (data & mask);
          x_doorbell_tail = new_word[12:0];
        end else begin
          cov_doorbell_ignored++;
        end
      end
      CtxRingLo, CtxRingHi, CtxRingSize, CtxSaveBase: begin
        if (!(env_state[c] == CTX_DISABLED || (env_state[c] == CTX_ACTIVE
              && env_tail[c] == env_head[c] && env_head[c] == env_retire[c]
              && !env_busy_bit(
                c
            )))) begin
          cov_slverr_ring++;
          return SlvErr;
        end
        case (off)
          CtxRingLo:   m_ring_lo[c] = ((m_ring_lo[c] & ~mask) | (data & mask)) & 32'hFFFF_FFC0;
          CtxRingHi:   m_ring_hi[c] = ((m_ring_hi[c] & ~mask) | (data & mask)) & 32'hFFFF;
          CtxSaveBase: m_save[c] = ((m_save[c] & ~mask) | (data & mask)) & 32'h000F_F000;
          default: begin
            new_word = ((m_ring_size[c] & ~mask) | (data & mask)) & 32'hF;
            if (new_word < 4) new_word = 4;
            if (new_word > 12) new_word = 12;
            m_ring_size[c] = new_word;
          end
        endcase
        if (off != CtxSaveBase) x_ring_reset[c] = 1'b1;
      end
      CtxControl: if (data[0] && strb[0]) x_reset_req[c] = 1'b1;
      CtxIrqStatus: if (strb[0]) m_irq_stat[c] &= ~data[1:0];
      CtxIrqEnable: if (strb[0]) m_irq_en[c] = data[1:0];
      default: ;
    endcase
    return Okay;
  endfunction

  // ----------------------------------------------------------------------------
  // Environment: command processor and fault unit stand-ins
  // ----------------------------------------------------------------------------

  bit [7:0] enable_seen;

  task automatic env_reset();
    for (int c = 0; c < Ctxs; c++) begin
      env_tail[c]         = '0;
      env_head[c]         = '0;
      env_retire[c]       = '0;
      env_state[c]        = CTX_DISABLED;
      env_syndrome[c]     = '0;
      env_busy_cycles[c]  = '0;
      env_stall_cycles[c] = '0;
      env_read_bytes[c]   = '0;
      env_write_bytes[c]  = '0;
    end
    env_busy      = '0;
    env_overflow  = '0;
    env_done_irq  = '0;
    env_fault_irq = '0;
    env_clear     = '0;
    enable_seen   = '0;
  endtask

  // Reacts to the pulses and enables at the outputs, sampled mid-cycle
  always @(negedge clk) begin
    if (rst_n) begin
      if (doorbell_valid) begin
        o_doorbells++;
        o_doorbell_ctx = doorbell_ctx;
        o_doorbell_tail = doorbell_tail;
        env_tail[doorbell_ctx] = doorbell_tail;
      end
      for (int c = 0; c < Ctxs; c++) begin
        if (ring_reset[c]) begin
          o_ring_reset[c] = 1'b1;
          env_tail[c]     = '0;
          env_head[c]     = '0;
          env_retire[c]   = '0;
        end
        if (reset_req[c]) begin
          o_reset_req[c] = 1'b1;
          o_reset_req_count++;
          env_state[c] = CTX_RESETTING;
        end
        if (ctx_cfg[c].enable && !enable_seen[c] && env_state[c] == CTX_DISABLED) begin
          env_state[c] = CTX_SCRUBBING;
        end
        if (!ctx_cfg[c].enable && enable_seen[c]
            && (env_state[c] == CTX_ACTIVE || env_state[c] == CTX_SCRUBBING)) begin
          env_state[c] = CTX_DISABLED;
        end
        enable_seen[c] = ctx_cfg[c].enable;
      end
    end
  end

  // Fault unit read port: a request names a context and a word of the
  // context page, and its answer follows FaultReadLatency cycles later. The
  // stand-in answers from the environment's syndrome and counters.
  function automatic bit [31:0] port_word(input int c, input int unsigned word);
    bit [31:0] data;
    bit [ 1:0] resp;
    model_read(16'h1000 * 16'(c + 1) + 16'(word * 4), data, resp);
    return data;
  endfunction

  bit          [31:0] port_pipe_data [FaultReadLatency];
  bit                 port_pipe_valid[FaultReadLatency];
  int unsigned        port_reads;

  assign port_answer_valid = port_pipe_valid[FaultReadLatency-1];
  assign port_answer_data  = port_pipe_data[FaultReadLatency-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < FaultReadLatency; i++) port_pipe_valid[i] <= 1'b0;
    end else begin
      for (int i = FaultReadLatency - 1; i > 0; i--) begin
        port_pipe_valid[i] <= port_pipe_valid[i-1];
        port_pipe_data[i]  <= port_pipe_data[i-1];
      end
      port_pipe_valid[0] <= port_req_valid;
      if (port_req_valid) begin
        if (!(port_req_word inside {'h30 / 4, 'h34 / 4, 'h38 / 4, ['h40 / 4 : 'h5C / 4]})) begin
          fail($sformatf("fault unit read of word %0d", port_req_word));
        end
        port_pipe_data[0] <= port_word(port_req_ctx, port_req_word);
        port_reads++;
      end
    end
  end

  // Read latency: the cycle of the address handshake and of the first
  // response cycle
  longint unsigned cycle_count;
  longint unsigned ar_cycle;
  longint unsigned r_cycle;
  bit              r_seen;

  always @(posedge clk) begin
    cycle_count++;
    if (arvalid && arready) begin
      ar_cycle = cycle_count;
      r_seen   = 1'b0;
    end
    if (rvalid && !r_seen) begin
      r_cycle = cycle_count;
      r_seen  = 1'b1;
    end
  end

  // ----------------------------------------------------------------------------
  // AXI4-Lite master
  // ----------------------------------------------------------------------------

  int unsigned bready_percent;
  int unsigned rready_percent;
  int unsigned max_valid_delay;

  task automatic drive_idle();
    awvalid = 1'b0;
    wvalid  = 1'b0;
    arvalid = 1'b0;
    bready  = 1'b0;
    rready  = 1'b0;
    awaddr  = 16'($urandom);
    wdata   = $urandom;
    wstrb   = 4'($urandom);
    araddr  = 16'($urandom);
  endtask

  task automatic send_aw(input bit [15:0] addr, input int unsigned delay, output bit aborted);
    int unsigned waited;
    aborted = 1'b0;
    waited  = 0;
    repeat (delay) begin
      @(negedge clk);
      if (!rst_n) begin
        aborted = 1'b1;
        return;
      end
    end
    forever begin
      @(negedge clk);
      if (!rst_n) begin
        awvalid = 1'b0;
        aborted = 1'b1;
        return;
      end
      awvalid = 1'b1;
      awaddr  = addr;
      #1;
      if (awready) begin
        @(posedge clk);
        #1 awvalid = 1'b0;
        return;
      end
      if (++waited > AccessTimeout) fail("AW never accepted");
    end
  endtask

  task automatic send_w(input bit [31:0] data, input bit [3:0] strb, input int unsigned delay,
                        output bit aborted);
    int unsigned waited;
    aborted = 1'b0;
    waited  = 0;
    repeat (delay) begin
      @(negedge clk);
      if (!rst_n) begin
        aborted = 1'b1;
        return;
      end
    end
    forever begin
      @(negedge clk);
      if (!rst_n) begin
        wvalid  = 1'b0;
        aborted = 1'b1;
        return;
      end
      wvalid = 1'b1;
      wdata  = data;
      wstrb  = strb;
      #1;
      if (wready) begin
        @(posedge clk);
        #1 wvalid = 1'b0;
        return;
      end
      if (++waited > AccessTimeout) fail("W never accepted");
    end
  endtask

  task automatic send_ar(input bit [15:0] addr, input int unsigned delay, output bit aborted);
    int unsigned waited;
    aborted = 1'b0;
    waited  = 0;
    repeat (delay) begin
      @(negedge clk);
      if (!rst_n) begin
        aborted = 1'b1;
        return;
      end
    end
    forever begin
      @(negedge clk);
      if (!rst_n) begin
        arvalid = 1'b0;
        aborted = 1'b1;
        return;
      end
      arvalid = 1'b1;
      araddr  = addr;
      #1;
      if (arready) begin
        @(posedge clk);
        #1 arvalid = 1'b0;
        return;
      end
      if (++waited > AccessTimeout) fail("AR never accepted");
    end
  endtask

  task automatic take_b(output bit [1:0] resp, output bit aborted);
    int unsigned waited;
    aborted = 1'b0;
    waited  = 0;
    forever begin
      @(negedge clk);
      if (!rst_n) begin
        bready  = 1'b0;
        aborted = 1'b1;
        return;
      end
      bready = ($urandom_range(1, 100) <= bready_percent);
      #1;
      if (bvalid && bready) begin
        resp = bresp;
        @(posedge clk);
        #1 bready = 1'b0;
        return;
      end
      if (++waited > AccessTimeout) fail("no write response");
    end
  endtask

  task automatic take_r(output bit [31:0] data, output bit [1:0] resp, output bit aborted);
    int unsigned waited;
    aborted = 1'b0;
    waited  = 0;
    forever begin
      @(negedge clk);
      if (!rst_n) begin
        rready  = 1'b0;
        aborted = 1'b1;
        return;
      end
      rready = ($urandom_range(1, 100) <= rready_percent);
      #1;
      if (rvalid && rready) begin
        data = rdata;
        resp = rresp;
        @(posedge clk);
        #1 rready = 1'b0;
        return;
      end
      if (++waited > AccessTimeout) fail("no read response");
    end
  endtask

  task automatic axi_write(input bit [15:0] addr, input bit [31:0] data, input bit [3:0] strb,
                           output bit [1:0] resp, output bit aborted);
    bit aw_aborted;
    bit w_aborted;
    bit b_aborted;
    int unsigned aw_delay;
    int unsigned w_delay;
    aw_delay = $urandom_range(0, max_valid_delay);
    w_delay  = $urandom_range(0, max_valid_delay);
    fork
      send_aw(addr, aw_delay, aw_aborted);
      send_w(data, strb, w_delay, w_aborted);
    join
    aborted = aw_aborted || w_aborted;
    if (aborted) return;
    take_b(resp, b_aborted);
    aborted = b_aborted;
  endtask

  task automatic axi_read(input bit [15:0] addr, output bit [31:0] data, output bit [1:0] resp,
                          output bit aborted);
    bit ar_aborted;
    bit r_aborted;
    send_ar(addr, $urandom_range(0, max_valid_delay), ar_aborted);
    aborted = ar_aborted;
    if (aborted) return;
    take_r(data, resp, r_aborted);
    aborted = r_aborted;
  endtask

  // ----------------------------------------------------------------------------
  // Checked accesses
  // ----------------------------------------------------------------------------

  task automatic clear_observed();
    o_doorbells  = 0;
    o_ring_reset = '0;
    o_reset_req  = '0;
  endtask

  task automatic check_pulses(input bit [15:0] addr);
    if (x_doorbell != (o_doorbells != 0) || o_doorbells > 1) begin
      fail($sformatf("write %h: %0d doorbells, expected %0d", addr, o_doorbells, x_doorbell));
    end
    if (x_doorbell
        && (o_doorbell_ctx != x_doorbell_ctx || o_doorbell_tail != x_doorbell_tail)) begin
      fail($sformatf(
           "write %h: doorbell ctx %0d tail %h, expected ctx %0d tail %h",
           addr,
           o_doorbell_ctx,
           o_doorbell_tail,
           x_doorbell_ctx,
           x_doorbell_tail
           ));
    end
    if (o_ring_reset != x_ring_reset) begin
      fail($sformatf("write %h: ring reset %b, expected %b", addr, o_ring_reset, x_ring_reset));
    end
    if (o_reset_req != x_reset_req) begin
      fail($sformatf("write %h: reset request %b, expected %b", addr, o_reset_req, x_reset_req));
    end
    if (x_doorbell) cov_doorbell++;
  endtask

  task automatic check_outputs();
    bit [7:0] lines;
    lines = irq_lines_expected();
    if (irq !== lines) fail($sformatf("irq %b, expected %b", irq, lines));
    if (lines != 0) cov_irq_line++;
    if (glb_cfg.quantum !== ((m_quantum[15:0] == 0) ? 16'd1 : m_quantum[15:0])) begin
      fail($sformatf("quantum output %h", glb_cfg.quantum));
    end
    if (glb_cfg.lp_read_tags !== m_lp_tags[5:0] || glb_cfg.lp_write_tags !== m_lp_tags[12:8]) begin
      fail("tag limit outputs");
    end
    if (glb_cfg.hp_window !== m_hp_window) fail("HP window output");
    for (int c = 0; c < Ctxs; c++) begin
      scn_ctx_cfg_t expected;
      expected              = '0;
      expected.enable       = m_iso[c][0][0];
      expected.high_prio    = m_iso[c][0][1];
      expected.weight       = (m_iso[c][0][11:8] == 0) ? 4'd1 : m_iso[c][0][11:8];
      expected.granule_mask = m_iso[c][1];
      expected.stream_id    = m_iso[c][2][15:0];
      expected.wdog_limit   = m_iso[c][3];
      expected.tb_rate      = m_iso[c][4][15:0];
      expected.tb_depth     = m_iso[c][5][23:0];
      expected.hp_budget    = m_iso[c][6];
      for (int w = 0; w < NumWindows; w++) begin
        expected.window[w].read_en    = m_iso[c][8+4*w][0];
        expected.window[w].write_en   = m_iso[c][8+4*w][1];
        expected.window[w].base_page  = {m_iso[c][9+4*w][15:0], m_iso[c][8+4*w][31:12]};
        expected.window[w].limit_page = {m_iso[c][11+4*w][15:0], m_iso[c][10+4*w][31:12]};
      end
      expected.ring_base = {m_ring_hi[c][15:0], m_ring_lo[c][31:6], 6'b0};
      expected.ring_log2 = m_ring_size[c][3:0];
      expected.save_base = {m_save[c][19:12], 12'b0};
      if (ctx_cfg[c] !== expected) begin
        fail($sformatf("context %0d configuration %h, expected %h", c, ctx_cfg[c], expected));
      end
    end
  endtask

  // Effects in other units settle within a few cycles of the response
  task automatic settle();
    repeat (6) @(negedge clk);
  endtask

  task automatic checked_write(input bit [15:0] addr, input bit [31:0] data, input bit [3:0] strb);
    bit [1:0] expected;
    bit [1:0] resp;
    bit       aborted;
    clear_observed();
    expected = model_write(addr, data, strb);
    axi_write(addr, data, strb, resp, aborted);
    if (aborted) fail("write aborted without reset");
    if (resp != expected) begin
      fail($sformatf(
           "write %h data %h strb %b: resp %0d, expected %0d", addr, data, strb, resp, expected));
    end
    if (resp == DecErr) cov_decerr++;
    if (strb != 4'hF && strb != 0) cov_partial_strobe++;
    if (strb == 0) cov_zero_strobe++;
    settle();
    check_pulses(addr);
    check_outputs();
  endtask

  // Syndrome and counter registers, which the fault unit holds
  function automatic bit fault_register(input bit [15:0] addr);
    int unsigned off;
    off = addr & 16'h0FFC;
    if (addr >= 16'h9000) return 1'b0;
    if (addr < 16'h1000) return off >= 'h800 && off < 'h900;
    return off == CtxCause || off == CtxAddrLo || off == CtxAddrHi || (off >= 'h40 && off < 'h60);
  endfunction

  task automatic checked_read(input bit [15:0] addr);
    int unsigned        expected_cycles;
    bit          [31:0] expected;
    bit          [ 1:0] expected_resp;
    bit          [31:0] data;
    bit          [ 1:0] resp;
    bit                 aborted;
    model_read(addr, expected, expected_resp);
    axi_read(addr, data, resp, aborted);
    if (aborted) fail("read aborted without reset");
    if (resp != expected_resp || data != expected) begin
      fail($sformatf(
           "read %h: %h resp %0d, expected %h resp %0d", addr, data, resp, expected, expected_resp
           ));
    end
    if (resp == DecErr) cov_decerr++;
    expected_cycles = fault_register(addr) ? FaultReadCycles : LocalReadCycles;
    if (r_cycle - ar_cycle != longint'(expected_cycles)) begin
      fail($sformatf(
           "read %h answered %0d cycles after its address, expected %0d",
           addr,
           r_cycle - ar_cycle,
           expected_cycles
           ));
    end
    if (fault_register(addr)) cov_fault_read++;
  endtask

  // Write and read presented in the same cycle. The read must see the write.
  task automatic same_cycle(input bit [15:0] addr, input bit [31:0] data, input bit [3:0] strb);
    bit [1:0] expected_b;
    bit [31:0] expected_r;
    bit [1:0] expected_rr;
    bit [1:0] resp_b;
    bit [31:0] data_r;
    bit [1:0] resp_r;
    bit aborted_b;
    bit aborted_r;
    clear_observed();
    expected_b = model_write(addr, data, strb);
    @(negedge clk);
    if (!(awready && wready && arready)) fail("host port not idle before same-cycle access");
    awvalid = 1'b1;
    awaddr  = addr;
    wvalid  = 1'b1;
    wdata   = data;
    wstrb   = strb;
    arvalid = 1'b1;
    araddr  = addr;
    @(posedge clk);
    #1;
    awvalid = 1'b0;
    wvalid  = 1'b0;
    arvalid = 1'b0;
    fork
      take_b(resp_b, aborted_b);
      take_r(data_r, resp_r, aborted_r);
    join
    if (aborted_b || aborted_r) fail("same-cycle access aborted");
    model_read(addr, expected_r, expected_rr);
    if (resp_b != expected_b) fail($sformatf("same-cycle write %h resp %0d", addr, resp_b));
    if (data_r != expected_r || resp_r != expected_rr) begin
      fail($sformatf("same-cycle read %h: %h, expected %h", addr, data_r, expected_r));
    end
    cov_same_cycle++;
    settle();
    check_pulses(addr);
    check_outputs();
  endtask

  // A write complete by the cycle of a read's address goes before the read,
  // and a write that completes while the read waits goes after it. W1 is
  // presented w1_lead cycles before the AR and W2 w2_lag cycles after it.
  task automatic overlap_order(input int unsigned w1_lead, input int unsigned w2_lag);
    bit [31:0] data_first;
    bit [31:0] data_second;
    bit [31:0] expected_r;
    bit [ 1:0] expected_rr;
    bit [31:0] data_r;
    bit [ 1:0] resp_r;
    bit [ 1:0] resp_b;
    bit        aborted_r;
    bit        aborted_w;
    data_first  = $urandom;
    data_second = $urandom;
    void'(model_write(MgrHpWindow, data_first, 4'hF));
    model_read(MgrHpWindow, expected_r, expected_rr);
    void'(model_write(MgrHpWindow, data_second, 4'hF));
    @(negedge clk);
    if (!(awready && wready && arready)) fail("host port not idle before overlap access");
    fork
      begin
        axi_write(MgrHpWindow, data_first, 4'hF, resp_b, aborted_w);
        if (aborted_w || resp_b != Okay) fail("overlap first write failed");
      end
      begin
        send_ar(MgrHpWindow, w1_lead, aborted_r);
        if (aborted_r) fail("overlap read aborted");
        fork
          take_r(data_r, resp_r, aborted_r);
          begin
            wait (!awvalid && !wvalid && awready);
            send_aw(MgrHpWindow, w2_lag - 1, aborted_w);
          end
          send_w(data_second, 4'hF, w2_lag - 1, aborted_w);
        join
        take_b(resp_b, aborted_w);
        if (aborted_w || resp_b != Okay) fail("overlap second write failed");
      end
    join
    if (data_r != expected_r || resp_r != expected_rr) begin
      fail($sformatf(
           "W1 %0d cycles before the read, W2 %0d after it: read %h, expected %h",
           w1_lead,
           w2_lag,
           data_r,
           expected_r
           ));
    end
    cov_overlap++;
    settle();
    check_outputs();
  endtask

  // A read that waits behind one write is answered while writes keep coming
  task automatic write_stream_read(input int unsigned writes);
    bit [31:0] data;
    bit [31:0] expected_r;
    bit [ 1:0] expected_rr;
    bit [31:0] data_r;
    bit [ 1:0] resp_r;
    bit [ 1:0] resp_b;
    bit        aborted_r;
    bit        aborted_w;
    bit        read_done;
    data = $urandom;
    void'(model_write(MgrHpWindow, data, 4'hF));
    model_read(MgrHpWindow, expected_r, expected_rr);
    read_done = 1'b0;
    @(negedge clk);
    fork
      begin
        axi_write(MgrHpWindow, data, 4'hF, resp_b, aborted_w);
        for (int i = 0; i < writes; i++) begin
          data = $urandom;
          void'(model_write(MgrHpWindow, data, 4'hF));
          axi_write(MgrHpWindow, data, 4'hF, resp_b, aborted_w);
          if (aborted_w || resp_b != Okay) fail("stream write failed");
        end
      end
      begin
        send_ar(MgrHpWindow, 0, aborted_r);
        take_r(data_r, resp_r, aborted_r);
        if (aborted_r) fail("stream read aborted");
        read_done = 1'b1;
        if (r_cycle - ar_cycle > longint'(StreamReadCycles)) begin
          fail($sformatf(
               "read behind a write stream answered after %0d cycles, bound %0d",
               r_cycle - ar_cycle,
               StreamReadCycles
               ));
        end
      end
    join
    if (data_r != expected_r || resp_r != expected_rr) begin
      fail($sformatf(
           "read behind a write stream: %h, expected the first write %h", data_r, expected_r));
    end
    settle();
    check_outputs();
  endtask

  // W1C of an interrupt bit in the cycle that sets it. The set wins.
  task automatic irq_race(input int c, input bit fault_bit);
    bit [1:0] resp;
    bit       aborted;
    bit [1:0] expected;
    expected = model_write(16'h1000 * (c + 1) + CtxIrqStatus, 32'h3, 4'h1);
    fork
      axi_write(16'h1000 * (c + 1) + CtxIrqStatus, 32'h3, 4'h1, resp, aborted);
      begin
        int unsigned waited;
        waited = 0;
        forever begin
          @(negedge clk);
          #2;
          if (u_dut.axi_reg_wr_valid) break;
          if (++waited > AccessTimeout) fail("race write never executed");
        end
        if (fault_bit) env_fault_irq[c] = 1'b1;
        else env_done_irq[c] = 1'b1;
        @(negedge clk);
        env_fault_irq[c] = 1'b0;
        env_done_irq[c]  = 1'b0;
      end
    join
    if (aborted || resp != expected) fail("race write failed");
    m_irq_stat[c][fault_bit] = 1'b1;
    cov_irq_race++;
    settle();
    check_outputs();
    checked_read(16'h1000 * (c + 1) + CtxIrqStatus);
  endtask

  // ----------------------------------------------------------------------------
  // Environment operations
  // ----------------------------------------------------------------------------

  task automatic env_step();
    int c;
    c = $urandom_range(0, Ctxs - 1);
    @(negedge clk);
    case ($urandom_range(
        0, 9
    ))
      0:       env_busy[c] = $urandom_range(0, 2) == 0;
      1: begin
        if ($urandom_range(0, 1) == 0) begin
          env_tail[c]   = 13'($urandom);
          env_head[c]   = env_tail[c];
          env_retire[c] = env_tail[c];
        end else begin
          env_tail[c]   = 13'($urandom);
          env_head[c]   = 13'($urandom);
          env_retire[c] = 13'($urandom);
        end
      end
      2: begin
        if (env_state[c] == CTX_ACTIVE) begin
          env_state[c] = CTX_FAULTED;
          env_syndrome[c] = {
            3'(c),
            4'($urandom_range(1, 6)),
            4'($urandom_range(2, 5)),
            12'($urandom),
            48'({$urandom, $urandom})
          };
          env_overflow[c] = $urandom_range(0, 1);
          env_fault_irq[c] = 1'b1;
          m_irq_stat[c][1] = 1'b1;
          @(negedge clk);
          env_fault_irq[c] = 1'b0;
        end
      end
      3: begin
        env_done_irq[c]  = 1'b1;
        m_irq_stat[c][0] = 1'b1;
        @(negedge clk);
        env_done_irq[c] = 1'b0;
      end
      4, 5: begin
        if (env_state[c] == CTX_RESETTING) begin
          env_clear[c]    = 1'b1;
          env_state[c]    = m_iso[c][0][0] ? CTX_ACTIVE : CTX_DISABLED;
          env_tail[c]     = '0;
          env_head[c]     = '0;
          env_retire[c]   = '0;
          env_syndrome[c] = '0;
          env_overflow[c] = 1'b0;
          m_irq_stat[c]   = '0;
          @(negedge clk);
          env_clear[c] = 1'b0;
        end else if (env_state[c] == CTX_SCRUBBING) begin
          env_state[c] = m_iso[c][0][0] ? CTX_ACTIVE : CTX_DISABLED;
        end
      end
      6: begin
        env_busy_cycles[c]  = 48'({$urandom, $urandom});
        env_stall_cycles[c] = 48'({$urandom, $urandom});
        env_read_bytes[c]   = 48'({$urandom, $urandom});
        env_write_bytes[c]  = 48'({$urandom, $urandom});
      end
      default: env_busy[c] = 1'b0;
    endcase
    repeat (2) @(negedge clk);
    check_outputs();
  endtask

  // ----------------------------------------------------------------------------
  // Random addresses and data
  // ----------------------------------------------------------------------------

  function automatic bit [15:0] random_addr();
    int unsigned c;
    c = $urandom_range(0, Ctxs - 1);
    case ($urandom_range(
        0, 19
    ))
      0: return 16'($urandom_range(0, 5) * 4);
      1, 2, 3, 4: return 16'h100 + 16'(c * 'h80) + 16'($urandom_range(0, 2) * 4);
      5, 6: return 16'h100 + 16'(c * 'h80) + 16'($urandom_range(0, 23) * 4);
      7: return 16'h800 + 16'(c * 'h20) + 16'($urandom_range(0, 7) * 4);
      8: return 16'($urandom_range(0, 'hFFF) & 'hFFC) | 16'($urandom_range(0, 3));
      9: return 16'($urandom_range('h9000, 'hFFFF));
      10, 11, 12: return 16'h1000 * 16'(c + 1) + 16'($urandom_range(0, 11) * 4);
      13, 14: return 16'h1000 * 16'(c + 1) + 16'($urandom_range(4, 7) * 4);
      15: return 16'h1000 * 16'(c + 1) + 16'($urandom_range(0, 'hFFF));
      16, 17: return 16'h1000 * 16'(c + 1) + 16'($urandom_range(9, 11) * 4);
      default: return 16'h1000 * 16'(c + 1);
    endcase
  endfunction

  function automatic bit [31:0] random_data(input bit [15:0] addr);
    int unsigned off;
    off = addr & 'hFFC;
    // Sparse granule masks and mostly valid enables make overlaps likely
    if (addr >= 16'h100 && addr < 16'h500 && ((off - 'h100) % 'h80) == 4) begin
      return 32'(1) << $urandom_range(0, 7) |
          ($urandom_range(0, 3) == 0 ? 32'(1) << $urandom_range(0, 7) : 0);
    end
    if (addr >= 16'h100 && addr < 16'h500 && ((off - 'h100) % 'h80) == 0) begin
      return {
        15'b0,
        $urandom_range(0, 9) == 0,
        4'b0,
        4'($urandom),
        6'b0,
        $urandom_range(0, 5) == 0,
        $urandom_range(0, 2) != 0
      };
    end
    if (addr >= 16'h1000 && off == CtxControl) return {31'b0, $urandom_range(0, 2) == 0};
    if (addr >= 16'h1000 && (off == CtxIrqStatus || off == CtxIrqEnable))
      return 32'($urandom_range(0, 3));
    return $urandom;
  endfunction

  function automatic bit [3:0] random_strb();
    case ($urandom_range(
        0, 9
    ))
      0: return 4'($urandom);
      1: return 4'h0;
      default: return 4'hF;
    endcase
  endfunction

  // ----------------------------------------------------------------------------
  // Reset in mid-traffic, then an access in the first cycle after release
  // ----------------------------------------------------------------------------

  task automatic reset_mid_traffic();
    bit [1:0] resp;
    bit [31:0] data;
    bit aborted;
    bit [15:0] addr;
    addr = random_addr();
    fork
      begin
        if ($urandom_range(0, 1) == 0)
          axi_write(addr, random_data(addr), random_strb(), resp, aborted);
        else axi_read(addr, data, resp, aborted);
      end
      begin
        repeat ($urandom_range(0, 8)) @(negedge clk);
        if ($urandom_range(0, 1) == 0) begin
          #2 rst_n = 1'b0;
        end else begin
          @(posedge clk);
          #1 rst_n = 1'b0;
        end
      end
    join
    // Every ready and valid output stays low while reset is held
    repeat ($urandom_range(
        1, 4
    )) begin
      @(negedge clk);
      if (awready || wready || arready || bvalid || rvalid || irq != 0)
        fail("output active in reset");
    end
    drive_idle();
    env_reset();
    model_reset();
    #2 rst_n = 1'b1;
    cov_reset_mid++;

    // First cycle after release: either a read of a reset value or a write
    // followed by its readback
    max_valid_delay = 0;
    if ($urandom_range(0, 1) == 0) begin
      checked_read(16'h000);
    end else begin
      checked_write(16'h004, $urandom, 4'hF);
      checked_read(16'h004);
    end
    cov_first_cycle++;
  endtask

  // ----------------------------------------------------------------------------
  // Directed sweeps
  // ----------------------------------------------------------------------------

  task automatic sweep_reads();
    for (int a = 0; a < 'h1000; a += 4) checked_read(16'(a));
    for (int c = 0; c < Ctxs; c++) begin
      for (int a = 0; a < 'h80; a += 4) checked_read(16'h1000 * 16'(c + 1) + 16'(a));
      checked_read(16'h1000 * 16'(c + 1) + 16'hFFC);
    end
    checked_read(16'h9000);
    checked_read(16'hFFFC);
  endtask

  // Every register written with all ones, then with zeros, then read back
  task automatic sweep_access_types();
    for (int a = 0; a < 'h1000; a += 4) begin
      if (a >= 'h100 && a < 'h500 && ((a - 'h100) % 'h80) == 0) continue;
      checked_write(16'(a), 32'hFFFF_FFFF, 4'hF);
      checked_read(16'(a));
    end
    for (int c = 0; c < Ctxs; c++) begin
      for (int a = 4; a < 'h60; a += 4) begin
        if (a == CtxControl) continue;
        checked_write(16'h1000 * 16'(c + 1) + 16'(a), 32'hFFFF_FFFF, 4'hF);
        checked_read(16'h1000 * 16'(c + 1) + 16'(a));
      end
    end
    for (int a = 0; a < 'h1000; a += 4) begin
      if (a >= 'h100 && a < 'h500 && ((a - 'h100) % 'h80) == 0) continue;
      checked_write(16'(a), 32'h0, 4'hF);
    end
    checked_write(16'h9000, 32'h1, 4'hF);
    sweep_reads();
  endtask

  // Directed isolation cases with responses stated by hand. The model must
  // agree with each of them as well as the design.
  task automatic expect_write(input bit [15:0] addr, input bit [31:0] data, input bit [1:0] resp);
    bit [1:0] predicted;
    bit [1:0] actual;
    bit       aborted;
    clear_observed();
    predicted = model_write(addr, data, 4'hF);
    if (predicted != resp)
      fail($sformatf("model predicts %0d for write %h, stated %0d", predicted, addr, resp));
    axi_write(addr, data, 4'hF, actual, aborted);
    if (aborted || actual != resp) begin
      fail($sformatf("directed write %h data %h: resp %0d, expected %0d", addr, data, actual, resp
           ));
    end
    settle();
    check_pulses(addr);
    check_outputs();
  endtask

  task automatic directed_isolation();
    bit [15:0] iso0;
    bit [15:0] iso1;
    bit [15:0] iso2;
    iso0 = 16'h100;
    iso1 = 16'h180;
    iso2 = 16'h200;
    expect_write(iso0 + 4, 32'h3, Okay);
    expect_write(iso1 + 4, 32'h2, Okay);
    expect_write(iso1, 32'h1, Okay);
    expect_write(iso0, 32'h1, SlvErr);
    expect_write(iso0 + 4, 32'h1, Okay);
    expect_write(iso2 + 4, 32'h6, SlvErr);
    expect_write(iso2 + 4, 32'h4, Okay);
    expect_write(iso0, 32'h1, Okay);
    expect_write(iso0 + 8, 32'h55, SlvErr);
    expect_write(iso0 + 4, 32'h1, SlvErr);
    expect_write(iso0 + 16'h20, 32'h3, SlvErr);
    expect_write(iso0, 32'h3, SlvErr);
    expect_write(iso0, 32'h501, Okay);
    @(negedge clk);
    env_busy[0] = 1'b1;
    repeat (2) @(negedge clk);
    expect_write(iso0, 32'h0, SlvErr);
    @(negedge clk);
    env_busy[0] = 1'b0;
    repeat (2) @(negedge clk);
    expect_write(iso0, 32'h0, Okay);
    expect_write(iso1, 32'h0, Okay);
    expect_write(iso0 + 4, 32'h0, Okay);
    expect_write(iso1 + 4, 32'h0, Okay);
    expect_write(iso2 + 4, 32'h0, Okay);
  endtask

  // ----------------------------------------------------------------------------
  // Main sequence
  // ----------------------------------------------------------------------------

  initial begin
    int unsigned seed;
    int unsigned op;
    bit [15:0] addr;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);

    bready_percent  = 100;
    rready_percent  = 100;
    max_valid_delay = 0;
    drive_idle();
    env_reset();
    model_reset();
    clear_observed();

    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    if (awready || wready || arready || bvalid || rvalid) fail("ready or valid high in reset");
    #2 rst_n = 1'b1;

    // Reset values, then access types
    cov_first_cycle++;
    sweep_reads();
    check_outputs();
    sweep_access_types();
    directed_isolation();
    for (int lead = 0; lead < 4; lead++) begin
      for (int lag = 1; lag <= 4; lag++) overlap_order(lead, lag);
    end
    write_stream_read(80);

    // Random traffic
    for (int i = 0; i < RandomOps; i++) begin
      if (i % 300 == 0) begin
        bready_percent  = $urandom_range(1, 4) * 25;
        rready_percent  = $urandom_range(1, 4) * 25;
        max_valid_delay = $urandom_range(0, 4);
      end
      op = $urandom_range(0, 99);
      if (op < 35) begin
        addr = random_addr();
        checked_write(addr, random_data(addr), random_strb());
      end else if (op < 60) begin
        checked_read(random_addr());
      end else if (op < 68) begin
        addr = random_addr();
        same_cycle(addr, random_data(addr), random_strb());
      end else if (op < 90) begin
        env_step();
      end else if (op < 94) begin
        irq_race($urandom_range(0, Ctxs - 1), $urandom_range(0, 1));
      end else if (op < 95) begin
        reset_mid_traffic();
      end else begin
        // Enable with a fresh mask, the common path to ACTIVE
        int c;
        c = $urandom_range(0, Ctxs - 1);
        checked_write(16'h100 + 16'(c * 'h80) + 16'h4, 32'(1) << $urandom_range(0, 31), 4'hF);
        checked_write(16'h100 + 16'(c * 'h80), 32'h0000_0301, 4'hF);
        checked_write(16'h1000 * 16'(c + 1) + CtxIrqEnable, 32'h3, 4'hF);
      end
    end

    if (cov_slverr_iso == 0) fail("no isolation-register SLVERR");
    if (cov_slverr_overlap == 0) fail("no mask overlap SLVERR");
    if (cov_slverr_enable == 0) fail("no overlapping enable SLVERR");
    if (cov_slverr_disable == 0) fail("no busy disable SLVERR");
    if (cov_slverr_resetting == 0) fail("no RESETTING SLVERR");
    if (cov_slverr_ring == 0) fail("no ring register SLVERR");
    if (cov_decerr == 0) fail("no DECERR");
    if (cov_same_cycle == 0) fail("no same-cycle access");
    if (cov_overlap != 16) fail("overlapping write and read spacings not all run");
    if (cov_irq_race == 0) fail("no interrupt race");
    if (cov_reset_mid == 0) fail("no reset in mid-traffic");
    if (cov_doorbell == 0) fail("no doorbell");
    if (cov_doorbell_ignored == 0) fail("no ignored doorbell");
    if (cov_partial_strobe == 0) fail("no partial strobe");
    if (cov_zero_strobe == 0) fail("no write without strobes");
    if (cov_irq_line == 0) fail("no interrupt line raised");
    if (o_reset_req_count == 0) fail("no context reset requested");
    if (cov_fault_read == 0 || port_reads == 0) fail("no syndrome or counter read");

    $display("host_if: slverr iso %0d overlap %0d enable %0d disable %0d resetting %0d ring %0d",
             cov_slverr_iso, cov_slverr_overlap, cov_slverr_enable, cov_slverr_disable,
             cov_slverr_resetting, cov_slverr_ring);
    $display("host_if: decerr %0d same-cycle %0d races %0d resets %0d doorbells %0d ignored %0d",
             cov_decerr, cov_same_cycle, cov_irq_race, cov_reset_mid, cov_doorbell,
             cov_doorbell_ignored);
    $display("TEST %s PASS", TestName);
    $finish;
  end

endmodule
