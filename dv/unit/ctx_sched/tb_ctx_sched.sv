// ============================================================================
// tb_ctx_sched.sv
// Context scheduler test with command and stager stand-ins
// ============================================================================

module tb_ctx_sched #(
    parameter bit    SHORT_QUANTUM = 1'b0,
    parameter string NAME          = "ctx_sched"
);
  import scn_pkg::*;

  // ----------------------------------------------------------------------------
  // Limits
  // ----------------------------------------------------------------------------

  localparam int Quantum = 256;
  localparam int FairWindow = 100000;
  localparam int FairTolerance = 3;
  localparam int RestoreMax = 24;
  localparam int TileMax = 256;
  localparam int HighStartLimit = TileMax + RestoreMax + 16;
  localparam int BoundarySlack = 3;
  localparam int Infinite = -1;
  localparam int IdleBound = 32;

  typedef enum int {
    WD_OFF,
    WD_ALWAYS
  } wd_mode_e;

  // ----------------------------------------------------------------------------
  // DUT
  // ----------------------------------------------------------------------------

  logic                                         clk;
  logic                                         rst_n;
  scn_ctx_cfg_t [     NumCtx-1:0]               ctx_cfg;
  scn_glb_cfg_t                                 glb_cfg;
  logic         [     NumCtx-1:0]               stop;
  logic         [     NumCtx-1:0]               clear;
  logic         [     NumCtx-1:0]               tile_ready;
  logic         [     NumCtx-1:0]               work;
  logic                                         grant_valid;
  logic         [       CtxW-1:0]               grant_ctx;
  logic         [     NumCtx-1:0]               wd_count;
  logic         [     NumCtx-1:0]               progress;
  logic         [     NumCtx-1:0][RingIdxW-1:0] retire_idx;
  logic                                         cost_valid;
  logic         [       CtxW-1:0]               cost_ctx;
  logic         [TileCyclesW-1:0]               cost_cycles;
  logic         [     NumCtx-1:0]               dma_wait;
  logic                                         slot_free;
  logic                                         pending_valid;
  logic         [       CtxW-1:0]               pending_ctx;
  logic                                         owner_valid;
  logic         [       CtxW-1:0]               owner_ctx;
  logic                                         commit_valid;
  logic         [       CtxW-1:0]               commit_ctx;
  logic                                         cancel_valid;
  logic         [       CtxW-1:0]               cancel_ctx;
  logic                                         sched_cancel;
  logic                                         fault_valid;
  scn_fault_t                                   fault;
  logic         [     NumCtx-1:0]               busy_inc;
  logic         [     NumCtx-1:0]               stall_inc;

  scn_ctx_sched u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .host_all_ctx_cfg       (ctx_cfg),
      .host_all_glb_cfg       (glb_cfg),
      .fault_all_stop         (stop),
      .fault_all_clear        (clear),
      .cmd_sched_tile_ready   (tile_ready),
      .cmd_sched_work         (work),
      .sched_cmd_grant_valid  (grant_valid),
      .sched_cmd_grant_ctx    (grant_ctx),
      .cmd_sched_wd_count     (wd_count),
      .cmd_sched_progress     (progress),
      .cmd_sched_retire_idx   (retire_idx),
      .cmd_sched_tile_valid   (cost_valid),
      .cmd_sched_tile_ctx     (cost_ctx),
      .cmd_sched_tile_cycles  (cost_cycles),
      .stg_sched_slot_free    (slot_free),
      .stg_sched_pending_valid(pending_valid),
      .stg_sched_pending_ctx  (pending_ctx),
      .stg_sched_owner_valid  (owner_valid),
      .stg_sched_owner_ctx    (owner_ctx),
      .stg_all_commit_valid   (commit_valid),
      .stg_all_commit_ctx     (commit_ctx),
      .stg_all_cancel_valid   (cancel_valid),
      .stg_all_cancel_ctx     (cancel_ctx),
      .sched_stg_cancel       (sched_cancel),
      .dma_sched_wait         (dma_wait),
      .sched_fault_valid      (fault_valid),
      .sched_fault            (fault),
      .sched_fault_busy_inc   (busy_inc),
      .sched_fault_stall_inc  (stall_inc)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ----------------------------------------------------------------------------
  // Stand-in and model state
  // ----------------------------------------------------------------------------

  // Command processor
  int tiles_left[NumCtx];
  bit uncommitted[NumCtx];
  int ready_delay[NumCtx];
  int len_min[NumCtx];
  int len_max[NumCtx];
  bit cmd_enable[NumCtx];
  wd_mode_e wd_mode[NumCtx];
  bit stop_req[NumCtx];
  bit clear_req[NumCtx];
  bit dma_wait_req[NumCtx];
  bit withhold[NumCtx];

  // Stager and array
  bit deliver_pending;
  int deliver_at;
  int deliver_ctx;
  int pend_len;
  int pend_age;
  int pend_need;
  int array_left;
  int stream_len;
  int last_owner;
  bit run_check;
  int run_ctx;
  int run_length;
  int run_longest[NumCtx];

  // Previous-cycle inputs of the DUT
  logic [NumCtx-1:0] prev_ready;
  logic [NumCtx-1:0] prev_stop;
  logic [NumCtx-1:0] prev_high;
  logic [NumCtx-1:0] prev_high_sure;
  logic [NumCtx-1:0] prev_high_maybe;
  logic [NumCtx-1:0] prev_stall;
  logic prev_slot_open;
  logic prev_owner_valid;
  logic [CtxW-1:0] prev_owner_ctx;
  logic prev_pending_valid;
  logic [CtxW-1:0] prev_pending_ctx;

  // Inputs of the DUT in the current cycle
  logic [NumCtx-1:0] seen_ready;
  logic [NumCtx-1:0] seen_stop;
  logic [NumCtx-1:0] seen_high;
  logic [NumCtx-1:0] seen_high_sure;
  logic [NumCtx-1:0] seen_high_maybe;
  logic [NumCtx-1:0] seen_stall;
  logic seen_slot_open;
  logic seen_owner_valid;
  logic [CtxW-1:0] seen_owner_ctx;
  logic seen_pending_valid;
  logic [CtxW-1:0] seen_pending_ctx;

  // Budget model
  int hp_used[NumCtx];
  int window_phase;

  // Charge model: tile cycles ahead, then assigned cycles past them
  int model_reserve[NumCtx];
  int model_sent[NumCtx];
  longint model_charged[NumCtx];
  longint model_charged_seen[NumCtx];

  // Restore wait of a switch, in cycles
  int restore_min;
  int restore_max;

  // Statistics
  longint window_charge[2][NumCtx];
  longint window_total[2];
  int window_count[2];
  real worst_deviation;
  int commits[NumCtx];
  int grants[NumCtx];
  int cancels;
  int faults[NumCtx];
  int fault_cycle[NumCtx];
  int last_commit_cycle[NumCtx];
  int longest_gap[NumCtx];
  int high_ready_since;
  int high_start_worst;
  int high_starts;
  longint period_charge[NumCtx];
  longint period_total;

  // Deficit round-robin rule: service per weight unit of backlogged contexts
  bit rule_check;
  int rule_bound;
  longint rule_charge[NumCtx];
  longint rule_worst;

  // First turn after reset, in charged cycles: at the end of the turn and
  // before its last grant
  bit first_turn_open;
  int first_turn_ctx;
  longint first_turn_last;
  int first_turn_checked;

  // Runs of consecutive grants to one context, for the kept-credit case
  bit grant_runs_on;
  int grant_run_ctx[$];
  int grant_run_len[$];
  int commit_cycle_of[NumCtx];

  // Turns of the short-quantum case, counted in tiles of the other context
  int short_run_other;
  int short_run_other_longest;

  int cycle;
  int since_reset;
  int reset_request;
  int reset_hold;
  bit fair_check;
  bit stats_on;
  int seed;

  task automatic fail(input string reason);
    $display("TEST %s FAIL: %s (cycle %0d)", NAME, reason, cycle);
    $fatal(1);
  endtask

  function automatic int weight_of(int c);
    return (ctx_cfg[c].weight == 0) ? 1 : int'(ctx_cfg[c].weight);
  endfunction

  // ----------------------------------------------------------------------------
  // Per-cycle stand-ins and checks
  // ----------------------------------------------------------------------------

  logic [NumCtx-1:0] next_ready;
  logic [NumCtx-1:0] next_progress;
  logic next_pending_valid;
  logic next_cost_valid;
  logic [CtxW-1:0] next_pending_ctx;
  logic next_owner_valid;
  logic [CtxW-1:0] next_owner_ctx;
  logic next_commit;
  logic [CtxW-1:0] next_commit_ctx;
  logic next_cancel;
  logic [CtxW-1:0] next_cancel_ctx;

  task automatic reset_standins();
    deliver_pending = 0;
    array_left = 0;
    stream_len = 0;
    last_owner = -1;
    pend_age = 0;
    since_reset = 0;
    window_phase = 0;
    high_ready_since = -1;
    for (int c = 0; c < NumCtx; c++) begin
      uncommitted[c] = 0;
      ready_delay[c] = 0;
      hp_used[c] = 0;
      last_commit_cycle[c] = -1;
      model_reserve[c] = 0;
      model_sent[c] = 0;
      model_charged[c] = 0;
      model_charged_seen[c] = 0;
    end
    prev_ready = '0;
    prev_stop = '0;
    prev_high = '0;
    prev_high_sure = '0;
    prev_high_maybe = '0;
    prev_stall = '0;
    prev_slot_open = 0;
    prev_owner_valid = 0;
    prev_pending_valid = 0;
    seen_ready = '0;
    seen_stop = '0;
    seen_high = '0;
    seen_high_sure = '0;
    seen_high_maybe = '0;
    seen_stall = '0;
    seen_slot_open = 0;
    seen_owner_valid = 0;
    seen_pending_valid = 0;
    tile_ready <= '0;
    work <= '0;
    progress <= '0;
    pending_valid <= 1'b0;
    cost_valid <= 1'b0;
    slot_free <= 1'b0;
    owner_valid <= 1'b0;
    commit_valid <= 1'b0;
    cancel_valid <= 1'b0;
  endtask

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      reset_standins();
      reset_hold--;
      if (reset_hold <= 0) begin
        rst_n <= 1'b1;
        // Work is offered in the first cycle after reset
        for (int c = 0; c < NumCtx; c++) begin
          next_ready[c] = cmd_enable[c] && tiles_left[c] != 0 && !stop_req[c];
        end
        tile_ready <= next_ready;
        work       <= next_work_of();
        slot_free  <= 1'b1;
        record_next(1'b0, '0, 1'b0, '0);
      end
    end else begin
      since_reset++;
      check_outputs();
      step_standins();
      if (reset_request > 0) begin
        reset_request = 0;
        rst_n <= 1'b0;
        reset_hold = 3;
      end
    end
  end

  task automatic check_outputs();
    logic [NumCtx-1:0] expected_busy;
    // Counter pulses describe the previous cycle
    expected_busy = '0;
    if (prev_owner_valid) expected_busy[prev_owner_ctx] = 1'b1;
    if (since_reset > 1) begin
      if (busy_inc !== expected_busy) fail("busy pulse differs from the owner");
      if (stall_inc !== prev_stall)
        fail($sformatf("stall pulse %b expected %b", stall_inc, prev_stall));
    end

    // Grant, decided from the previous cycle's inputs
    if (grant_valid) begin
      int c;
      c = int'(grant_ctx);
      grants[c]++;
      if (!prev_ready[c] || prev_stop[c])
        fail($sformatf("grant to ctx %0d without a ready tile", c));
      if (!prev_slot_open) fail("grant while the stager slot was taken");
      if (deliver_pending) fail("second grant before the tile arrived");
      if ((prev_ready & prev_high_sure) != '0 && !prev_high_maybe[c]) begin
        fail($sformatf("ctx %0d granted while a high-level context was ready", c));
      end
      check_first_turn(c);
      if (grant_runs_on) begin
        if (grant_run_ctx.size() != 0 && grant_run_ctx[$] == c) begin
          grant_run_len[$] = grant_run_len[$] + 1;
        end else begin
          grant_run_ctx.push_back(c);
          grant_run_len.push_back(1);
        end
      end
      uncommitted[c] = 1;
      deliver_pending = 1;
      deliver_ctx = c;
      deliver_at = cycle + $urandom_range(1, 3);
    end

    // Cancel, decided from the previous cycle's inputs
    if (sched_cancel) begin
      if (!prev_pending_valid) fail("cancel without a pending tile");
      if (prev_high_sure[prev_pending_ctx]) fail("cancel of a high-level tile");
      if ((prev_ready & prev_high_maybe) == '0) fail("cancel without a ready high-level context");
    end

    if (fault_valid) begin
      int c;
      c = int'(fault.ctx);
      if (fault.cause != FAULT_WATCHDOG || fault.unit != UNIT_SCHED) fail("fault fields");
      if (fault.desc_idx != retire_idx[c] || fault.addr != '0) begin
        fail($sformatf(
             "ctx %0d watchdog syndrome index %0d address %0h, expected %0d and 0",
             c,
             fault.desc_idx,
             fault.addr,
             retire_idx[c]
             ));
      end
      faults[c]++;
      fault_cycle[c] = cycle;
    end
  endtask

  task automatic step_standins();
    int next_array_left;
    bit committing;
    bit any_high_ready;
    next_progress = '0;
    next_commit = 0;
    next_cancel = 0;
    next_commit_ctx = '0;
    next_cancel_ctx = '0;
    next_pending_valid = pending_valid;
    next_pending_ctx = pending_ctx;
    next_owner_ctx = owner_ctx;

    update_charges();

    // Array cycles of this cycle. The budget and the shares count every
    // cycle in which the array is assigned, restore waits included.
    if (owner_valid) hp_used[owner_ctx]++;
    if (owner_valid) begin
      if (rule_check) rule_charge[owner_ctx]++;
      if (fair_check) begin
        for (int a = 0; a < 2; a++) begin
          window_charge[a][owner_ctx]++;
          window_total[a]++;
        end
      end
      if (stats_on) begin
        period_charge[owner_ctx]++;
        period_total++;
      end
    end
    if (rule_check) check_rule();
    if (fair_check) begin
      for (int a = 0; a < 2; a++) begin
        if ((since_reset + a * FairWindow / 2) % FairWindow == 0) close_window(a);
      end
    end

    // Budget window of the model, aligned with the first cycle after reset
    window_phase++;
    if (glb_cfg.hp_window != 0 && window_phase > int'(glb_cfg.hp_window)) begin
      window_phase = 1;
      for (int c = 0; c < NumCtx; c++) hp_used[c] = 0;
    end

    // Array
    next_array_left = (array_left > 0) ? array_left - 1 : 0;
    if (pending_valid) pend_age++;
    committing = pending_valid && next_array_left == 0 && pend_age >= pend_need;
    if (committing) begin
      int c;
      int restore;
      c = int'(pending_ctx);
      restore = (c != last_owner) ? $urandom_range(restore_min, restore_max) : 0;
      next_array_left = pend_len + restore;
      stream_len = pend_len;
      next_owner_ctx = CtxW'(c);
      last_owner = c;
      next_pending_valid = 0;
      next_commit = 1;
      next_commit_ctx = CtxW'(c);
      uncommitted[c] = 0;
      if (tiles_left[c] > 0) tiles_left[c]--;
      commit_cycle_of[c] = cycle;
      ready_delay[c] = $urandom_range(1, 3);
      next_progress[c] = 1;
      commits[c]++;
      if (run_check) begin
        run_length = (c == run_ctx) ? run_length + 1 : 1;
        run_ctx = c;
        if (run_length > run_longest[c]) run_longest[c] = run_length;
        if (c != 0) begin
          short_run_other++;
          if (short_run_other > short_run_other_longest) short_run_other_longest = short_run_other;
        end else begin
          short_run_other = 0;
        end
      end
      if (stats_on && last_commit_cycle[c] >= 0) begin
        if (cycle - last_commit_cycle[c] > longest_gap[c])
          longest_gap[c] = cycle - last_commit_cycle[c];
      end
      last_commit_cycle[c] = cycle;
      if (ctx_cfg[c].high_prio && high_ready_since >= 0) begin
        high_starts++;
        if (cycle - high_ready_since > high_start_worst)
          high_start_worst = cycle - high_ready_since;
        high_ready_since = -1;
      end
    end else if (sched_cancel && pending_valid) begin
      int c;
      c = int'(pending_ctx);
      next_pending_valid = 0;
      next_cancel = 1;
      next_cancel_ctx = CtxW'(c);
      uncommitted[c] = 0;
      ready_delay[c] = $urandom_range(1, 3);
      cancels++;
    end
    next_owner_valid = next_array_left > 0;
    array_left = next_array_left;

    // Tile delivery into the pending slot, with its cost from the command
    // processor in the same cycle
    next_cost_valid = 0;
    if (deliver_pending && deliver_at <= cycle + 1) begin
      if (next_pending_valid) fail("tile delivered into a full slot");
      next_pending_valid = 1;
      next_pending_ctx = CtxW'(deliver_ctx);
      pend_len = $urandom_range(len_min[deliver_ctx], len_max[deliver_ctx]);
      pend_age = 0;
      pend_need = $urandom_range(1, 6);
      deliver_pending = 0;
      next_cost_valid = 1;
    end

    // Command processor readiness and watchdog inputs
    for (int c = 0; c < NumCtx; c++) begin
      if (ready_delay[c] > 0) ready_delay[c]--;
      next_ready[c] = cmd_enable[c] && tiles_left[c] != 0 && !uncommitted[c] &&
          ready_delay[c] == 0 && !stop_req[c] && !withhold[c];
    end

    // Start latency of the first high-priority tile after idle
    any_high_ready = 0;
    for (int c = 0; c < NumCtx; c++) begin
      if (ctx_cfg[c].high_prio && next_ready[c]) any_high_ready = 1;
    end
    if (any_high_ready && high_ready_since < 0) high_ready_since = cycle + 1;

    record_next(next_owner_valid, next_owner_ctx, next_pending_valid, next_pending_ctx);

    // Drive
    tile_ready <= next_ready;
    work <= next_work_of();
    progress <= next_progress;
    pending_valid <= next_pending_valid;
    pending_ctx <= next_pending_ctx;
    cost_valid <= next_cost_valid;
    if (next_cost_valid) begin
      cost_ctx <= next_pending_ctx;
      cost_cycles <= TileCyclesW'(pend_len);
    end
    slot_free <= !next_pending_valid;
    owner_valid <= next_owner_valid;
    owner_ctx <= next_owner_ctx;
    commit_valid <= next_commit;
    commit_ctx <= next_commit_ctx;
    cancel_valid <= next_cancel;
    cancel_ctx <= next_cancel_ctx;
    for (int c = 0; c < NumCtx; c++) begin
      stop[c] <= stop_req[c];
      clear[c] <= clear_req[c];
      dma_wait[c] <= dma_wait_req[c];
      wd_count[c] <= (wd_mode[c] == WD_ALWAYS);
      clear_req[c] = 0;
    end
  endtask

  // Charges of the inputs that the DUT takes at this edge, by the rule of
  // the interface specification: a tile's array cycles when it enters the
  // stager, every assigned cycle once they are used up, and a refund of
  // what is left of the newest tile when it is dropped
  task automatic update_charges();
    for (int c = 0; c < NumCtx; c++) begin
      int after_pay;
      model_charged_seen[c] = model_charged[c];
      after_pay = model_reserve[c];
      if (owner_valid && int'(owner_ctx) == c) begin
        if (model_reserve[c] > 0) after_pay--;
        else model_charged[c]++;
      end
      if (clear[c]) begin
        model_reserve[c] = 0;
        model_charged[c] = 0;
      end else if (cost_valid && int'(cost_ctx) == c) begin
        model_reserve[c] = after_pay + int'(cost_cycles);
        model_sent[c] = int'(cost_cycles);
        model_charged[c] += longint'(cost_cycles);
      end else if (cancel_valid && int'(cancel_ctx) == c) begin
        int refund;
        refund = (after_pay > model_sent[c]) ? model_sent[c] : after_pay;
        model_reserve[c] = after_pay - refund;
        model_charged[c] -= longint'(refund);
      end else begin
        model_reserve[c] = after_pay;
      end
    end
  endtask

  // A context has work while it has tiles left, ready or not
  function automatic logic [NumCtx-1:0] next_work_of();
    logic [NumCtx-1:0] w;
    for (int c = 0; c < NumCtx; c++) w[c] = cmd_enable[c] && tiles_left[c] != 0 && !stop_req[c];
    return w;
  endfunction

  // What the DUT sees in the next cycle, for the checks one cycle later
  task automatic record_next(input logic owner_v, input logic [CtxW-1:0] owner_c,
                             input logic pending_v, input logic [CtxW-1:0] pending_c);
    bit edge_near;
    prev_ready = seen_ready;
    prev_stop = seen_stop;
    prev_high = seen_high;
    prev_high_sure = seen_high_sure;
    prev_high_maybe = seen_high_maybe;
    prev_stall = seen_stall;
    prev_slot_open = seen_slot_open;
    prev_owner_valid = seen_owner_valid;
    prev_owner_ctx = seen_owner_ctx;
    prev_pending_valid = seen_pending_valid;
    prev_pending_ctx = seen_pending_ctx;
    for (int c = 0; c < NumCtx; c++) begin
      seen_ready[c] = next_ready[c] && ctx_cfg[c].enable && !stop_req[c] && !clear_req[c];
      seen_stop[c] = stop_req[c];
      seen_high[c] = ctx_cfg[c].high_prio &&
          (glb_cfg.hp_window == 0 || hp_used[c] < int'(ctx_cfg[c].hp_budget));
      // Close to a budget edge or a window edge the level is not certain
      edge_near = glb_cfg.hp_window != 0 &&
          (hp_used[c] + BoundarySlack >= int'(ctx_cfg[c].hp_budget) &&
           hp_used[c] <= int'(ctx_cfg[c].hp_budget) + BoundarySlack ||
           window_phase + BoundarySlack >= int'(glb_cfg.hp_window) ||
           window_phase <= BoundarySlack);
      seen_high_sure[c] = seen_high[c] && !edge_near;
      seen_high_maybe[c] = seen_high[c] || (ctx_cfg[c].high_prio && edge_near);
      seen_stall[c] = seen_ready[c] && !(owner_v && owner_c == CtxW'(c));
    end
    seen_slot_open = !pending_v;
    seen_owner_valid = owner_v;
    seen_owner_ctx = owner_c;
    seen_pending_valid = pending_v;
    seen_pending_ctx = pending_c;
  endtask

  task automatic close_window(input int a);
    real share;
    real expected;
    int  weight_sum;
    window_count[a]++;
    if (window_count[a] > 1) begin
      weight_sum = 0;
      for (int c = 0; c < NumCtx; c++) if (cmd_enable[c]) weight_sum += weight_of(c);
      for (int c = 0; c < NumCtx; c++) begin
        if (!cmd_enable[c]) continue;
        share = 100.0 * real'(window_charge[a][c]) / real'(window_total[a]);
        expected = 100.0 * real'(weight_of(c)) / real'(weight_sum);
        if (share - expected > worst_deviation) worst_deviation = share - expected;
        if (expected - share > worst_deviation) worst_deviation = expected - share;
        if (share - expected > FairTolerance || expected - share > FairTolerance) begin
          fail(
              $sformatf(
              "window %0d ctx %0d share %.2f%% expected %.2f%%", window_count[a], c, share, expected
              ));
        end
      end
    end
    for (int c = 0; c < NumCtx; c++) window_charge[a][c] = 0;
    window_total[a] = 0;
  endtask

  // Within a level, every backlogged context receives WEIGHT x QUANTUM cycles
  // per round. A holder overruns its credit by at most the tile it runs and
  // the one already granted behind it, and the debt is repaid in later
  // rounds. Service per weight unit of two backlogged contexts therefore
  // differs by at most two quanta and twice that overrun.
  task automatic check_rule();
    longint low;
    longint high;
    longint normalized;
    low  = 64'h7fff_ffff_ffff_ffff;
    high = 0;
    for (int c = 0; c < NumCtx; c++) begin
      if (!cmd_enable[c]) continue;
      normalized = rule_charge[c] * 64'(720720 / weight_of(c));
      if (normalized < low) low = normalized;
      if (normalized > high) high = normalized;
    end
    if ((high - low) / 720720 > rule_worst) rule_worst = (high - low) / 720720;
    if (high - low > 64'(rule_bound) * 720720) begin
      fail($sformatf(
           "service per weight unit apart by %0d cycles, rule bound %0d",
           (high - low) / 720720,
           rule_bound
           ));
    end
  endtask

  // The first turn after reset goes to the lowest ready context of its level
  // and takes tiles until its charges reach its quantum, unless it runs out
  // of work. Between low-priority contexts it takes no tile after that. A
  // grant seen here was decided on the charges before the last update.
  task automatic check_first_turn(input int c);
    longint quantum;
    if (!first_turn_open) return;
    if (first_turn_ctx < 0) begin
      first_turn_ctx  = c;
      first_turn_last = model_charged_seen[c];
      for (int o = 0; o < NumCtx; o++) begin
        if (o < c && prev_ready[o] && ctx_cfg[o].high_prio == ctx_cfg[c].high_prio)
          fail($sformatf("first turn went to ctx %0d ahead of ready ctx %0d", c, o));
      end
    end else if (c == first_turn_ctx) begin
      first_turn_last = model_charged_seen[c];
    end else begin
      quantum = longint'(weight_of(first_turn_ctx)) * longint'(glb_cfg.quantum);
      if (model_charged[first_turn_ctx] < quantum && tiles_left[first_turn_ctx] != 0) begin
        fail($sformatf(
             "first turn of ctx %0d ended after %0d of %0d cycles",
             first_turn_ctx,
             model_charged[first_turn_ctx],
             quantum
             ));
      end
      if (!ctx_cfg[first_turn_ctx].high_prio && !ctx_cfg[c].high_prio &&
          first_turn_last >= quantum) begin
        fail($sformatf(
             "first turn of ctx %0d took a tile after %0d of %0d cycles",
             first_turn_ctx,
             first_turn_last,
             quantum
             ));
      end
      first_turn_open = 0;
      first_turn_checked++;
    end
  endtask

  // ----------------------------------------------------------------------------
  // Sequence helpers
  // ----------------------------------------------------------------------------

  task automatic configure_ctx(input int c, input bit enable, input bit high, input int weight,
                               input int tiles, input int min_len, input int max_len);
    ctx_cfg[c].enable = enable;
    ctx_cfg[c].high_prio = high;
    ctx_cfg[c].weight = WeightW'(weight);
    cmd_enable[c] = enable;
    tiles_left[c] = tiles;
    len_min[c] = min_len;
    len_max[c] = max_len;
  endtask

  task automatic do_reset();
    reset_request = 1;
    while (rst_n) @(posedge clk);
    first_turn_open = 1;
    first_turn_ctx  = -1;
    first_turn_last = 0;
    while (!rst_n) @(posedge clk);
  endtask

  // Four backlogged low-priority contexts weighted 1:1:2:4, from reset
  task automatic fair_run(input int quantum, input int cycles, input bit mixed);
    string shape;
    glb_cfg.quantum = 16'(quantum);
    all_idle();
    if (mixed) begin
      // Short, long, spread and medium tiles
      configure_ctx(0, 1'b1, 1'b0, 1, Infinite, 8, 32);
      configure_ctx(1, 1'b1, 1'b0, 1, Infinite, 200, 256);
      configure_ctx(2, 1'b1, 1'b0, 2, Infinite, 8, 256);
      configure_ctx(3, 1'b1, 1'b0, 4, Infinite, 64, 128);
      shape = "per-context tile lengths";
    end else begin
      for (int c = 0; c < 4; c++)
      configure_ctx(c, 1'b1, 1'b0, 1 << (c == 0 ? 0 : c - 1), Infinite, 8, 256);
      shape = "tiles of 8 to 256 cycles";
    end
    do_reset();
    clear_stats();
    for (int a = 0; a < 2; a++) begin
      window_count[a] = 0;
      window_total[a] = 0;
      for (int c = 0; c < NumCtx; c++) window_charge[a][c] = 0;
    end
    for (int c = 0; c < NumCtx; c++) rule_charge[c] = 0;
    rule_worst = 0;
    rule_bound = 2 * quantum + 4 * (TileMax + restore_max);
    worst_deviation = 0.0;
    fair_check = 1;
    stats_on = 1;
    rule_check = 1;
    // A few cycles more, so the last window closes
    repeat (cycles + 8) @(posedge clk);
    fair_check = 0;
    rule_check = 0;
    $display(
        "fairness 1:1:2:4, QUANTUM %0d, %s, restores of %0d to %0d cycles: %0d windows, worst deviation %.2f points",
        quantum, shape, restore_min, restore_max, window_count[0] + window_count[1] - 2,
        worst_deviation);
    $display("  rule gap %0d of %0d cycles, utilization %.1f%%", rule_worst, rule_bound,
             100.0 * real'(period_total) / real'(cycles));
    if (window_count[0] < cycles / FairWindow) fail("fairness run too short");
    if (cancels != 0) fail("cancel with no high-priority context");
  endtask

  task automatic clear_stats();
    for (int c = 0; c < NumCtx; c++) begin
      commits[c] = 0;
      grants[c] = 0;
      faults[c] = 0;
      longest_gap[c] = 0;
      period_charge[c] = 0;
    end
    period_total = 0;
    cancels = 0;
    high_start_worst = 0;
    high_starts = 0;
  endtask

  task automatic all_idle();
    for (int c = 0; c < NumCtx; c++) begin
      configure_ctx(c, 1'b0, 1'b0, 1, 0, 8, 256);
      ctx_cfg[c].wdog_limit = 0;
      ctx_cfg[c].hp_budget = 0;
      wd_mode[c] = WD_OFF;
      stop_req[c] = 0;
      dma_wait_req[c] = 0;
      withhold[c] = 0;
    end
  endtask

  // Grants in a turn that starts with the given credit, for tiles of one
  // length: the holder is granted while its credit is above zero
  function automatic int turn_grants(input int credit, input int length);
    return (credit <= 0) ? 0 : (credit + length - 1) / length;
  endfunction

  // Two low-priority contexts of weights 2 and 1 with 64-cycle tiles. The
  // testbench withholds the ready of ctx 0 in some of its turns while it
  // keeps work, and once takes its work away. The expected grant runs come
  // from the credit rule of the interface specification, applied here.
  task automatic kept_credit_run();
    localparam int Length = 64;
    int q0;
    int q1;
    int c0;
    int c1;
    int expect_ctx [$];
    int expect_len [$];
    int idle_worst;
    int base;
    q0 = 2 * Quantum;
    q1 = Quantum;
    // Without restore waits the charges are the tiles' array cycles
    restore_min = 0;
    restore_max = 0;
    all_idle();
    glb_cfg.quantum = 16'(Quantum);
    configure_ctx(0, 1'b1, 1'b0, 2, Infinite, Length, Length);
    configure_ctx(1, 1'b1, 1'b0, 1, Infinite, Length, Length);
    do_reset();
    // The first turn is cut on purpose here
    first_turn_open = 0;
    clear_stats();
    grant_run_ctx.delete();
    grant_run_len.delete();
    grant_runs_on = 1;
    idle_worst = 0;

    // Turn of ctx 0 cut after three tiles by a missing ready, then ctx 1
    // takes the array while ctx 0 keeps its credit
    c0 = q0;
    c1 = 0;
    while (grants[0] < 3) @(posedge clk);
    withhold[0] = 1;
    c0 -= 3 * Length;
    expect_ctx.push_back(0);
    expect_len.push_back(3);
    while (commits[0] < 3) @(posedge clk);
    base = grants[1];
    while (grants[1] == base) @(posedge clk);
    // The slot frees with the commit, so the grant to ctx 1 is the end of
    // an idle run that started then
    if (cycle - commit_cycle_of[0] > idle_worst) idle_worst = cycle - commit_cycle_of[0];
    withhold[0] = 0;
    c1 = c1 + q1;
    expect_ctx.push_back(1);
    expect_len.push_back(turn_grants(c1, Length));
    c1 -= turn_grants(c1, Length) * Length;

    // Second turn of ctx 0 starts with the kept credit plus a quantum, at
    // most two quanta, and is cut after one tile. The credit above one
    // quantum is cut off when the turn passes.
    c0   = (c0 + q0 > 2 * q0) ? 2 * q0 : c0 + q0;
    base = grants[0];
    while (grants[0] == base) @(posedge clk);
    withhold[0] = 1;
    c0 -= Length;
    if (c0 > q0) c0 = q0;
    expect_ctx.push_back(0);
    expect_len.push_back(1);
    base = commits[0];
    while (commits[0] == base) @(posedge clk);
    base = grants[1];
    while (grants[1] == base) @(posedge clk);
    if (cycle - commit_cycle_of[0] > idle_worst) idle_worst = cycle - commit_cycle_of[0];
    withhold[0] = 0;
    c1 = ((c1 > q1) ? q1 : c1) + q1;
    expect_ctx.push_back(1);
    expect_len.push_back(turn_grants(c1, Length));
    c1 -= turn_grants(c1, Length) * Length;

    // Full turn of ctx 0, then one of ctx 1
    c0 = (c0 + q0 > 2 * q0) ? 2 * q0 : c0 + q0;
    expect_ctx.push_back(0);
    expect_len.push_back(turn_grants(c0, Length));
    c0 -= turn_grants(c0, Length) * Length;
    c1 = ((c1 > q1) ? q1 : c1) + q1;
    expect_ctx.push_back(1);
    expect_len.push_back(turn_grants(c1, Length));
    c1 -= turn_grants(c1, Length) * Length;
    while (grant_run_ctx.size() < 6) @(posedge clk);

    // Ctx 0 runs out of work after two tiles of its next turn and loses the
    // rest of its credit
    tiles_left[0] = 2;
    c0 = (c0 + q0 > 2 * q0) ? 2 * q0 : c0 + q0;
    c0 -= 2 * Length;
    if (c0 > 0) c0 = 0;
    expect_ctx.push_back(0);
    expect_len.push_back(2);
    while (grant_run_ctx.size() < 8) @(posedge clk);
    // Work returns while ctx 1 holds the turn
    if (tiles_left[0] != 0) fail("kept credit: ctx 0 did not run out of work");
    tiles_left[0] = Infinite;
    c1 = ((c1 > q1) ? q1 : c1) + q1;
    expect_ctx.push_back(1);
    expect_len.push_back(turn_grants(c1, Length));
    c1 -= turn_grants(c1, Length) * Length;
    c0 = (c0 + q0 > 2 * q0) ? 2 * q0 : c0 + q0;
    expect_ctx.push_back(0);
    expect_len.push_back(turn_grants(c0, Length));
    while (grant_run_ctx.size() < 10) @(posedge clk);
    grant_runs_on = 0;

    begin
      string runs;
      runs = "";
      for (int i = 0; i < grant_run_len.size(); i++) begin
        runs = {runs, $sformatf(" %0d:%0d", grant_run_ctx[i], grant_run_len[i])};
      end
      $display("kept credit: grant runs (ctx:tiles)%s, idle at most %0d cycles", runs, idle_worst);
    end
    for (int i = 0; i < expect_len.size(); i++) begin
      if (grant_run_ctx[i] != expect_ctx[i] || grant_run_len[i] != expect_len[i]) begin
        fail($sformatf(
             "kept credit: turn %0d went to ctx %0d for %0d tiles, expected ctx %0d for %0d",
             i,
             grant_run_ctx[i],
             grant_run_len[i],
             expect_ctx[i],
             expect_len[i]
             ));
      end
    end
    if (idle_worst > IdleBound) begin
      fail($sformatf(
           "kept credit: turn passed %0d cycles after the slot freed, bound %0d",
           idle_worst,
           IdleBound
           ));
    end
    if (cancels != 0) fail("kept credit: cancel with no high-priority context");
    restore_max = RestoreMax;
  endtask

  // Two low-priority contexts of weights 2 and 4 with 64-cycle tiles. Ctx 0
  // hands on its turn after two tiles and keeps their credit, and QUANTUM is
  // then lowered to 16 while it waits. Its kept credit is cut to the new
  // quantum, so its next turn starts with two new quanta and takes one tile.
  // The grant runs of ctx 0 are its turns only while ctx 1 takes a tile in
  // every turn. At weight 1, ctx 1 could pay its 16-cycle quantum to the
  // drain of its last tile while the stager slot was taken, and hand on its
  // turn without a grant.
  task automatic quantum_cut_run();
    localparam int Length = 64;
    localparam int NewQuantum = 16;
    int base;
    int expected;
    all_idle();
    glb_cfg.quantum = 16'(Quantum);
    configure_ctx(0, 1'b1, 1'b0, 2, Infinite, Length, Length);
    configure_ctx(1, 1'b1, 1'b0, 4, Infinite, Length, Length);
    do_reset();
    first_turn_open = 0;
    clear_stats();

    while (grants[0] < 2) @(posedge clk);
    withhold[0] = 1;
    base = grants[1];
    while (grants[1] == base) @(posedge clk);
    repeat (20) @(posedge clk);
    glb_cfg.quantum = 16'(NewQuantum);
    repeat (20) @(posedge clk);
    grant_run_ctx.delete();
    grant_run_len.delete();
    grant_runs_on = 1;
    withhold[0]   = 0;
    while (grant_run_ctx.size() < 4) @(posedge clk);
    grant_runs_on = 0;
    expected = turn_grants(2 * 2 * NewQuantum, Length);
    for (int i = 0; i < 3; i++) begin
      if (grant_run_ctx[i] == 0 && grant_run_len[i] != expected) begin
        fail($sformatf(
             "quantum cut: ctx 0 took %0d tiles in a turn after QUANTUM %0d, expected %0d",
             grant_run_len[i],
             NewQuantum,
             expected
             ));
      end
    end
    repeat (5000) @(posedge clk);
    if (commits[0] == 0 || commits[1] == 0) fail("quantum cut: a context ran no tile");
    $display("quantum cut: %0d and %0d tiles after QUANTUM %0d", commits[0], commits[1],
             NewQuantum);
    glb_cfg.quantum = 16'(Quantum);
    all_idle();
  endtask

  // HP_WINDOW and HP_BUDGET written while a window runs. The window has
  // already lasted longer than the new HP_WINDOW, so it ends at once, and
  // the high-priority context has used more than the new HP_BUDGET, so it
  // competes at the low level. From the eighth cycle after the write both
  // contexts share each 4,000-cycle window after the first 1,000 cycles of
  // the high-priority context.
  task automatic hp_window_write_run();
    localparam int Window = 4000;
    localparam int Budget = 1000;
    localparam int Span = 2 * Window;
    longint low_floor;
    longint high_ceiling;
    all_idle();
    glb_cfg.quantum   = 16'(Quantum);
    glb_cfg.hp_window = 32'd100000;
    configure_ctx(4, 1'b1, 1'b1, 1, Infinite, 64, TileMax);
    ctx_cfg[4].hp_budget = 32'd50000;
    configure_ctx(0, 1'b1, 1'b0, 1, Infinite, 64, TileMax);
    do_reset();
    first_turn_open = 0;
    repeat (6000) @(posedge clk);
    clear_stats();
    if (commits[0] != 0) fail("hp window write: low level granted inside the old budget");
    glb_cfg.hp_window = 32'(Window);
    ctx_cfg[4].hp_budget = 32'(Budget);
    repeat (8) @(posedge clk);
    clear_stats();
    repeat (Span) @(posedge clk);
    // Per window the high level takes its budget and at most one tile more,
    // and the rest is shared 1:1 within two quanta and two tiles
    low_floor = 2 * ((Window - Budget - (TileMax + RestoreMax)) / 2 - Quantum -
                     2 * (TileMax + RestoreMax));
    high_ceiling = Span - low_floor;
    $display("hp window write: ctx 4 charged %0d and ctx 0 %0d of %0d cycles", period_charge[4],
             period_charge[0], Span);
    if (period_charge[0] < low_floor)
      fail($sformatf(
           "hp window write: low context charged %0d, at least %0d", period_charge[0], low_floor));
    if (period_charge[4] > high_ceiling)
      fail($sformatf(
           "hp window write: high context charged %0d, at most %0d", period_charge[4], high_ceiling
           ));
    glb_cfg.hp_window = 32'd100000;
    all_idle();
  endtask

  // ----------------------------------------------------------------------------
  // Sequence
  // ----------------------------------------------------------------------------

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle = 0;
    rst_n = 1'b0;
    reset_hold = 4;
    reset_request = 0;
    fair_check = 0;
    stats_on = 0;
    rule_check = 0;
    first_turn_open = 0;
    first_turn_checked = 0;
    run_check = 0;
    grant_runs_on = 0;
    worst_deviation = 0.0;
    restore_min = 0;
    restore_max = RestoreMax;
    ctx_cfg = '0;
    glb_cfg = '0;
    glb_cfg.quantum = 16'(Quantum);
    glb_cfg.hp_window = 32'd100000;
    stop = '0;
    clear = '0;
    dma_wait = '0;
    wd_count = '0;
    for (int c = 0; c < NumCtx; c++) begin
      clear_req[c]  = 0;
      retire_idx[c] = RingIdxW'($urandom());
    end
    all_idle();

    // The short-quantum check runs as a test of its own (ctx_sched_short),
    // so that its known failure leaves this test and its mutants meaningful
    if (!SHORT_QUANTUM) begin
      // Fair sharing, 1:1:2:4, at the default quantum, below one tile and far
      // below it
      fair_run(Quantum, 1100000, 1'b0);
      fair_run(Quantum, 700000, 1'b1);
      fair_run(64, 700000, 1'b1);
      fair_run(16, 700000, 1'b0);
      fair_run(1, 700000, 1'b1);

      // Restore waits of a few short tiles on every switch, which the shares
      // of assigned cycles include
      restore_min = 120;
      restore_max = 180;
      fair_run(Quantum, 500000, 1'b1);
      restore_min = 0;
      restore_max = RestoreMax;
      if (first_turn_checked != 6) fail("first turn not checked after every reset");

      // Turn passes from a holder without a ready tile, which keeps its credit
      kept_credit_run();

      // QUANTUM lowered while a context off its turn keeps credit
      quantum_cut_run();

      // Budget registers written while a window runs
      hp_window_write_run();

      // Reset in mid-traffic, work offered in the first cycle after it
      glb_cfg.quantum = 16'(Quantum);
      configure_ctx(0, 1'b1, 1'b0, 1, Infinite, 8, 256);
      configure_ctx(1, 1'b1, 1'b0, 1, Infinite, 8, 256);
      configure_ctx(2, 1'b1, 1'b0, 2, Infinite, 8, 256);
      configure_ctx(3, 1'b1, 1'b0, 4, Infinite, 8, 256);
      repeat (5000) @(posedge clk);
      do_reset();
      repeat (2) @(posedge clk);
      for (int c = 0; c < 4; c++) commits[c] = 0;
      repeat (6000) @(posedge clk);
      for (int c = 0; c < 4; c++)
      if (commits[c] == 0) fail($sformatf("no tile of ctx %0d after reset", c));

      // High-priority bypass and replacement
      configure_ctx(4, 1'b1, 1'b1, 4, 0, 32, 128);
      configure_ctx(5, 1'b1, 1'b1, 1, 0, 8, 64);
      ctx_cfg[4].hp_budget = 32'd100000;
      ctx_cfg[5].hp_budget = 32'd100000;
      do_reset();
      clear_stats();
      for (int burst = 0; burst < 20; burst++) begin
        repeat ($urandom_range(3000, 9000)) @(posedge clk);
        tiles_left[4] = 4;
        tiles_left[5] = 2;
        while (tiles_left[4] != 0 || tiles_left[5] != 0) @(posedge clk);
      end
      $display("high priority: %0d tiles in 20 bursts, worst start %0d cycles, %0d cancels",
               high_starts, high_start_worst, cancels);
      if (high_starts != 20 * 6) fail("high-priority tiles not all started");
      // One replacement at most per burst, none between tiles of a burst
      if (cancels > 20) fail("low-priority tiles granted and replaced inside a burst");
      configure_ctx(5, 1'b0, 1'b0, 1, 0, 8, 256);
      if (high_start_worst > HighStartLimit) fail("high-priority start too slow");
      if (cancels == 0) fail("no pending low-priority tile was replaced");

      // High-priority budget: 20,000 of every 100,000 cycles at the high level
      configure_ctx(4, 1'b1, 1'b1, 8, Infinite, 8, 256);
      ctx_cfg[4].hp_budget = 32'd20000;
      do_reset();
      clear_stats();
      for (int w = 0; w < 4; w++) begin
        for (int c = 0; c < NumCtx; c++) period_charge[c] = 0;
        period_total = 0;
        repeat (100000) @(posedge clk);
        // After its budget ctx 4 shares the rest 8:8 with the low level
        if (period_charge[4] < 57000 || period_charge[4] > 63000) begin
          fail($sformatf("hp budget window: ctx 4 charged %0d", period_charge[4]));
        end
        for (int c = 0; c < 4; c++) if (period_charge[c] == 0) fail("low-priority context starved");
      end
      $display("hp budget: ctx 4 charged %0d in the last window, longest low wait %0d %0d %0d %0d",
               period_charge[4], longest_gap[0], longest_gap[1], longest_gap[2], longest_gap[3]);
      for (int c = 0; c < 4; c++) begin
        // Two budgets back to back, plus one round of the low level
        if (longest_gap[c] > 2 * (20000 + TileMax + RestoreMax) + 8000)
          fail("low wait past the bound");
      end

      // Watchdog: a starved weight-1 context never faults, a real stall does
      all_idle();
      for (int c = 0; c < 4; c++) configure_ctx(c, 1'b1, 1'b0, 15, Infinite, 200, 256);
      configure_ctx(7, 1'b1, 1'b0, 1, Infinite, 200, 256);
      ctx_cfg[7].wdog_limit = 32'd2000;
      wd_mode[7] = WD_ALWAYS;
      configure_ctx(6, 1'b1, 1'b0, 1, 0, 8, 256);
      ctx_cfg[6].wdog_limit = 32'd1500;
      do_reset();
      clear_stats();
      repeat (500) @(posedge clk);
      begin
        int start_cycle;
        start_cycle = cycle;
        wd_mode[6]  = WD_ALWAYS;
        repeat (1600) @(posedge clk);
        if (faults[6] != 1) fail("stalled context did not fault");
        if (fault_cycle[6] - start_cycle < 1500 || fault_cycle[6] - start_cycle > 1506) begin
          fail($sformatf("watchdog fired after %0d cycles", fault_cycle[6] - start_cycle));
        end
      end
      stop_req[6] = 1;
      repeat (100000) @(posedge clk);
      if (faults[6] != 1) fail("watchdog fault repeated");
      if (faults[7] != 0) fail("starved low-weight context faulted");
      if (commits[7] == 0) fail("low-weight context never ran");
      $display("watchdog: weight-1 context waited up to %0d cycles without a fault",
               longest_gap[7]);
      if (longest_gap[7] < 2000) fail("watchdog case did not starve the context past its limit");

      // Clear, then DMA wait pauses the count and progress restarts it
      clear_req[6] = 1;
      repeat (2) @(posedge clk);
      stop_req[6] = 0;
      dma_wait_req[6] = 1;
      repeat (5000) @(posedge clk);
      if (faults[6] != 1) fail("watchdog counted during a DMA wait");
      dma_wait_req[6] = 0;
      // A new retire index, so the second syndrome must not repeat the first
      retire_idx[6]   = retire_idx[6] ^ RingIdxW'($urandom_range(4095, 1));
      repeat (1400) @(posedge clk);
      if (faults[6] != 1) fail("watchdog fired early after clear");
      repeat (120) @(posedge clk);
      if (faults[6] != 2) fail("watchdog did not fire again after clear");
      wd_mode[6]  = WD_OFF;

      // Stop: no grant to a stopped context, clear restores it
      stop_req[1] = 1;
      repeat (10) @(posedge clk);
      grants[1] = 0;
      repeat (20000) @(posedge clk);
      if (grants[1] != 0) fail("grant to a stopped context");
      clear_req[1] = 1;
      repeat (2) @(posedge clk);
      stop_req[1] = 0;
      repeat (20000) @(posedge clk);
      if (grants[1] == 0) fail("cleared context never granted");
    end else begin
      // Quantum below one tile: a context charged past its quantum by one
      // tile hands the array on at that tile's end, so with another context
      // of its level backlogged it never runs two tiles in a row
      all_idle();
      glb_cfg.quantum = 16'd8;
      configure_ctx(0, 1'b1, 1'b0, 15, Infinite, 128, 128);
      configure_ctx(1, 1'b1, 1'b0, 4, Infinite, 8, 8);
      do_reset();
      clear_stats();
      stats_on = 1;
      run_ctx = -1;
      run_length = 0;
      for (int c = 0; c < NumCtx; c++) run_longest[c] = 0;
      short_run_other = 0;
      short_run_other_longest = 0;
      run_check = 1;
      repeat (20000) @(posedge clk);
      run_check = 0;
      $display("short quantum: %0d and %0d tiles, longest runs %0d and %0d", commits[0],
               commits[1], run_longest[0], run_longest[1]);
      if (commits[0] == 0 || commits[1] == 0) fail("short quantum: a context ran no tile");
      if (run_longest[0] > 1) begin
        fail($sformatf(
             "short quantum: ctx 0 ran %0d tiles of 128 cycles in a row on a quantum of 120",
             run_longest[0]
             ));
      end
      // Each round adds 120 cycles to ctx 0 against its 128-cycle tile and a
      // restore wait of at most 24 cycles, so its debt grows by at most 32 a
      // round, and it passes a round only at a debt of one quantum, never two
      // in a row. Ctx 1 takes at most four 8-cycle tiles per turn, so it runs
      // at most eight tiles in a row.
      if (short_run_other_longest > 8) begin
        fail($sformatf(
             "short quantum: ctx 0 passed whole rounds, ctx 1 ran %0d tiles in a row",
             short_run_other_longest
             ));
      end
      // Assigned cycles per weight unit within two tiles of ctx 0, restore
      // waits included, over the run
      if (period_charge[0] * 4 < period_charge[1] * 15 - 2 * 15 * (128 + RestoreMax) ||
          period_charge[0] * 4 > period_charge[1] * 15 + 2 * 15 * (128 + RestoreMax)) begin
        fail($sformatf(
             "short quantum: ctx 0 assigned %0d cycles against %0d of ctx 1 at weights 15:4",
             period_charge[0],
             period_charge[1]
             ));
      end
      // The first turns after this reset are checked too
      if (first_turn_checked != 1) fail("short quantum: first turn not checked");
    end

    $display("TEST %s PASS", NAME);
    $finish;
  end

  initial begin
    #(2 * 6000000);
    $display("TEST %s FAIL: watchdog expired", NAME);
    $fatal(1);
  end

endmodule
