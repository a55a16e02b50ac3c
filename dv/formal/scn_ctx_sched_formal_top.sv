// ============================================================================
// scn_ctx_sched_formal_top.sv
// Scheduler grant-bound proof with a stager model
// ============================================================================

module scn_ctx_sched_formal_top
  import scn_pkg::*;
#(
    parameter int unsigned TILE_MAX    = 1,
    parameter int unsigned DELIVER_MAX = 1,
    parameter int unsigned COMMIT_MAX  = 1,
    parameter int unsigned FREE_MAX    = 1,
    parameter int unsigned QUANTUM     = 2,
    parameter int unsigned WEIGHT_MAX  = 2,
    parameter int unsigned OTHER_MAX   = 1,
    parameter int unsigned ACTIVE_CTX  = 2,
    parameter int unsigned WAIT_BOUND  = 52,
    parameter bit          OTHERS_FREE = 1'b1,
    parameter int unsigned WaitW       = 10
) (
    input logic              clk,
    input logic              rst_n,
    input logic [NumCtx-1:0] cmd_sched_tile_ready,
    input logic [NumCtx-1:0] cmd_sched_work,
    input logic [NumCtx-1:0] cmd_sched_wd_count,
    input logic [NumCtx-1:0] cmd_sched_progress,
    input logic [NumCtx-1:0] dma_sched_wait,
    input logic              choice_deliver,
    input logic              choice_commit,
    input logic              choice_free,
    input logic [       1:0] choice_length
);

  localparam int unsigned LengthW = $clog2(TILE_MAX + 1);
  localparam int unsigned AgeW = 3;

  // ----------------------------------------------------------------------------
  // Start in reset
  // ----------------------------------------------------------------------------

  // The initial value exists only in the proof harness
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // ----------------------------------------------------------------------------
  // Constant configuration
  // ----------------------------------------------------------------------------

  // Registers without reset or next value hold one arbitrary value
  logic [NumCtx-1:0]              enable_q;
  logic [NumCtx-1:0][WeightW-1:0] weight_q;
  logic [  CtxW-1:0]              target_q;

  always_ff @(posedge clk) begin
    enable_q <= enable_q;
    weight_q <= weight_q;
    target_q <= target_q;
  end

  scn_ctx_cfg_t [NumCtx-1:0] host_all_ctx_cfg;
  scn_glb_cfg_t              host_all_glb_cfg;

  always_comb begin
    for (int c = 0; c < int'(NumCtx); c++) begin
      host_all_ctx_cfg[c]           = '0;
      host_all_ctx_cfg[c].enable    = enable_q[c];
      host_all_ctx_cfg[c].high_prio = 1'b0;
      host_all_ctx_cfg[c].weight    = weight_q[c];
      host_all_ctx_cfg[c].hp_budget = 32'd1;
      assume ((weight_q[c] >= WeightW'(1)) && (weight_q[c] <= WeightW'(WEIGHT_MAX)));
      // A context that passes turns at will starts one with up to two of its
      // quanta, so its weight is kept small to keep the bound short
      if (OTHERS_FREE && (CtxW'(c) != target_q)) begin
        assume (weight_q[c] <= WeightW'(OTHER_MAX));
      end
      if (c >= int'(ACTIVE_CTX)) begin
        assume (!enable_q[c]);
      end
    end
    host_all_glb_cfg           = '0;
    host_all_glb_cfg.quantum   = 16'(QUANTUM);
    host_all_glb_cfg.hp_window = '0;
  end

  // The target is backlogged. The other contexts are too, or with
  // OTHERS_FREE they offer tiles and work at will, so they can pass turns
  // with credit kept and come back.
  always_comb begin
    if (rst_n) begin
      if (OTHERS_FREE) begin
        assume (cmd_sched_tile_ready[target_q] == enable_q[target_q]);
        assume (cmd_sched_work[target_q] == enable_q[target_q]);
      end else begin
        assume (cmd_sched_tile_ready == enable_q);
        assume (cmd_sched_work == enable_q);
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Scheduler
  // ----------------------------------------------------------------------------

  logic                         sched_cmd_grant_valid;
  logic       [       CtxW-1:0] sched_cmd_grant_ctx;
  logic                         stg_sched_slot_free;
  logic                         stg_sched_pending_valid;
  logic       [       CtxW-1:0] stg_sched_pending_ctx;
  logic                         stg_sched_owner_valid;
  logic       [       CtxW-1:0] stg_sched_owner_ctx;
  logic                         stg_all_commit_valid;
  logic       [       CtxW-1:0] stg_all_commit_ctx;
  logic                         sched_stg_cancel;
  logic                         sched_fault_valid;
  scn_fault_t                   sched_fault;
  logic       [     NumCtx-1:0] sched_fault_busy_inc;
  logic       [     NumCtx-1:0] sched_fault_stall_inc;
  logic                         cost_valid_q;
  logic       [       CtxW-1:0] cost_ctx_q;
  logic       [TileCyclesW-1:0] cost_cycles_q;

  scn_ctx_sched u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .host_all_ctx_cfg       (host_all_ctx_cfg),
      .host_all_glb_cfg       (host_all_glb_cfg),
      .fault_all_stop         ('0),
      .fault_all_clear        ('0),
      .cmd_sched_tile_ready   (cmd_sched_tile_ready),
      .cmd_sched_work         (cmd_sched_work),
      .sched_cmd_grant_valid  (sched_cmd_grant_valid),
      .sched_cmd_grant_ctx    (sched_cmd_grant_ctx),
      .cmd_sched_wd_count     (cmd_sched_wd_count),
      .cmd_sched_progress     (cmd_sched_progress),
      .cmd_sched_retire_idx   ('0),
      .cmd_sched_tile_valid   (cost_valid_q),
      .cmd_sched_tile_ctx     (cost_ctx_q),
      .cmd_sched_tile_cycles  (cost_cycles_q),
      .stg_sched_slot_free    (stg_sched_slot_free),
      .stg_sched_pending_valid(stg_sched_pending_valid),
      .stg_sched_pending_ctx  (stg_sched_pending_ctx),
      .stg_sched_owner_valid  (stg_sched_owner_valid),
      .stg_sched_owner_ctx    (stg_sched_owner_ctx),
      .stg_all_commit_valid   (stg_all_commit_valid),
      .stg_all_commit_ctx     (stg_all_commit_ctx),
      .stg_all_cancel_valid   (1'b0),
      .stg_all_cancel_ctx     ('0),
      .sched_stg_cancel       (sched_stg_cancel),
      .dma_sched_wait         (dma_sched_wait),
      .sched_fault_valid      (sched_fault_valid),
      .sched_fault            (sched_fault),
      .sched_fault_busy_inc   (sched_fault_busy_inc),
      .sched_fault_stall_inc  (sched_fault_stall_inc)
  );

  // ----------------------------------------------------------------------------
  // Command path model
  // ----------------------------------------------------------------------------

  // A granted tile reaches the stager slot within DELIVER_MAX cycles
  logic            cmd_valid_q;
  logic [CtxW-1:0] cmd_ctx_q;
  logic [AgeW-1:0] cmd_age_q;
  logic            deliver;

  assign deliver = cmd_valid_q && (choice_deliver || (cmd_age_q >= AgeW'(DELIVER_MAX - 1)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_valid_q <= 1'b0;
      cmd_ctx_q   <= '0;
      cmd_age_q   <= '0;
    end else if (sched_cmd_grant_valid) begin
      cmd_valid_q <= 1'b1;
      cmd_ctx_q   <= sched_cmd_grant_ctx;
      cmd_age_q   <= '0;
    end else if (deliver) begin
      cmd_valid_q <= 1'b0;
    end else if (cmd_valid_q) begin
      cmd_age_q <= cmd_age_q + AgeW'(1);
    end
  end

  // ----------------------------------------------------------------------------
  // Stager model
  // ----------------------------------------------------------------------------

  // A delivered tile has 1 to TILE_MAX array cycles, and its cost reaches
  // the scheduler with it. It commits within COMMIT_MAX cycles of the stream
  // going idle, and the slot reads free within FREE_MAX cycles of emptying.
  logic               pending_q;
  logic [   CtxW-1:0] pending_ctx_q;
  logic [LengthW-1:0] pending_len_q;
  logic [   AgeW-1:0] commit_age_q;
  logic               stream_q;
  logic [   CtxW-1:0] stream_ctx_q;
  logic [LengthW-1:0] stream_left_q;
  logic               commit_valid_q;
  logic [   CtxW-1:0] commit_ctx_q;
  logic [   AgeW-1:0] free_age_q;
  logic               stream_ending;
  logic               commit;
  logic [LengthW-1:0] length;

  assign stream_ending = stream_q && (stream_left_q == LengthW'(1));
  assign commit = pending_q && (!stream_q || stream_ending) &&
      (choice_commit || (commit_age_q >= AgeW'(COMMIT_MAX - 1)));
  // The choice is compared at its own width, so a long choice is cut to
  // TILE_MAX rather than wrapped
  assign length = (choice_length == '0) ? LengthW'(1) :
      ((32'(choice_length) > TILE_MAX) ? LengthW'(TILE_MAX) : LengthW'(choice_length));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q     <= 1'b0;
      pending_ctx_q <= '0;
      pending_len_q <= '0;
      commit_age_q  <= '0;
    end else if (commit) begin
      pending_q <= 1'b0;
    end else if (deliver) begin
      pending_q     <= 1'b1;
      pending_ctx_q <= cmd_ctx_q;
      pending_len_q <= length;
      commit_age_q  <= '0;
    end else if (pending_q && (!stream_q || stream_ending)) begin
      commit_age_q <= commit_age_q + AgeW'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cost_valid_q  <= 1'b0;
      cost_ctx_q    <= '0;
      cost_cycles_q <= '0;
    end else begin
      cost_valid_q <= deliver;
      if (deliver) begin
        cost_ctx_q    <= cmd_ctx_q;
        cost_cycles_q <= TileCyclesW'(length);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_q       <= 1'b0;
      stream_ctx_q   <= '0;
      stream_left_q  <= '0;
      commit_valid_q <= 1'b0;
      commit_ctx_q   <= '0;
    end else begin
      commit_valid_q <= commit;
      if (commit) begin
        commit_ctx_q  <= pending_ctx_q;
        stream_q      <= 1'b1;
        stream_ctx_q  <= pending_ctx_q;
        stream_left_q <= pending_len_q;
      end else if (stream_ending) begin
        stream_q <= 1'b0;
      end else if (stream_q) begin
        stream_left_q <= stream_left_q - LengthW'(1);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_age_q <= '0;
    end else if (pending_q || commit) begin
      free_age_q <= '0;
    end else if (free_age_q != AgeW'(FREE_MAX)) begin
      free_age_q <= free_age_q + AgeW'(1);
    end
  end

  assign stg_sched_slot_free     = !pending_q && (choice_free || (free_age_q == AgeW'(FREE_MAX)));
  assign stg_sched_pending_valid = pending_q;
  assign stg_sched_pending_ctx   = pending_ctx_q;
  assign stg_sched_owner_valid   = stream_q || pending_q;
  assign stg_sched_owner_ctx     = stream_q ? stream_ctx_q : pending_ctx_q;
  assign stg_all_commit_valid    = commit_valid_q;
  assign stg_all_commit_ctx      = commit_ctx_q;

  // ----------------------------------------------------------------------------
  // Grant bound
  // ----------------------------------------------------------------------------

  logic             target_waiting;
  logic             target_granted;
  logic [WaitW-1:0] wait_q;

  assign target_waiting = cmd_sched_tile_ready[target_q] && enable_q[target_q];
  assign target_granted = sched_cmd_grant_valid && (sched_cmd_grant_ctx == target_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else if (!target_waiting || target_granted) begin
      wait_q <= '0;
    end else if (wait_q != '1) begin
      wait_q <= wait_q + WaitW'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      a_grant_bound : assert (wait_q <= WaitW'(WAIT_BOUND));
      a_no_cancel : assert (!sched_stg_cancel);
    end
  end

  // ----------------------------------------------------------------------------
  // Induction invariants
  // ----------------------------------------------------------------------------

  // These hold in every reachable state. They keep the induction step from
  // starting a wait in a state that reset never leads to, so the bound holds
  // for a wait that begins in any cycle.
  localparam int unsigned CreditW = WeightW + 20;

  logic [NumCtx-1:0] enable_bits;

  assign enable_bits = enable_q;

  for (genvar c = 0; c < NumCtx; c++) begin : g_inv
    logic signed [CreditW-1:0] credit;
    logic signed [CreditW-1:0] quantum;
    logic                      holder;
    logic                      holder_q;

    assign credit  = $signed(u_dut.credit_q[c]);
    assign quantum = $signed(CreditW'(u_dut.quantum_q[c]));
    assign holder  = u_dut.u_low_level.turn_valid_q && (u_dut.u_low_level.turn_ctx_q == CtxW'(c));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        holder_q <= 1'b0;
      end else begin
        holder_q <= holder;
      end
    end

    // Off the turn for two cycles a context keeps at most one quantum
    always_ff @(posedge clk) begin
      if (rst_n) begin
        a_quantum :
        assert (!u_dut.quantum_valid_q || (u_dut.quantum_q[c] == 20'(weight_q[c] * QUANTUM)));
        a_quantum_valid : assert (u_dut.quantum_valid_q || (u_dut.credit_q[c] == '0));
        a_credit_top : assert (credit <= ((holder || holder_q) ? 2 * quantum : quantum));
        a_credit_floor :
        assert (credit - $signed(CreditW'(u_dut.owed_q[c])) >= -$signed(CreditW'(2 * TILE_MAX + 2)));
        a_reserve : assert (u_dut.reserve_q[c] <= 2 * TILE_MAX);
        a_sent : assert (u_dut.sent_cycles_q[c] <= TILE_MAX);
        a_hold : assert (u_dut.g_hold[c].hold_q <= 4);
        a_owed : assert (u_dut.owed_q[c] <= 2);
        a_idle_ctx :
        assert (enable_bits[c] || ((u_dut.credit_q[c] == '0) && (u_dut.reserve_q[c] == '0) &&
                (u_dut.owed_q[c] == '0)));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      a_level_inputs :
      assert (((u_dut.backlog_q & ~enable_bits) == '0) && ((u_dut.work_q & ~enable_bits) == '0) &&
              (u_dut.in_high_q == '0) && (u_dut.clear_q == '0));
      a_high_idle : assert (!u_dut.u_high_level.turn_valid_q);
      a_grant_outstanding : assert (!u_dut.grant_valid_q || u_dut.outstanding_q);
      a_outstanding :
      assert (!u_dut.outstanding_q || u_dut.grant_valid_q ||
              (cmd_valid_q && (cmd_ctx_q == u_dut.grant_ctx_q)) ||
              (pending_q && (pending_ctx_q == u_dut.grant_ctx_q)));
      a_no_stray_tile : assert (u_dut.outstanding_q || !cmd_valid_q);
      a_one_tile : assert (!(cmd_valid_q && pending_q));
      a_model_ages :
      assert ((cmd_age_q < AgeW'(DELIVER_MAX)) && (commit_age_q < AgeW'(COMMIT_MAX)) &&
              (free_age_q <= AgeW'(FREE_MAX)));
      a_model_lengths :
      assert ((!stream_q || ((stream_left_q != '0) && (32'(stream_left_q) <= TILE_MAX))) &&
              (!pending_q || ((pending_len_q != '0) && (32'(pending_len_q) <= TILE_MAX))));
      a_model_ctx :
      assert ((!pending_q || enable_bits[pending_ctx_q]) && (!stream_q || enable_bits[stream_ctx_q])
              && (!cmd_valid_q || enable_bits[cmd_ctx_q]));
    end
  end

endmodule
