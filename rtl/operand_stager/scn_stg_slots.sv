// ============================================================================
// scn_stg_slots.sv
// Stager tile slots, wavefront decision and status
// ============================================================================

module scn_stg_slots
  import scn_pkg::*;
  import scn_stg_pkg::*;
#(
    parameter int unsigned Rows = ArrayRows,
    parameter int unsigned Cols = ArrayCols
) (
    input logic clk,
    input logic rst_n,

    // Tile commands
    input  logic                     cmd_stg_tile_valid,
    output logic                     cmd_stg_tile_ready,
    input  scn_tile_cmd_t            cmd_stg_tile,
    output logic                     stg_all_commit_valid,
    output logic          [CtxW-1:0] stg_all_commit_ctx,
    output logic                     stg_all_cancel_valid,
    output logic          [CtxW-1:0] stg_all_cancel_ctx,

    // Scheduler
    output logic            stg_sched_slot_free,
    output logic            stg_sched_pending_valid,
    output logic [CtxW-1:0] stg_sched_pending_ctx,
    output logic            stg_sched_owner_valid,
    output logic [CtxW-1:0] stg_sched_owner_ctx,
    input  logic            sched_stg_cancel,

    // Array edge
    output logic          stg_arr_blk_valid,
    output scn_blk_info_t stg_arr_blk,
    input  logic          arr_stg_chain_ready,

    // Save acknowledge and configuration
    input logic                      quant_stg_save_ack_valid,
    input logic         [  CtxW-1:0] quant_stg_save_ack_ctx,
    input scn_ctx_cfg_t [NumCtx-1:0] host_all_ctx_cfg,

    // Context control
    input  logic [NumCtx-1:0]             fault_all_stop,
    input  logic [NumCtx-1:0][EpochW-1:0] fault_all_epoch,
    input  logic [NumCtx-1:0]             fault_all_clear,
    output logic [NumCtx-1:0]             stg_fault_busy,

    // Slots
    output logic                              pend_ptr_q,
    output scn_tile_cmd_t      [StgSlots-1:0] slot_cmd_q,
    output scn_stg_slot_info_t [StgSlots-1:0] slot_info_q,
    output logic                              cancel_q,
    output logic                              dead_valid_q,
    output logic                              dead_tag_q,
    input  logic                              dead_busy,
    input  logic               [StgSlots-1:0] build_req,
    input  logic               [StgSlots-1:0] table_ready,

    // Wavefront position and readiness
    output scn_stg_wave_cfg_t [ StgSlots-1:0] slot_cfg,
    output logic                              str_active_q,
    output logic                              str_slot_q,
    output logic              [StgCycleW-1:0] str_cycle_q,
    input  logic                              ready_hold,
    input  logic                              ready_advance,

    // Wavefront for the next cycle
    output logic wave_valid_q,
    output logic wave_boundary_q,
    output logic wave_restore_q,
    output logic wave_flush_q,
    output logic wave_slot_q,
    output logic guard_idle,

    // Restore
    input  logic            restore_loaded,
    input  logic            restore_idle,
    input  logic            restore_busy,
    input  logic [CtxW-1:0] restore_ctx,
    input  logic            restore_chain_event,
    output logic            restore_start_q,
    output logic [CtxW-1:0] restore_start_ctx_q,
    output logic            restore_start_high_prio_q
);

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------

  localparam int unsigned Slots = StgSlots;
  localparam int unsigned CycleW = StgCycleW;
  localparam int unsigned GuardCycles = 8;
  localparam int unsigned GuardW = 4;
  localparam int unsigned SkewHold = Rows + Cols + 5;
  localparam int unsigned SkewHoldW = 7;
  localparam int unsigned SaveCountW = 3;
  localparam int unsigned SaveRowPitch16 = Cols * Fp32W / 8 / SpadWordB;

  typedef scn_stg_slot_info_t slot_info_t;

  // --------------------------------------------------------------------------
  // Accepted tile decode
  // --------------------------------------------------------------------------

  slot_info_t                 accept_info;
  logic       [          5:0] accept_spans;
  logic                       accept_fp4;
  logic       [SpadAddrW-1:0] accept_a_pitch;
  logic       [SpadAddrW-1:0] accept_b_pitch;

  assign accept_fp4     = (cmd_stg_tile.a_fmt == ELEM_E2M1);
  assign accept_spans   = 6'((11'(cmd_stg_tile.k_len) + 11'd31) >> 5);
  assign accept_a_pitch = {cmd_stg_tile.a_pitch16, 4'd0};
  assign accept_b_pitch = {cmd_stg_tile.b_pitch16, 4'd0};

  always_comb begin
    accept_info = '0;
    accept_info.last_cycle = accept_fp4 ? CycleW'({accept_spans, 3'd0} - 9'd1)
                                        : CycleW'({accept_spans, 5'd0} - 11'd1);
    accept_info.row_words = accept_fp4 ? accept_spans : 6'((11'(cmd_stg_tile.k_len) + 11'd15) >> 4);
    unique case (cmd_stg_tile.scale_mode)
      SCALE_E8M0_32: accept_info.scale_blocks = accept_spans;
      SCALE_E4M3_16: accept_info.scale_blocks = 6'((11'(cmd_stg_tile.k_len) + 11'd15) >> 4);
      default:       accept_info.scale_blocks = '0;
    endcase
    accept_info.a_pitch  = accept_a_pitch;
    accept_info.a_pitch3 = accept_a_pitch + {accept_a_pitch[SpadAddrW-2:0], 1'b0};
    accept_info.b_pitch  = accept_b_pitch;
    accept_info.b_pitch3 = accept_b_pitch + {accept_b_pitch[SpadAddrW-2:0], 1'b0};
  end

  // --------------------------------------------------------------------------
  // Tile slots
  // --------------------------------------------------------------------------

  logic                       tile_ready_q;
  logic          [ Slots-1:0] slot_valid_q;
  logic          [ Slots-1:0] slot_seen_q;
  logic          [ Slots-1:0] slot_settled_q;
  logic          [CycleW-1:0] cycle_q;
  logic          [  CtxW-1:0] dead_ctx_q;
  logic                       accept;
  logic                       cancel;
  // Each view of a slot uses only some of the command fields
  /* verilator lint_off UNUSEDSIGNAL */
  scn_tile_cmd_t              pend_cmd;
  /* verilator lint_on UNUSEDSIGNAL */

  assign accept = cmd_stg_tile_valid && tile_ready_q;

  // Each view of a slot uses only some of the command fields
  /* verilator lint_off UNUSEDSIGNAL */
  scn_tile_cmd_t str_cmd;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          pend_present;
  logic          pend_stopped;
  logic          pend_cont;
  logic          pend_need_boundary;
  logic          pend_need_restore;

  assign pend_cmd = slot_cmd_q[pend_ptr_q];
  assign str_cmd = slot_cmd_q[str_slot_q];
  assign pend_present = slot_valid_q[pend_ptr_q];
  assign pend_stopped = fault_all_stop[pend_cmd.ctx]
                        || (fault_all_epoch[pend_cmd.ctx] != pend_cmd.epoch);

  // --------------------------------------------------------------------------
  // Block held in the array
  // --------------------------------------------------------------------------

  logic                       acc_valid_q;
  logic                       acc_last_q;
  logic          [  CtxW-1:0] acc_ctx_q;
  logic          [EpochW-1:0] acc_epoch_q;
  scn_blk_info_t              acc_blk_q;
  scn_blk_info_t              out_blk;
  logic                       out_save;

  assign pend_cont = !pend_cmd.first_k && acc_valid_q && !acc_last_q
                     && (acc_ctx_q == pend_cmd.ctx) && (acc_epoch_q == pend_cmd.epoch);
  assign pend_need_boundary = !pend_cont;
  assign pend_need_restore = !pend_cmd.first_k && !pend_cont;

  assign out_save = acc_valid_q && !acc_last_q;

  always_comb begin
    out_blk       = acc_blk_q;
    out_blk.ctx   = acc_ctx_q;
    out_blk.epoch = acc_epoch_q;
    // A save is raw accumulator bits. Describe it as FP32 so the write-back
    // never packs it in the job's output format (an ATTN S block is E4M3).
    if (!acc_last_q) begin
      out_blk.save        = 1'b1;
      out_blk.last_block  = 1'b0;
      out_blk.out_fmt     = OUT_FP32;
      out_blk.out_addr    = host_all_ctx_cfg[acc_ctx_q].save_base;
      out_blk.out_pitch16 = Pitch16W'(SaveRowPitch16);
      out_blk.m_valid     = 6'(Rows);
      out_blk.n_valid     = 6'(Cols);
    end
  end

  // --------------------------------------------------------------------------
  // Wavefront decision
  // --------------------------------------------------------------------------

  // The wave sequencer answers a cycle ahead for the position held now and
  // for the one after it, so the emit of the cycle before picks the answer.
  // That answer comes from slot fields of two cycles before, so a tile
  // starts three cycles after it is accepted at the earliest.
  logic          [GuardW-1:0] guard_q;
  logic                       chain_ok;
  logic                       data_ready;
  logic                       pend_table_ok;
  logic                       start_ok;
  logic                       stream_ok;
  logic                       str_last;
  logic                       emit;
  logic                       emit_boundary;
  logic                       emit_restore;
  logic                       flush;
  logic                       cur_slot;
  // Each view of a slot uses only some of the command fields
  /* verilator lint_off UNUSEDSIGNAL */
  scn_tile_cmd_t              cur_cmd;
  /* verilator lint_on UNUSEDSIGNAL */

  assign pend_table_ok = (pend_cmd.scale_mode != SCALE_E4M3_16)
                         || (table_ready[pend_ptr_q] && !build_req[pend_ptr_q]);
  assign data_ready = wave_valid_q ? ready_advance : ready_hold;
  assign guard_idle = (guard_q == '0);
  assign chain_ok = arr_stg_chain_ready && guard_idle;
  assign cur_slot = str_active_q ? str_slot_q : pend_ptr_q;
  assign cur_cmd = slot_cmd_q[cur_slot];

  assign start_ok = !str_active_q && pend_present && slot_settled_q[pend_ptr_q] && !pend_stopped
                    && pend_table_ok && data_ready && (!pend_need_boundary || chain_ok)
                    && (!pend_need_restore || restore_loaded);
  assign stream_ok = str_active_q && data_ready;
  assign emit = start_ok || stream_ok;
  assign emit_boundary = start_ok && pend_need_boundary;
  assign emit_restore = start_ok && pend_need_restore;
  assign str_last = (cycle_q == slot_info_q[str_slot_q].last_cycle);

  // The commit wins over a cancel in the same cycle
  assign cancel = pend_present && (sched_stg_cancel || pend_stopped) && !start_ok;

  // A finished block, or a partial block of a stopped context, must not wait
  // for a tile that may never come.
  assign flush = acc_valid_q && (acc_last_q || fault_all_stop[acc_ctx_q])
                 && !str_active_q && !pend_present && chain_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wave_valid_q    <= 1'b0;
      wave_boundary_q <= 1'b0;
      wave_restore_q  <= 1'b0;
      wave_flush_q    <= 1'b0;
      wave_slot_q     <= 1'b0;
    end else begin
      wave_valid_q    <= emit;
      wave_boundary_q <= emit_boundary;
      wave_restore_q  <= emit_restore;
      wave_flush_q    <= flush;
      wave_slot_q     <= cur_slot;
    end
  end

  for (genvar x = 0; x < Slots; x++) begin : g_slot_cfg
    always_comb begin
      slot_cfg[x]              = '0;
      slot_cfg[x].a_fmt        = slot_cmd_q[x].a_fmt;
      slot_cfg[x].b_fmt        = slot_cmd_q[x].b_fmt;
      slot_cfg[x].scale_mode   = slot_cmd_q[x].scale_mode;
      slot_cfg[x].b_kn         = slot_cmd_q[x].b_kn;
      slot_cfg[x].k_len        = slot_cmd_q[x].k_len;
      slot_cfg[x].m_valid      = slot_cmd_q[x].blk.m_valid;
      slot_cfg[x].n_valid      = slot_cmd_q[x].blk.n_valid;
      slot_cfg[x].last_cycle   = slot_info_q[x].last_cycle;
      slot_cfg[x].row_words    = slot_info_q[x].row_words;
      slot_cfg[x].scale_blocks = slot_info_q[x].scale_blocks;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      guard_q <= '0;
    end else if (emit_boundary || flush || restore_chain_event) begin
      guard_q <= GuardW'(GuardCycles);
    end else if (guard_q != '0) begin
      guard_q <= guard_q - GuardW'(1);
    end
  end

  // --------------------------------------------------------------------------
  // Slot state
  // --------------------------------------------------------------------------

  logic [Slots-1:0] slot_valid_d;
  logic             pend_ptr_d;
  logic             dead_valid_d;

  always_comb begin
    slot_valid_d = slot_valid_q;
    pend_ptr_d   = pend_ptr_q;
    if (accept) begin
      slot_valid_d[pend_ptr_q] = 1'b1;
    end
    if (cancel) begin
      slot_valid_d[pend_ptr_q] = 1'b0;
    end
    if (start_ok) begin
      pend_ptr_d = !pend_ptr_q;
    end
    if (stream_ok && str_last) begin
      slot_valid_d[str_slot_q] = 1'b0;
    end
  end

  // A purge lasts two cycles at least, because the wave sequencer reports
  // its held words from a register
  assign dead_valid_d = cancel || cancel_q || (dead_valid_q && dead_busy);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q   <= '0;
      slot_seen_q    <= '0;
      slot_settled_q <= '0;
      pend_ptr_q     <= 1'b0;
      tile_ready_q   <= 1'b0;
    end else begin
      slot_valid_q   <= slot_valid_d;
      slot_seen_q    <= slot_valid_q & slot_valid_d;
      slot_settled_q <= slot_seen_q & slot_valid_d;
      pend_ptr_q     <= pend_ptr_d;
      tile_ready_q   <= !slot_valid_d[pend_ptr_d] && !dead_valid_d;
    end
  end

  for (genvar x = 0; x < Slots; x++) begin : g_slot
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_cmd_q[x]  <= '0;
        slot_info_q[x] <= '0;
      end else if (accept && (pend_ptr_q == 1'(x))) begin
        slot_cmd_q[x]  <= cmd_stg_tile;
        slot_info_q[x] <= accept_info;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cancel_q     <= 1'b0;
      dead_valid_q <= 1'b0;
      dead_tag_q   <= 1'b0;
      dead_ctx_q   <= '0;
    end else begin
      cancel_q     <= cancel;
      dead_valid_q <= dead_valid_d;
      if (cancel) begin
        dead_tag_q <= pend_ptr_q;
        dead_ctx_q <= pend_cmd.ctx;
      end
    end
  end

  assign str_cycle_q = cycle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      str_active_q <= 1'b0;
      str_slot_q   <= 1'b0;
      cycle_q      <= '0;
    end else if (start_ok) begin
      str_active_q <= (slot_info_q[pend_ptr_q].last_cycle != '0);
      str_slot_q   <= pend_ptr_q;
      cycle_q      <= CycleW'(1);
    end else if (stream_ok) begin
      str_active_q <= !str_last;
      cycle_q      <= cycle_q + CycleW'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_valid_q <= 1'b0;
      acc_last_q  <= 1'b0;
      acc_ctx_q   <= '0;
      acc_epoch_q <= '0;
      acc_blk_q   <= '0;
    end else if (start_ok) begin
      acc_valid_q <= 1'b1;
      acc_last_q  <= pend_cmd.last_k;
      acc_ctx_q   <= pend_cmd.ctx;
      acc_epoch_q <= pend_cmd.epoch;
      acc_blk_q   <= pend_cmd.blk;
    end else if (flush) begin
      acc_valid_q <= 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Saves awaiting acknowledge
  // --------------------------------------------------------------------------

  logic [NumCtx-1:0][SaveCountW-1:0] save_count_q;
  logic                              save_sent;

  assign save_sent = (emit_boundary || flush) && out_save;

  for (genvar c = 0; c < NumCtx; c++) begin : g_save
    logic sent_here;
    logic ack_here;

    assign sent_here = save_sent && (acc_ctx_q == CtxW'(c));
    assign ack_here  = quant_stg_save_ack_valid && (quant_stg_save_ack_ctx == CtxW'(c))
                       && (save_count_q[c] != '0);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        save_count_q[c] <= '0;
      end else if (fault_all_clear[c]) begin
        save_count_q[c] <= '0;
      end else if (sent_here ^ ack_here) begin
        save_count_q[c] <= sent_here ? save_count_q[c] + SaveCountW'(1)
                                     : save_count_q[c] - SaveCountW'(1);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Outgoing block description
  // --------------------------------------------------------------------------

  logic          blk_valid_q;
  scn_blk_info_t blk_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blk_valid_q <= 1'b0;
    end else begin
      blk_valid_q <= (emit_boundary || flush) && acc_valid_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blk_q <= '0;
    end else if (emit_boundary || flush) begin
      blk_q <= out_blk;
    end
  end

  // The boundary lane is formed a cycle after the decision, and the block
  // description goes out with it
  logic          blk_out_valid_q;
  scn_blk_info_t blk_out_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blk_out_valid_q <= 1'b0;
    end else begin
      blk_out_valid_q <= blk_valid_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blk_out_q <= '0;
    end else if (blk_valid_q) begin
      blk_out_q <= blk_q;
    end
  end

  assign stg_arr_blk_valid = blk_out_valid_q;
  assign stg_arr_blk = blk_out_q;

  // --------------------------------------------------------------------------
  // Restore start
  // --------------------------------------------------------------------------

  // A restore waits until every save of its context is acknowledged
  logic restore_start;

  assign restore_start = restore_idle && !restore_start_q && pend_present && !pend_stopped
                         && pend_need_restore && !cancel && (save_count_q[pend_cmd.ctx] == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restore_start_q           <= 1'b0;
      restore_start_ctx_q       <= '0;
      restore_start_high_prio_q <= 1'b0;
    end else begin
      restore_start_q           <= restore_start;
      restore_start_ctx_q       <= pend_cmd.ctx;
      restore_start_high_prio_q <= pend_cmd.high_prio;
    end
  end

  // --------------------------------------------------------------------------
  // Commit, cancel and scheduler status
  // --------------------------------------------------------------------------

  logic            commit_valid_q;
  logic [CtxW-1:0] commit_ctx_q;
  logic            cancel_valid_q;
  logic [CtxW-1:0] cancel_ctx_q;
  logic            pending_valid_q;
  logic [CtxW-1:0] pending_ctx_q;
  logic            owner_valid_q;
  logic [CtxW-1:0] owner_ctx_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_valid_q  <= 1'b0;
      commit_ctx_q    <= '0;
      cancel_valid_q  <= 1'b0;
      cancel_ctx_q    <= '0;
      pending_valid_q <= 1'b0;
      pending_ctx_q   <= '0;
      owner_valid_q   <= 1'b0;
      owner_ctx_q     <= '0;
    end else begin
      commit_valid_q  <= start_ok;
      commit_ctx_q    <= pend_cmd.ctx;
      cancel_valid_q  <= cancel;
      cancel_ctx_q    <= pend_cmd.ctx;
      pending_valid_q <= slot_valid_d[pend_ptr_d];
      pending_ctx_q   <= accept ? cmd_stg_tile.ctx : slot_cmd_q[pend_ptr_d].ctx;
      owner_valid_q   <= str_active_q || pend_present;
      owner_ctx_q     <= str_active_q ? str_cmd.ctx : pend_cmd.ctx;
    end
  end

  assign cmd_stg_tile_ready      = tile_ready_q;
  assign stg_all_commit_valid    = commit_valid_q;
  assign stg_all_commit_ctx      = commit_ctx_q;
  assign stg_all_cancel_valid    = cancel_valid_q;
  assign stg_all_cancel_ctx      = cancel_ctx_q;
  assign stg_sched_slot_free     = tile_ready_q;
  assign stg_sched_pending_valid = pending_valid_q;
  assign stg_sched_pending_ctx   = pending_ctx_q;
  assign stg_sched_owner_valid   = owner_valid_q;
  assign stg_sched_owner_ctx     = owner_ctx_q;

  // --------------------------------------------------------------------------
  // Context busy
  // --------------------------------------------------------------------------

  logic [NumCtx-1:0][SkewHoldW-1:0] skew_hold_q;
  logic [NumCtx-1:0]                busy_q;
  logic [  CtxW-1:0]                wave_ctx;

  assign wave_ctx = flush ? acc_ctx_q : cur_cmd.ctx;

  for (genvar c = 0; c < NumCtx; c++) begin : g_busy
    logic held;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        skew_hold_q[c] <= '0;
      end else if ((emit || flush) && (wave_ctx == CtxW'(c))) begin
        skew_hold_q[c] <= SkewHoldW'(SkewHold);
      end else if (skew_hold_q[c] != '0) begin
        skew_hold_q[c] <= skew_hold_q[c] - SkewHoldW'(1);
      end
    end

    always_comb begin
      held = 1'b0;
      for (int x = 0; x < Slots; x++) begin
        held |= slot_valid_q[x] && (slot_cmd_q[x].ctx == CtxW'(c));
      end
      held |= acc_valid_q && (acc_ctx_q == CtxW'(c));
      held |= restore_busy && (restore_ctx == CtxW'(c));
      held |= dead_valid_q && (dead_ctx_q == CtxW'(c));
      held |= (skew_hold_q[c] != '0);
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        busy_q[c] <= 1'b0;
      end else begin
        busy_q[c] <= held;
      end
    end
  end

  assign stg_fault_busy = busy_q;


endmodule
