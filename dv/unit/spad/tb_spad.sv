// ============================================================================
// tb_spad.sv
// Scratchpad unit test against a reference memory
// ============================================================================

module tb_spad;
  import scn_pkg::*;

  // ----------------------------------------------------------------------------
  // Lane map and limits
  // ----------------------------------------------------------------------------

  localparam int NumLanes = StgRdLanes + WbWrLanes + VecRdLanes + DmaRdLanes + DmaWrLanes;
  localparam int WbBase = StgRdLanes;
  localparam int VecBase = WbBase + WbWrLanes;
  localparam int DmaRdBase = VecBase + VecRdLanes;
  localparam int DmaWrBase = DmaRdBase + DmaRdLanes;
  localparam int AgeLimit = 8;
  localparam int WaitBound = 16;
  localparam int HotLanes = 9;
  localparam int GranuleWords = 2048;
  localparam int GranulesPerCtx = 4;
  localparam int WatchdogLimit = 200000;
  localparam int ScrubRows = GranuleWords / SpadBanks;
  localparam int ScrubBusyLimit = ScrubRows * (WaitBound + 1) + 4;

  typedef enum int {
    MODE_IDLE,
    MODE_RANDOM,
    MODE_FULL,
    MODE_HOT
  } mode_e;

  typedef struct {
    int word;
    int cycle;
  } fail_t;

  typedef struct {
    int           due;
    logic         known;
    logic [127:0] data;
    bit           after_drop;
  } expect_t;

  function automatic bit lane_is_write(int lane);
    return (lane >= WbBase && lane < VecBase) || lane >= DmaWrBase;
  endfunction

  function automatic int bank_of(int word);
    return (word & 31) ^ ((word >> 5) & 31);
  endfunction

  function automatic int granule_of(int word);
    return (word >> 11) & 31;
  endfunction

  // ----------------------------------------------------------------------------
  // DUT
  // ----------------------------------------------------------------------------

  logic clk;
  logic rst_n;

  scn_ctx_cfg_t [NumCtx-1:0] ctx_cfg;
  logic [NumCtx-1:0] ctx_stop;
  logic [NumLanes-1:0] lane_valid;
  scn_spad_req_t [NumLanes-1:0] lane_req;
  logic [NumLanes-1:0] lane_ready;
  logic [NumLanes-1:0] lane_rdata_valid;
  logic [NumLanes-1:0][SpadWordBits-1:0] lane_rdata;

  logic [StgRdLanes-1:0] stg_ready;
  logic [StgRdLanes-1:0] stg_rdata_valid;
  logic [StgRdLanes-1:0][SpadWordBits-1:0] stg_rdata;
  logic [WbWrLanes-1:0] wb_ready;
  logic [VecRdLanes-1:0] vec_ready;
  logic [VecRdLanes-1:0] vec_rdata_valid;
  logic [VecRdLanes-1:0][SpadWordBits-1:0] vec_rdata;
  logic [DmaRdLanes-1:0] dma_rd_ready;
  logic [DmaRdLanes-1:0] dma_rd_rdata_valid;
  logic [DmaRdLanes-1:0][SpadWordBits-1:0] dma_rd_rdata;
  logic [DmaWrLanes-1:0] dma_wr_ready;

  logic fault_valid;
  scn_fault_t fault;
  logic [NumCtx-1:0] fault_busy;
  logic scrub_valid;
  logic [CtxW-1:0] scrub_ctx;
  logic [NumGranules-1:0] scrub_mask;
  logic scrub_done;
  logic [NumCtx-1:0][RingIdxW-1:0] retire_idx;

  scn_spad #(
      .AGE_LIMIT(AgeLimit)
  ) u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .host_all_ctx_cfg       (ctx_cfg),
      .cmd_spad_retire_idx    (retire_idx),
      .fault_all_stop         (ctx_stop),
      .stg_spad_req_valid     (lane_valid[0+:StgRdLanes]),
      .stg_spad_req           (lane_req[0+:StgRdLanes]),
      .spad_stg_req_ready     (stg_ready),
      .spad_stg_rdata_valid   (stg_rdata_valid),
      .spad_stg_rdata         (stg_rdata),
      .wb_spad_req_valid      (lane_valid[WbBase+:WbWrLanes]),
      .wb_spad_req            (lane_req[WbBase+:WbWrLanes]),
      .spad_wb_req_ready      (wb_ready),
      .vec_spad_req_valid     (lane_valid[VecBase+:VecRdLanes]),
      .vec_spad_req           (lane_req[VecBase+:VecRdLanes]),
      .spad_vec_req_ready     (vec_ready),
      .spad_vec_rdata_valid   (vec_rdata_valid),
      .spad_vec_rdata         (vec_rdata),
      .dma_spad_rd_req_valid  (lane_valid[DmaRdBase+:DmaRdLanes]),
      .dma_spad_rd_req        (lane_req[DmaRdBase+:DmaRdLanes]),
      .spad_dma_rd_req_ready  (dma_rd_ready),
      .spad_dma_rd_rdata_valid(dma_rd_rdata_valid),
      .spad_dma_rd_rdata      (dma_rd_rdata),
      .dma_spad_wr_req_valid  (lane_valid[DmaWrBase+:DmaWrLanes]),
      .dma_spad_wr_req        (lane_req[DmaWrBase+:DmaWrLanes]),
      .spad_dma_wr_req_ready  (dma_wr_ready),
      .spad_fault_valid       (fault_valid),
      .spad_fault             (fault),
      .spad_fault_busy        (fault_busy),
      .fault_spad_scrub_valid (scrub_valid),
      .fault_spad_scrub_ctx   (scrub_ctx),
      .fault_spad_scrub_mask  (scrub_mask),
      .spad_fault_scrub_done  (scrub_done)
  );

  assign lane_ready = {dma_wr_ready, dma_rd_ready, vec_ready, wb_ready, stg_ready};
  assign lane_rdata_valid = {
    {DmaWrLanes{1'b0}}, dma_rd_rdata_valid, vec_rdata_valid, {WbWrLanes{1'b0}}, stg_rdata_valid
  };
  assign lane_rdata = {
    {DmaWrLanes{128'b0}}, dma_rd_rdata, vec_rdata, {WbWrLanes{128'b0}}, stg_rdata
  };

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ----------------------------------------------------------------------------
  // Reference state
  // ----------------------------------------------------------------------------

  logic [127:0] mem[int];
  expect_t read_queue[NumLanes][$];
  fail_t fail_words[NumCtx][$];
  int wait_cycles[NumLanes];
  int recent_writes[2][$];
  bit ctx_high[NumCtx];
  bit ctx_blocked[NumCtx];

  mode_e mode;
  int cycle;
  int since_reset;
  int reset_hold;
  int reset_request;
  bit scrub_running;
  int scrub_start_cycle;
  int scrub_cycles;
  int max_wait;
  int reads_checked;
  int data_compared;
  int writes_done;
  int faults_seen;
  int fail_requests;
  int high_overtakes;
  int aged_grants;
  int dropped_writes;
  int dropped_compared;
  bit dropped_words[int];
  int errors;
  int hot_bank_lanes[HotLanes];
  int seed;
  // Retire index driven at each of the last two clock edges, newest first
  logic [NumCtx-1:0][RingIdxW-1:0] retire_hist[2];

  task automatic fail(input string reason);
    $display("TEST spad FAIL: %s (cycle %0d)", reason, cycle);
    $fatal(1);
  endtask

  // ----------------------------------------------------------------------------
  // Request generation
  // ----------------------------------------------------------------------------

  function automatic int pick_ctx();
    int c;
    for (int tries = 0; tries < 16; tries++) begin
      c = $urandom_range(NumCtx - 1);
      if (!ctx_blocked[c]) return c;
    end
    return 0;
  endfunction

  function automatic scn_spad_req_t make_request(int lane, bit allow_fault, int span);
    scn_spad_req_t req;
    int c;
    int granule;
    int offset;
    c = pick_ctx();
    granule = c * GranulesPerCtx + $urandom_range(GranulesPerCtx - 1);
    if (allow_fault && $urandom_range(99) < 8) begin
      granule = (granule + GranulesPerCtx * (1 + $urandom_range(NumCtx - 2))) % NumGranules;
    end
    offset = $urandom_range(span - 1);
    req.ctx = CtxW'(c);
    req.high_prio = ctx_high[c];
    req.write = lane_is_write(lane);
    req.word_addr = SpadWordAddrW'(granule * GranuleWords + offset);
    req.wdata = {$urandom, $urandom, $urandom, $urandom};
    if (!lane_is_write(lane)) req.wdata = '0;
    return req;
  endfunction

  // Hot lanes all address bank 0 inside their own partition
  function automatic scn_spad_req_t make_hot_request(int lane);
    scn_spad_req_t req;
    int row_bits;
    req = make_request(lane, 1'b0, GranuleWords);
    row_bits = $urandom_range(31);
    req.word_addr[10:0] = 11'(($urandom_range(1) << 10) | (row_bits << 5) | row_bits);
    return req;
  endfunction

  function automatic bit is_hot(int lane);
    foreach (hot_bank_lanes[i]) if (hot_bank_lanes[i] == lane) return 1'b1;
    return 1'b0;
  endfunction

  // ----------------------------------------------------------------------------
  // Per-cycle model and checks
  // ----------------------------------------------------------------------------

  logic [NumLanes-1:0] next_valid;
  scn_spad_req_t [NumLanes-1:0] next_req;

  always @(posedge clk) begin
    cycle++;
    if (cycle > WatchdogLimit) fail("watchdog expired");
    next_valid = lane_valid;
    next_req   = lane_req;

    if (!rst_n) begin
      // Requesters are in reset too
      since_reset = 0;
      foreach (read_queue[lane]) read_queue[lane].delete();
      foreach (fail_words[c]) fail_words[c].delete();
      foreach (wait_cycles[lane]) wait_cycles[lane] = 0;
      next_valid = '0;
      reset_hold--;
      if (reset_hold <= 0) begin
        rst_n <= 1'b1;
        // Access in the first cycle after reset
        for (int lane = 0; lane < NumLanes; lane += 5) begin
          next_valid[lane] = 1'b1;
          next_req[lane]   = make_request(lane, 1'b0, 128);
        end
      end
    end else begin
      since_reset++;
      check_cycle();
      if (reset_request > 0) begin
        reset_request = 0;
        rst_n <= 1'b0;
        reset_hold = 3;
        // Writes granted in the last two cycles may not reach the RAM
        foreach (recent_writes[i, j]) mem.delete(recent_writes[i][j]);
        next_valid = '0;
      end else begin
        generate_requests();
      end
    end
    recent_writes[1] = recent_writes[0];
    recent_writes[0].delete();
    lane_valid <= next_valid;
    lane_req   <= next_req;

    // New retire index of every context each cycle
    retire_hist[1] = retire_hist[0];
    for (int c = 0; c < NumCtx; c++) retire_hist[0][c] = RingIdxW'($urandom);
    retire_idx <= retire_hist[0];
  end

  task automatic check_cycle();
    int winner[SpadBanks];
    bit requested[SpadBanks];
    // Read data due this cycle
    for (int lane = 0; lane < NumLanes; lane++) begin
      if (read_queue[lane].size() > 0 && read_queue[lane][0].due == cycle) begin
        expect_t head;
        head = read_queue[lane].pop_front();
        if (!lane_rdata_valid[lane]) fail($sformatf("lane %0d read data missing", lane));
        reads_checked++;
        if (head.known) begin
          data_compared++;
          if (head.after_drop) dropped_compared++;
          if (lane_rdata[lane] !== head.data) begin
            fail($sformatf("lane %0d read %h expected %h", lane, lane_rdata[lane], head.data));
          end
        end
      end else if (lane_rdata_valid[lane]) begin
        fail($sformatf("lane %0d unexpected read data", lane));
      end
    end

    // Fault reports
    if (fault_valid) begin
      int c;
      int hit;
      c   = int'(fault.ctx);
      hit = 0;
      faults_seen++;
      if (fault.cause != FAULT_PARTITION || fault.unit != UNIT_SPAD) fail("fault cause or unit");
      // No request names a descriptor, so the report carries the oldest
      // unretired one, taken in the cycle the report was registered
      if (fault.desc_idx != retire_hist[1][c]) begin
        fail($sformatf("fault of ctx %0d descriptor index %0d, expected %0d", c, fault.desc_idx,
                       retire_hist[1][c]));
      end
      // The report was chosen two cycles ago, so requests of the last cycle
      // may already be the next pending fault of the context
      foreach (fail_words[c][i]) begin
        if (fail_words[c][i].cycle <= cycle - 2 &&
            fault.addr == MemAddrW'(fail_words[c][i].word * 16)) begin
          hit = 1;
        end
      end
      if (!hit) fail($sformatf("fault of ctx %0d at %h matches no failed request", c, fault.addr));
      while (fail_words[c].size() > 0 && fail_words[c][0].cycle <= cycle - 2) begin
        void'(fail_words[c].pop_front());
      end
    end

    // Scrub completion
    if (scrub_done) begin
      if (!scrub_running) fail("scrub done without a scrub");
      scrub_running = 0;
      scrub_cycles  = cycle - scrub_start_cycle;
      for (int g = 0; g < NumGranules; g++) begin
        if (scrub_mask[g]) begin
          for (int w = 0; w < GranuleWords; w++) mem[g*GranuleWords+w] = '0;
        end
      end
    end

    // Handshakes and the reference memory
    foreach (winner[b]) begin
      winner[b] = -1;
      requested[b] = 0;
    end
    for (int lane = 0; lane < NumLanes; lane++) begin
      int word;
      int c;
      bit pass;
      if (!lane_valid[lane]) begin
        if (lane_ready[lane]) fail("ready without valid");
        continue;
      end
      word = int'(lane_req[lane].word_addr);
      c = int'(lane_req[lane].ctx);
      pass = ctx_cfg[c].granule_mask[granule_of(word)];
      if (since_reset == 1) begin
        if (lane_ready[lane]) fail("ready in the first cycle after reset");
        continue;
      end
      // A failing request is arbitrated like any other and performs nothing
      requested[bank_of(word)] = 1;
      if (lane_ready[lane]) begin
        if (winner[bank_of(word)] >= 0) fail("two grants in one bank");
        winner[bank_of(word)] = lane;
        if (wait_cycles[lane] > max_wait) max_wait = wait_cycles[lane];
        if (!pass) begin
          fail_requests++;
          fail_words[c].push_back('{word, cycle});
          if (!lane_is_write(lane)) begin
            read_queue[lane].push_back('{cycle + SpadRdLatency, 1'b1, '0, 0});
          end
        end else if (lane_is_write(lane) && ctx_stop[c]) begin
          // A write of a stopped context is granted and dropped
          dropped_writes++;
          dropped_words[word] = 1;
        end else if (lane_is_write(lane)) begin
          mem[word] = lane_req[lane].wdata;
          recent_writes[0].push_back(word);
          dropped_words.delete(word);
          writes_done++;
        end else begin
          expect_t entry;
          entry.due        = cycle + SpadRdLatency;
          entry.known      = mem.exists(word);
          entry.data       = entry.known ? mem[word] : '0;
          entry.after_drop = dropped_words.exists(word);
          read_queue[lane].push_back(entry);
        end
      end
    end

    // Bank arbitration rule
    for (int b = 0; b < SpadBanks; b++) begin
      int first_any;
      int first_high;
      bit any_aged;
      if (!requested[b]) continue;
      if (winner[b] < 0) begin
        if (!scrub_running) fail($sformatf("bank %0d idle with a request", b));
        continue;
      end
      first_any  = -1;
      first_high = -1;
      any_aged   = 0;
      for (int lane = 0; lane < NumLanes; lane++) begin
        int word;
        word = int'(lane_req[lane].word_addr);
        if (!lane_valid[lane] || bank_of(word) != b) continue;
        if (first_any < 0) first_any = lane;
        if (first_high < 0 && lane_req[lane].high_prio) first_high = lane;
        if (wait_cycles[lane] >= AgeLimit) any_aged = 1;
      end
      if (any_aged) begin
        if (wait_cycles[winner[b]] < AgeLimit)
          fail($sformatf("bank %0d passed over an aged request", b));
        aged_grants++;
      end else if (first_high >= 0) begin
        if (winner[b] != first_high) fail($sformatf("bank %0d high-priority order", b));
        if (first_any != first_high) high_overtakes++;
      end else if (winner[b] != first_any) begin
        fail($sformatf("bank %0d lane order", b));
      end
    end

    // Wait counts
    for (int lane = 0; lane < NumLanes; lane++) begin
      if (lane_valid[lane] && !lane_ready[lane] && since_reset > 1) wait_cycles[lane]++;
      else wait_cycles[lane] = 0;
    end
    if (max_wait > WaitBound) fail($sformatf("request waited %0d cycles", max_wait));
  endtask

  task automatic generate_requests();
    for (int lane = 0; lane < NumLanes; lane++) begin
      bit free;
      free = !lane_valid[lane] || lane_ready[lane];
      if (!free) continue;
      next_valid[lane] = 1'b0;
      case (mode)
        MODE_RANDOM: begin
          if ($urandom_range(99) < 55) begin
            next_valid[lane] = 1'b1;
            next_req[lane]   = make_request(lane, 1'b1, 128);
          end
        end
        MODE_FULL: begin
          next_valid[lane] = 1'b1;
          next_req[lane]   = make_request(lane, 1'b0, GranuleWords);
        end
        MODE_HOT: begin
          if (is_hot(lane)) begin
            next_valid[lane] = 1'b1;
            next_req[lane]   = make_hot_request(lane);
          end
        end
        default: ;
      endcase
    end
  endtask

  // ----------------------------------------------------------------------------
  // Sequence
  // ----------------------------------------------------------------------------

  task automatic run_mode(input mode_e new_mode, input int cycles);
    mode = new_mode;
    repeat (cycles) @(posedge clk);
  endtask

  task automatic drain();
    mode = MODE_IDLE;
    repeat (40) @(posedge clk);
    for (int lane = 0; lane < NumLanes; lane++) begin
      if (read_queue[lane].size() != 0) fail("reads outstanding after drain");
    end
    for (int c = 0; c < NumCtx; c++) begin
      if (fail_words[c].size() != 0) fail($sformatf("ctx %0d fault never reported", c));
    end
    if (fault_busy != '0) fail("busy after drain");
  endtask

  // Requests of the scrubbed context already queued must drain first, so the
  // wait before the scrub covers the longest lane wait.
  task automatic run_scrub(input int c, input logic [NumGranules-1:0] mask, input mode_e background,
                           input int limit);
    ctx_blocked[c] = 1;
    mode = background;
    repeat (WaitBound + 2) @(posedge clk);
    scrub_running = 1;
    scrub_start_cycle = cycle + 1;
    scrub_valid <= 1'b1;
    scrub_ctx   <= CtxW'(c);
    scrub_mask  <= mask;
    @(posedge clk);
    scrub_valid <= 1'b0;
    repeat (8) @(posedge clk);
    if (mask != '0 && !fault_busy[c]) fail("context not busy during its scrub");
    while (scrub_running) begin
      if (cycle - scrub_start_cycle > limit) fail($sformatf("scrub past %0d cycles", limit));
      @(posedge clk);
    end
    ctx_blocked[c] = 0;
  endtask

  // Contexts stop and restart under traffic, while their requesters keep
  // presenting the writes they hold
  task automatic run_stops(input mode_e new_mode, input int cycles);
    mode = new_mode;
    for (int step = 0; step < cycles / 50; step++) begin
      ctx_stop <= NumCtx'($urandom) & NumCtx'($urandom);
      repeat (50) @(posedge clk);
    end
    ctx_stop <= '0;
  endtask

  initial begin
    int phase_max;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle = 0;
    rst_n = 1'b0;
    reset_hold = 5;
    reset_request = 0;
    lane_valid = '0;
    lane_req = '0;
    scrub_valid = 1'b0;
    scrub_ctx = '0;
    scrub_mask = '0;
    mode = MODE_IDLE;
    ctx_cfg = '0;
    ctx_stop = '0;
    dropped_writes = 0;
    dropped_compared = 0;
    for (int c = 0; c < NumCtx; c++) begin
      ctx_cfg[c].enable = 1'b1;
      ctx_cfg[c].granule_mask = NumGranules'(32'hF << (GranulesPerCtx * c));
      ctx_high[c] = (c == 0 || c == 5);
      ctx_blocked[c] = 0;
    end
    for (int i = 0; i < HotLanes; i++) hot_bank_lanes[i] = i * 4;

    // Fill, then random traffic with faults
    while (!rst_n) @(posedge clk);
    run_mode(MODE_RANDOM, 6000);
    drain();
    $display("random: reads %0d compared %0d writes %0d faults %0d/%0d max wait %0d",
             reads_checked, data_compared, writes_done, faults_seen, fail_requests, max_wait);

    // Full contention on every lane
    max_wait = 0;
    run_mode(MODE_FULL, 8000);
    drain();
    $display("full contention: longest wait %0d cycles, aged grants %0d", max_wait, aged_grants);

    // Nine lanes on one bank
    max_wait = 0;
    run_mode(MODE_HOT, 3000);
    drain();
    phase_max = max_wait;
    $display("hot bank, %0d lanes: longest wait %0d cycles", HotLanes, phase_max);
    if (phase_max < AgeLimit) fail("hot-bank phase produced no contention");

    // Scrub, quiet and under traffic
    run_scrub(7, (32'h1 << 29) | (32'h1 << 31), MODE_IDLE, 2 * ScrubRows + 4);
    $display("scrub of 2 granules, quiet: %0d cycles", scrub_cycles);
    run_scrub(3, 32'h1 << 13, MODE_RANDOM, ScrubBusyLimit);
    $display("scrub of 1 granule under traffic: %0d cycles", scrub_cycles);
    drain();

    // Scrub against nine lanes on one bank, where only its age gets it a turn
    run_scrub(4, 32'h1 << 17, MODE_HOT, ScrubBusyLimit);
    $display("scrub of 1 granule against the hot bank: %0d cycles", scrub_cycles);
    if (scrub_cycles <= ScrubRows + 4) fail("hot-bank scrub met no contention");
    drain();
    run_scrub(2, '0, MODE_IDLE, 8);

    // Stopped contexts under traffic and on the hot bank
    run_stops(MODE_RANDOM, 3000);
    run_stops(MODE_HOT, 2000);
    drain();
    $display("stopped contexts: %0d writes dropped, %0d reads of their words compared",
             dropped_writes, dropped_compared);
    if (dropped_writes == 0 || dropped_compared == 0) fail("no dropped write was checked");
    run_mode(MODE_RANDOM, 3000);

    // Reset in mid-traffic, then traffic from the first cycle
    reset_request = 1;
    while (rst_n) @(posedge clk);
    while (!rst_n) @(posedge clk);
    run_mode(MODE_RANDOM, 4000);
    drain();

    if (high_overtakes == 0) fail("no high-priority request overtook a lower lane");
    if (aged_grants == 0) fail("anti-starvation never engaged");
    if (faults_seen == 0 || data_compared < 1000) fail("too little checked");
    $display("checked: reads %0d compared %0d writes %0d faults %0d high overtakes %0d",
             reads_checked, data_compared, writes_done, faults_seen, high_overtakes);
    $display("TEST spad PASS");
    $finish;
  end

endmodule
