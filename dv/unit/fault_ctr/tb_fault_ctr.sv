// ============================================================================
// tb_fault_ctr.sv
// Cycle model test of scn_fault_ctr
// ============================================================================

module tb_fault_ctr;
  import scn_pkg::*;
  import scn_host_if_pkg::*;

  localparam string TestName = "fault_ctr";
  localparam int unsigned Ctxs = 8;
  localparam int unsigned Units = 7;
  localparam int unsigned Sources = 4;
  localparam int unsigned Cycles = 60000;
  localparam int unsigned Watchdog = 200000;
  localparam int unsigned DrainCycles = 4;
  localparam int unsigned SmallWidth = 16;
  localparam int unsigned SmallLow = 8;

  // ----------------------------------------------------------------------------
  // DUT
  // ----------------------------------------------------------------------------

  logic                                              clk;
  logic                                              rst_n;
  logic           [    Sources-1:0]                  f_valid;
  scn_fault_t     [    Sources-1:0]                  f_fault;
  logic           [      Units-1:0][     NumCtx-1:0] busy_raw;
  logic           [     NumCtx-1:0]                  reset_req;
  scn_ctx_cfg_t   [     NumCtx-1:0]                  ctx_cfg;
  logic           [     NumCtx-1:0]                  cfg_enable;
  logic           [     NumCtx-1:0][NumGranules-1:0] cfg_mask;
  logic                                              scrub_valid;
  logic           [       CtxW-1:0]                  scrub_ctx;
  logic           [NumGranules-1:0]                  scrub_mask;
  logic                                              scrub_done;
  logic           [     NumCtx-1:0]                  busy_inc;
  logic           [     NumCtx-1:0]                  stall_inc;
  logic                                              rd_valid;
  logic           [       CtxW-1:0]                  rd_ctx;
  logic           [            6:0]                  rd_bytes;
  logic                                              wr_valid;
  logic           [       CtxW-1:0]                  wr_ctx;
  logic           [            6:0]                  wr_bytes;
  logic           [     NumCtx-1:0]                  stop;
  logic           [     NumCtx-1:0][     EpochW-1:0] epoch;
  logic           [     NumCtx-1:0]                  clear;
  scn_ctx_state_e [     NumCtx-1:0]                  state;
  logic           [     NumCtx-1:0]                  busy;
  logic           [     NumCtx-1:0]                  fault_irq;
  logic                                              req_valid;
  logic           [       CtxW-1:0]                  req_ctx;
  logic           [ FaultWordW-1:0]                  req_word;
  logic                                              answer_valid;
  logic           [  HostDataW-1:0]                  answer_data;

  for (genvar c = 0; c < NumCtx; c++) begin : g_cfg
    assign cfg_enable[c] = ctx_cfg[c].enable;
    assign cfg_mask[c]   = ctx_cfg[c].granule_mask;
  end

  scn_fault_ctr u_dut (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .cmd_fault_valid            (f_valid[0]),
      .cmd_fault                  (f_fault[0]),
      .sched_fault_valid          (f_valid[1]),
      .sched_fault                (f_fault[1]),
      .dma_fault_valid            (f_valid[2]),
      .dma_fault                  (f_fault[2]),
      .spad_fault_valid           (f_valid[3]),
      .spad_fault                 (f_fault[3]),
      .cmd_fault_busy             (busy_raw[0]),
      .dma_fault_busy             (busy_raw[1]),
      .spad_fault_busy            (busy_raw[2]),
      .stg_fault_busy             (busy_raw[3]),
      .arr_fault_busy             (busy_raw[4]),
      .vec_fault_busy             (busy_raw[5]),
      .quant_fault_busy           (busy_raw[6]),
      .host_fault_reset_req       (reset_req),
      .host_fault_enable          (cfg_enable),
      .host_fault_granule_mask    (cfg_mask),
      .fault_spad_scrub_valid     (scrub_valid),
      .fault_spad_scrub_ctx       (scrub_ctx),
      .fault_spad_scrub_mask      (scrub_mask),
      .spad_fault_scrub_done      (scrub_done),
      .sched_fault_busy_inc       (busy_inc),
      .sched_fault_stall_inc      (stall_inc),
      .dma_fault_read_bytes_valid (rd_valid),
      .dma_fault_read_bytes_ctx   (rd_ctx),
      .dma_fault_read_bytes       (rd_bytes),
      .dma_fault_write_bytes_valid(wr_valid),
      .dma_fault_write_bytes_ctx  (wr_ctx),
      .dma_fault_write_bytes      (wr_bytes),
      .fault_all_stop             (stop),
      .fault_all_epoch            (epoch),
      .fault_all_clear            (clear),
      .fault_host_state           (state),
      .fault_host_busy            (busy),
      .fault_host_irq             (fault_irq),
      .host_fault_rd_valid        (req_valid),
      .host_fault_rd_ctx          (req_ctx),
      .host_fault_rd_word         (req_word),
      .fault_host_rd_valid        (answer_valid),
      .fault_host_rd_data         (answer_data)
  );

  // Narrow counter, so the carry into the high half happens often
  logic                  small_valid;
  logic [           6:0] small_amount;
  logic [SmallWidth-1:0] small_count;

  scn_fault_ctr_count #(
      .WIDTH   (SmallWidth),
      .LOW_W   (SmallLow),
      .AMOUNT_W(7)
  ) u_small (
      .clk       (clk),
      .rst_n     (rst_n),
      .add_valid (small_valid),
      .add_amount(small_amount),
      .count     (small_count)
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
  // Reference model
  // ----------------------------------------------------------------------------

  // Context behaviour follows the state table: a fault of an ACTIVE context
  // is recorded, a reset request always enters RESETTING, and RESETTING ends
  // once the context has been idle for DrainCycles cycles.
  scn_ctx_state_e         m_state               [         Ctxs];
  int unsigned            m_idle_run            [         Ctxs];
  bit              [ 3:0] m_epoch               [         Ctxs];
  scn_fault_t             m_syndrome            [         Ctxs];
  bit                     m_held                [         Ctxs];
  bit                     m_overflow            [         Ctxs];
  bit                     m_stop                [         Ctxs];
  bit                     m_clear               [         Ctxs];
  bit                     m_irq                 [         Ctxs];
  bit                     m_busy_out            [         Ctxs];
  bit                     m_busy_seen           [         Ctxs];
  bit                     m_enable_was          [         Ctxs];
  bit                     m_pending             [         Ctxs];
  bit                     m_scrub_on;
  int unsigned            m_scrub_ctx;
  bit                     m_scrub_valid;
  bit              [31:0] m_scrub_mask;
  longint unsigned        m_busy_cycles         [         Ctxs];
  longint unsigned        m_stall_cycles        [         Ctxs];
  longint unsigned        m_read_bytes          [         Ctxs];
  longint unsigned        m_write_bytes         [         Ctxs];
  longint unsigned        m_small;
  bit                     m_small_wrapped;
  bit                     m_low_wrapped         [            4] [Ctxs];

  // Spec-level history: raw idle cycles before each edge
  int unsigned            raw_idle_run          [         Ctxs];
  int unsigned            raw_idle_at_edge      [         Ctxs];

  // Coverage
  int unsigned            cov_record;
  int unsigned            cov_multi;
  int unsigned            cov_overflow_late;
  int unsigned            cov_reset_from        [            5];
  int unsigned            cov_complete;
  int unsigned            cov_complete_enabled;
  int unsigned            cov_scrub_queue;
  int unsigned            cov_scrub_done;
  int unsigned            cov_disable_active;
  int unsigned            cov_reset_beats_fault;
  int unsigned            cov_drain_restart;
  int unsigned            cov_small_wrap;
  int unsigned            cov_rst;
  int unsigned            cov_first_cycle;
  int unsigned            cov_reads             [2**FaultWordW];
  int unsigned            cov_read_high;
  int unsigned            cov_read_carry;
  int unsigned            cov_read_back_to_back;

  function automatic void model_reset();
    for (int c = 0; c < Ctxs; c++) begin
      m_state[c]        = CTX_DISABLED;
      m_idle_run[c]     = 0;
      m_epoch[c]        = '0;
      m_syndrome[c]     = '0;
      m_held[c]         = 1'b0;
      m_overflow[c]     = 1'b0;
      m_stop[c]         = 1'b1;
      m_clear[c]        = 1'b0;
      m_irq[c]          = 1'b0;
      m_busy_out[c]     = 1'b0;
      m_busy_seen[c]    = 1'b0;
      m_enable_was[c]   = 1'b0;
      m_pending[c]      = 1'b0;
      m_busy_cycles[c]  = 0;
      m_stall_cycles[c] = 0;
      m_read_bytes[c]   = 0;
      m_write_bytes[c]  = 0;
      raw_idle_run[c]   = 0;
    end
    m_scrub_on      = 1'b0;
    m_scrub_ctx     = 0;
    m_scrub_valid   = 1'b0;
    m_scrub_mask    = '0;
    m_small         = 0;
    m_small_wrapped = 1'b0;
  endfunction

  // A 48-bit counter advances by an amount. A carry out of the low half is
  // noted, because the high word may read one less for the next cycle.
  function automatic void count_add(inout longint unsigned value, input int unsigned amount,
                                    output bit wrapped);
    wrapped = ((value % (longint'(1) << 32)) + amount) >= (longint'(1) << 32);
    value   = (value + amount) % (longint'(1) << CounterW);
  endfunction

  function automatic bit raw_busy(input int c);
    for (int u = 0; u < Units; u++) if (busy_raw[u][c]) return 1'b1;
    return 1'b0;
  endfunction

  // One clock edge of the model, from the inputs of the ending cycle
  task automatic model_step();
    bit             scrub_busy  [Ctxs];
    bit             scrub_finish[Ctxs];
    bit             rise        [Ctxs];
    int             next_scrub;
    bit             start;
    scn_ctx_state_e next_state;

    next_scrub = -1;
    for (int c = Ctxs - 1; c >= 0; c--) if (m_pending[c]) next_scrub = c;
    start = !m_scrub_on && next_scrub >= 0;

    for (int c = 0; c < Ctxs; c++) begin
      scrub_busy[c]   = m_pending[c] || (m_scrub_on && m_scrub_ctx == c);
      scrub_finish[c] = m_scrub_on && scrub_done && m_scrub_ctx == c;
      rise[c]         = ctx_cfg[c].enable && !m_enable_was[c];
    end

    for (int c = 0; c < Ctxs; c++) begin
      int         hits;
      scn_fault_t first;
      bit         idle;
      bit         complete;
      bit         record;

      hits  = 0;
      first = '0;
      for (int s = Sources - 1; s >= 0; s--) begin
        if (f_valid[s] && f_fault[s].ctx == c) begin
          hits++;
          first = f_fault[s];
        end
      end

      idle = !m_busy_seen[c] && !scrub_busy[c];
      complete = m_state[c] == CTX_RESETTING && idle && m_idle_run[c] + 1 >= DrainCycles
          && !rise[c] && !reset_req[c];
      record = m_state[c] == CTX_ACTIVE && hits > 0 && !reset_req[c];

      next_state = m_state[c];
      if (reset_req[c] && m_state[c] != CTX_RESETTING) begin
        next_state = CTX_RESETTING;
        cov_reset_from[m_state[c]]++;
        if (m_state[c] == CTX_ACTIVE && hits > 0) cov_reset_beats_fault++;
      end else begin
        case (m_state[c])
          CTX_DISABLED: if (rise[c]) next_state = CTX_SCRUBBING;
          CTX_SCRUBBING: begin
            if (scrub_finish[c]) next_state = ctx_cfg[c].enable ? CTX_ACTIVE : CTX_DISABLED;
          end
          CTX_ACTIVE: begin
            if (hits > 0) begin
              next_state = CTX_FAULTED;
            end else if (!ctx_cfg[c].enable) begin
              next_state = CTX_DISABLED;
              cov_disable_active++;
            end
          end
          CTX_RESETTING: begin
            if (complete) begin
              next_state = ctx_cfg[c].enable ? CTX_ACTIVE : CTX_DISABLED;
              cov_complete++;
              if (ctx_cfg[c].enable) cov_complete_enabled++;
              if (raw_idle_at_edge[c] < DrainCycles) begin
                fail($sformatf(
                     "model completes context %0d after %0d idle cycles", c, raw_idle_at_edge[c]));
              end
            end
          end
          default: ;
        endcase
      end

      if ((reset_req[c] && m_state[c] != CTX_RESETTING) || record) m_epoch[c]++;

      if (complete) begin
        m_syndrome[c] = '0;
        m_held[c]     = 1'b0;
        m_overflow[c] = 1'b0;
      end else if (record) begin
        m_syndrome[c] = first;
        m_held[c]     = 1'b1;
        m_overflow[c] = hits > 1;
        cov_record++;
        if (hits > 1) cov_multi++;
      end else if (m_held[c] && hits > 0) begin
        m_overflow[c] = 1'b1;
        cov_overflow_late++;
      end

      if (reset_req[c]) begin
        m_idle_run[c] = 0;
      end else if (!idle) begin
        if (m_state[c] == CTX_RESETTING && m_idle_run[c] > 0) cov_drain_restart++;
        m_idle_run[c] = 0;
      end else if (m_state[c] == CTX_RESETTING && !complete) begin
        m_idle_run[c]++;
      end

      m_stop[c]       = next_state != CTX_ACTIVE || complete;
      m_clear[c]      = complete;
      m_irq[c]        = record;
      m_busy_out[c]   = m_busy_seen[c] || scrub_busy[c] || rise[c];
      m_state[c]      = next_state;
      m_busy_seen[c]  = raw_busy(c);
      m_enable_was[c] = ctx_cfg[c].enable;
    end

    // Scrub queue
    if (start) begin
      m_pending[next_scrub] = 1'b0;
      m_scrub_ctx = next_scrub;
      m_scrub_mask = ctx_cfg[next_scrub].granule_mask;
    end
    if (start) m_scrub_on = 1'b1;
    else if (scrub_done) m_scrub_on = 1'b0;
    m_scrub_valid = start;
    for (int c = 0; c < Ctxs; c++) if (rise[c]) m_pending[c] = 1'b1;

    // Counters
    for (int c = 0; c < Ctxs; c++) begin
      for (int k = 0; k < 4; k++) m_low_wrapped[k][c] = 1'b0;
      if (busy_inc[c]) count_add(m_busy_cycles[c], 1, m_low_wrapped[0][c]);
      if (stall_inc[c]) count_add(m_stall_cycles[c], 1, m_low_wrapped[1][c]);
    end
    if (rd_valid) count_add(m_read_bytes[rd_ctx], rd_bytes, m_low_wrapped[2][rd_ctx]);
    if (wr_valid) count_add(m_write_bytes[wr_ctx], wr_bytes, m_low_wrapped[3][wr_ctx]);
    m_small_wrapped = 1'b0;
    if (small_valid) begin
      m_small_wrapped = ((m_small % (1 << SmallLow)) + small_amount) >= (1 << SmallLow);
      m_small = (m_small + small_amount) % (1 << SmallWidth);
      if (m_small_wrapped) cov_small_wrap++;
    end
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_reset();
    end else begin
      for (int c = 0; c < Ctxs; c++) begin
        raw_idle_at_edge[c] = raw_idle_run[c];
      end
      model_step();
      for (int c = 0; c < Ctxs; c++) begin
        raw_idle_run[c] = raw_busy(c) ? 0 : raw_idle_run[c] + 1;
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Read port model
  // ----------------------------------------------------------------------------

  // A request is taken at the clock edge, reads the registers of the next
  // cycle and is answered FaultReadLatency cycles after it was presented. The
  // words follow the FAULT_CAUSE, FAULT_ADDR and counter register tables.
  localparam int unsigned CauseWord = 'h030 / 4;
  localparam int unsigned AddrLoWord = 'h034 / 4;
  localparam int unsigned AddrHiWord = 'h038 / 4;
  localparam int unsigned CounterWord = 'h040 / 4;

  function automatic bit [31:0] model_word(input int unsigned c, input int unsigned word,
                                           output bit may_lag);
    longint unsigned value;
    int unsigned     kind;
    may_lag = 1'b0;
    case (word)
      CauseWord: begin
        return {
          4'b0,
          m_syndrome[c].desc_idx,
          7'b0,
          m_overflow[c],
          4'(m_syndrome[c].unit),
          4'(m_syndrome[c].cause)
        };
      end
      AddrLoWord: return m_syndrome[c].addr[31:0];
      AddrHiWord: return {16'b0, m_syndrome[c].addr[47:32]};
      default: begin
        kind = (word - CounterWord) / 2;
        case (kind)
          0:       value = m_busy_cycles[c];
          1:       value = m_stall_cycles[c];
          2:       value = m_read_bytes[c];
          default: value = m_write_bytes[c];
        endcase
        if ((word - CounterWord) % 2 == 0) return value[31:0];
        may_lag = m_low_wrapped[kind][c];
        return {16'b0, value[47:32]};
      end
    endcase
  endfunction

  bit                 sampled_valid;
  int unsigned        sampled_ctx;
  int unsigned        sampled_word;
  bit                 due_valid;
  bit          [31:0] due_data;
  bit                 due_may_lag;
  int unsigned        due_word;
  bit                 last_due_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sampled_valid = 1'b0;
    end else begin
      sampled_valid = req_valid;
      sampled_ctx   = req_ctx;
      sampled_word  = req_word;
    end
  end

  // Called once per cycle between the clock edges
  task automatic check_port();
    if (!rst_n) begin
      due_valid     = 1'b0;
      sampled_valid = 1'b0;
    end
    if (answer_valid !== due_valid) begin
      fail($sformatf("read answer valid %b, expected %b", answer_valid, due_valid));
    end
    if (due_valid && answer_data !== due_data) begin
      if (!(due_may_lag && answer_data == due_data - 32'd1)) begin
        fail($sformatf("read of word %0d answered %h, expected %h", due_word, answer_data, due_data
             ));
      end
      cov_read_carry++;
    end
    if (due_valid) begin
      cov_reads[due_word]++;
      if (due_word >= CounterWord && due_word % 2 == 1 && due_data != 0) cov_read_high++;
      if (last_due_valid) cov_read_back_to_back++;
    end
    last_due_valid = due_valid;

    due_valid = sampled_valid;
    if (due_valid) begin
      due_word = sampled_word;
      due_data = model_word(sampled_ctx, sampled_word, due_may_lag);
    end
  endtask

  // ----------------------------------------------------------------------------
  // Output comparison
  // ----------------------------------------------------------------------------

  task automatic compare();
    for (int c = 0; c < Ctxs; c++) begin
      if (state[c] !== m_state[c]) begin
        fail($sformatf("context %0d state %0d, expected %0d", c, state[c], m_state[c]));
      end
      if (stop[c] !== m_stop[c]) fail($sformatf("context %0d stop %b", c, stop[c]));
      if (epoch[c] !== m_epoch[c]) begin
        fail($sformatf("context %0d epoch %0d, expected %0d", c, epoch[c], m_epoch[c]));
      end
      if (clear[c] !== m_clear[c]) fail($sformatf("context %0d clear %b", c, clear[c]));
      if (fault_irq[c] !== m_irq[c]) fail($sformatf("context %0d irq %b", c, fault_irq[c]));
      if (busy[c] !== m_busy_out[c]) fail($sformatf("context %0d busy %b", c, busy[c]));
    end
    check_port();
    if (scrub_valid !== m_scrub_valid) fail("scrub valid");
    if (m_scrub_valid && (scrub_ctx !== 3'(m_scrub_ctx) || scrub_mask !== m_scrub_mask)) begin
      fail(
          $sformatf(
          "scrub ctx %0d mask %h, expected %0d %h", scrub_ctx, scrub_mask, m_scrub_ctx, m_scrub_mask
          ));
    end

    // The narrow counter may lag by one carry for one cycle only
    if (small_count !== SmallWidth'(m_small)) begin
      if (!(m_small_wrapped
            && small_count == SmallWidth'(m_small - (longint'(1) << SmallLow)))) begin
        fail($sformatf("narrow count %h, expected %h", small_count, SmallWidth'(m_small)));
      end
    end
  endtask

  // ----------------------------------------------------------------------------
  // Stimulus
  // ----------------------------------------------------------------------------

  int unsigned busy_timer[Units][Ctxs];
  int unsigned scrub_timer;
  int unsigned scrubs_open;
  int unsigned fault_percent;
  int unsigned busy_percent;
  int unsigned reset_permille;
  int unsigned enable_permille;
  int unsigned focus_ctxs;

  task automatic drive_idle();
    f_valid      = '0;
    f_fault      = '0;
    busy_raw     = '0;
    reset_req    = '0;
    scrub_done   = 1'b0;
    busy_inc     = '0;
    stall_inc    = '0;
    rd_valid     = 1'b0;
    rd_ctx       = '0;
    rd_bytes     = '0;
    wr_valid     = 1'b0;
    wr_ctx       = '0;
    wr_bytes     = '0;
    small_valid  = 1'b0;
    small_amount = '0;
    req_valid    = 1'b0;
    req_ctx      = '0;
    req_word     = '0;
    for (int u = 0; u < Units; u++) for (int c = 0; c < Ctxs; c++) busy_timer[u][c] = 0;
    scrub_timer = 0;
    scrubs_open = 0;
    for (int c = 0; c < Ctxs; c++) begin
      ctx_cfg[c]              = '0;
      ctx_cfg[c].granule_mask = 32'($urandom);
    end
  endtask

  task automatic drive_cycle();
    // Faults from every source, aimed at a few contexts to collide
    for (int s = 0; s < Sources; s++) begin
      f_valid[s] = $urandom_range(1, 100) <= fault_percent;
      f_fault[s] = {
        3'($urandom_range(0, focus_ctxs - 1)),
        4'($urandom_range(1, 6)),
        4'($urandom_range(2, 5)),
        12'($urandom),
        48'({$urandom, $urandom})
      };
    end

    // Busy bursts per unit and context
    for (int u = 0; u < Units; u++) begin
      for (int c = 0; c < Ctxs; c++) begin
        if (busy_timer[u][c] > 0) begin
          busy_timer[u][c]--;
        end else if ($urandom_range(1, 1000) <= busy_percent) begin
          busy_timer[u][c] = $urandom_range(1, 12);
        end
        busy_raw[u][c] = busy_timer[u][c] > 0;
      end
    end

    // Host requests and enables
    for (int c = 0; c < Ctxs; c++) begin
      reset_req[c] = $urandom_range(1, 1000) <= reset_permille;
      if ($urandom_range(1, 1000) <= enable_permille) begin
        ctx_cfg[c].enable = !ctx_cfg[c].enable;
      end
      if (!ctx_cfg[c].enable && $urandom_range(0, 50) == 0) begin
        ctx_cfg[c].granule_mask = 32'($urandom);
      end
    end

    // Scratchpad answers each scrub after a while
    scrub_done = 1'b0;
    if (scrub_valid) begin
      if (scrubs_open != 0) fail("second scrub while one is open");
      scrubs_open = 1;
      scrub_timer = $urandom_range(1, 40);
    end else if (scrubs_open != 0) begin
      if (scrub_timer > 1) begin
        scrub_timer--;
      end else begin
        scrub_done  = 1'b1;
        scrubs_open = 0;
        cov_scrub_done++;
      end
    end

    // Counter events
    for (int c = 0; c < Ctxs; c++) begin
      busy_inc[c]  = $urandom_range(0, 1);
      stall_inc[c] = $urandom_range(0, 3) == 0;
    end
    rd_valid     = $urandom_range(0, 1);
    rd_ctx       = 3'($urandom);
    rd_bytes     = 7'($urandom_range(1, 64));
    wr_valid     = $urandom_range(0, 1);
    wr_ctx       = 3'($urandom);
    wr_bytes     = 7'($urandom_range(1, 64));
    small_valid  = $urandom_range(0, 2) != 0;
    small_amount = 7'($urandom_range(1, 64));

    drive_read();
  endtask

  // Reads of random syndrome and counter words, often back to back. A high
  // word whose low half carries at the coming edge is read at once, in the
  // cycle in which the carry is still on its way.
  task automatic drive_read();
    int unsigned pick;
    req_valid = $urandom_range(0, 3) != 0;
    req_ctx   = 3'($urandom_range(0, Ctxs - 1));
    pick      = $urandom_range(0, 10);
    req_word  = FaultWordW'(pick < 3 ? CauseWord + pick : CounterWord + pick - 3);
    for (int c = 0; c < Ctxs; c++) begin
      bit [3:0] wraps;
      wraps[0] = busy_inc[c] && m_busy_cycles[c][31:0] == 32'hFFFF_FFFF;
      wraps[1] = stall_inc[c] && m_stall_cycles[c][31:0] == 32'hFFFF_FFFF;
      wraps[2] = rd_valid && rd_ctx == 3'(c) && 33'(m_read_bytes[c][31:0]) + 33'(rd_bytes) > 33'hFFFF_FFFF;
      wraps[3] = wr_valid && wr_ctx == 3'(c) && 33'(m_write_bytes[c][31:0]) + 33'(wr_bytes) > 33'hFFFF_FFFF;
      for (int k = 0; k < 4; k++) begin
        if (wraps[k] && $urandom_range(0, 1) == 0) begin
          req_valid = 1'b1;
          req_ctx   = 3'(c);
          req_word  = FaultWordW'(CounterWord + 2 * k + 1);
        end
      end
    end
  endtask

  // Low halves of counters preset just below the carry, so the high words
  // and the carry are read while the counters run. The preset is forced
  // right after a clock edge and released at the next falling edge, and the
  // model takes the same values after its step of that edge.
  localparam int unsigned PresetGap = 3000;

  bit        preset_go;
  bit [31:0] preset_low[4][Ctxs];

  for (genvar c = 0; c < NumCtx; c++) begin : g_preset
    always @(posedge preset_go) begin
      force u_dut.g_count[c].u_busy_cycles.low_q = preset_low[0][c];
      force u_dut.g_count[c].u_stall_cycles.low_q = preset_low[1][c];
      force u_dut.g_count[c].u_read_bytes.low_q = preset_low[2][c];
      force u_dut.g_count[c].u_write_bytes.low_q = preset_low[3][c];
    end

    always @(negedge preset_go) begin
      release u_dut.g_count[c].u_busy_cycles.low_q;
      release u_dut.g_count[c].u_stall_cycles.low_q;
      release u_dut.g_count[c].u_read_bytes.low_q;
      release u_dut.g_count[c].u_write_bytes.low_q;
    end
  end

  // The counter checker sees the preset as lost events, so assertions are
  // off from the preset until the edge after its release
  task automatic preset_counters();
    for (int c = 0; c < Ctxs; c++) begin
      for (int k = 0; k < 4; k++)
      preset_low[k][c] = 32'hFFFF_FFFF - 32'($urandom_range(0, PresetGap));
    end
    $assertoff;
    fork
      begin
        @(posedge clk);
        #1;
        preset_go = 1'b1;
        for (int c = 0; c < Ctxs; c++) begin
          m_busy_cycles[c]  = {m_busy_cycles[c][63:32], preset_low[0][c]};
          m_stall_cycles[c] = {m_stall_cycles[c][63:32], preset_low[1][c]};
          m_read_bytes[c]   = {m_read_bytes[c][63:32], preset_low[2][c]};
          m_write_bytes[c]  = {m_write_bytes[c][63:32], preset_low[3][c]};
        end
        @(negedge clk);
        preset_go = 1'b0;
        @(posedge clk);
        @(negedge clk);
        $asserton;
      end
    join_none
  endtask

  // ----------------------------------------------------------------------------
  // Main sequence
  // ----------------------------------------------------------------------------

  initial begin
    int unsigned seed;
    int unsigned pending_count;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);

    drive_idle();
    model_reset();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    #2 rst_n = 1'b1;

    for (int cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      compare();

      // Traffic phases, including quiet ones in which resets complete
      if (cycle % 1000 == 0) begin
        fault_percent   = $urandom_range(0, 3) * 5;
        busy_percent    = $urandom_range(0, 3) * 20;
        reset_permille  = $urandom_range(1, 3) * 5;
        enable_permille = $urandom_range(1, 3) * 3;
        focus_ctxs      = $urandom_range(1, 4) * 2;
      end

      pending_count = 0;
      for (int c = 0; c < Ctxs; c++) pending_count += m_pending[c];
      if (pending_count >= 2) cov_scrub_queue++;

      // Reset in mid-traffic, then traffic in the first cycle after it
      if (cycle % 9973 == 5000) begin
        #2 rst_n = 1'b0;
        @(negedge clk);
        compare();
        drive_idle();
        @(negedge clk);
        compare();
        #2 rst_n = 1'b1;
        cov_rst++;
        @(negedge clk);
        compare();
        for (int c = 0; c < Ctxs; c++) ctx_cfg[c].enable = 1'b1;
        reset_req[0] = 1'b1;
        drive_read();
        cov_first_cycle++;
        continue;
      end

      drive_cycle();
      if (cycle % 12000 == 2000) preset_counters();
    end

    if (cov_record == 0) fail("no fault recorded");
    if (cov_multi == 0) fail("no same-cycle faults of one context");
    if (cov_overflow_late == 0) fail("no late fault");
    for (int s = 0; s < 4; s++) begin
      if (cov_reset_from[s] == 0) fail($sformatf("no reset request in state %0d", s));
    end
    if (cov_complete == 0 || cov_complete_enabled == 0) fail("no reset completion");
    if (cov_scrub_queue == 0) fail("no queued scrubs");
    if (cov_scrub_done == 0) fail("no scrub completed");
    if (cov_disable_active == 0) fail("no disable of an active context");
    if (cov_reset_beats_fault == 0) fail("no reset and fault in one cycle");
    if (cov_drain_restart == 0) fail("no drain restarted by busy");
    if (cov_small_wrap == 0) fail("no counter carry");
    if (cov_rst == 0 || cov_first_cycle == 0) fail("no reset in mid-traffic");
    for (int w = CauseWord; w < CounterWord + 8; w++) begin
      if (w != AddrHiWord + 1 && cov_reads[w] == 0) fail($sformatf("word %0d never read", w));
    end
    if (cov_read_high == 0) fail("no counter read with its high word set");
    if (cov_read_carry == 0) fail("no high word read in the cycle of its carry");
    if (cov_read_back_to_back == 0) fail("no back-to-back reads");

    $display("fault_ctr: recorded %0d multi %0d late %0d completes %0d scrubs %0d restarts %0d",
             cov_record, cov_multi, cov_overflow_late, cov_complete, cov_scrub_done,
             cov_drain_restart);
    $display("fault_ctr: reads of high words %0d, in a carry cycle %0d, back to back %0d",
             cov_read_high, cov_read_carry, cov_read_back_to_back);
    $display("TEST %s PASS", TestName);
    $finish;
  end

endmodule
