// ============================================================================
// scn_operand_stager.sv
// Tile operand streams, boundaries and accumulator restore
// ============================================================================

module scn_operand_stager
  import scn_pkg::*;
  import scn_stg_pkg::*;
#(
    parameter int unsigned Rows    = ArrayRows,
    parameter int unsigned Cols    = ArrayCols,
    parameter int unsigned KnDepth = 8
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

    // Scratchpad read lanes
    output logic          [StgRdLanes-1:0]                   stg_spad_req_valid,
    output scn_spad_req_t [StgRdLanes-1:0]                   stg_spad_req,
    input  logic          [StgRdLanes-1:0]                   spad_stg_req_ready,
    input  logic          [StgRdLanes-1:0]                   spad_stg_rdata_valid,
    input  logic          [StgRdLanes-1:0][SpadWordBits-1:0] spad_stg_rdata,

    // Array edge
    output scn_a_lane_t   [      Rows-1:0] stg_arr_a,
    output scn_b_lane_t   [      Cols-1:0] stg_arr_b,
    output logic                           stg_arr_blk_valid,
    output scn_blk_info_t                  stg_arr_blk,
    input  logic                           arr_stg_chain_ready,
    output logic                           stg_arr_restore_valid,
    output logic          [Cols*Fp32W-1:0] stg_arr_restore_row,
    input  logic                           arr_stg_restore_ready,

    // Save acknowledge and configuration
    input logic                      quant_stg_save_ack_valid,
    input logic         [  CtxW-1:0] quant_stg_save_ack_ctx,
    input scn_ctx_cfg_t [NumCtx-1:0] host_all_ctx_cfg,

    // Context control
    input  logic [NumCtx-1:0]             fault_all_stop,
    input  logic [NumCtx-1:0][EpochW-1:0] fault_all_epoch,
    input  logic [NumCtx-1:0]             fault_all_clear,
    output logic [NumCtx-1:0]             stg_fault_busy
);

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------

  localparam int unsigned Slots = StgSlots;
  localparam int unsigned OperandLanes = StgRdLanes - 2;
  localparam int unsigned RestoreLane = OperandLanes;
  localparam int unsigned SigW = 52;
  localparam int unsigned ExpW = 11;

  typedef scn_stg_slot_info_t slot_info_t;

  // --------------------------------------------------------------------------
  // Tile slots
  // --------------------------------------------------------------------------

  // Every signal between the slots, the wave sequencer and the walkers leaves
  // its module from a register. The glue here only selects and combines.
  logic                              accept;
  logic                              cancel_q;
  logic                              pend_ptr_q;
  scn_tile_cmd_t     [    Slots-1:0] slot_cmd_q;
  slot_info_t        [    Slots-1:0] slot_info_q;
  logic                              dead_valid_q;
  logic                              dead_tag_q;
  logic                              dead_busy;
  scn_stg_wave_cfg_t [    Slots-1:0] slot_cfg;
  logic                              str_active_q;
  logic                              str_slot_q;
  logic              [StgCycleW-1:0] str_cycle_q;
  logic                              ready_hold;
  logic                              ready_advance;
  logic                              wave_valid_q;
  logic                              wave_boundary_q;
  logic                              wave_restore_q;
  logic                              wave_flush_q;
  logic                              wave_slot_q;
  logic                              guard_idle;
  logic                              restore_loaded;
  logic                              restore_idle;
  logic                              restore_busy;
  logic              [     CtxW-1:0] restore_ctx;
  logic                              restore_chain_event;
  logic                              restore_start_q;
  logic              [     CtxW-1:0] restore_start_ctx_q;
  logic                              restore_start_high_prio_q;
  logic              [    Slots-1:0] build_req_q;
  logic              [    Slots-1:0] table_ready;

  scn_stg_slots #(
      .Rows(Rows),
      .Cols(Cols)
  ) u_slots (
      .clk(clk),
      .rst_n(rst_n),
      .cmd_stg_tile_valid(cmd_stg_tile_valid),
      .cmd_stg_tile_ready(cmd_stg_tile_ready),
      .cmd_stg_tile(cmd_stg_tile),
      .stg_all_commit_valid(stg_all_commit_valid),
      .stg_all_commit_ctx(stg_all_commit_ctx),
      .stg_all_cancel_valid(stg_all_cancel_valid),
      .stg_all_cancel_ctx(stg_all_cancel_ctx),
      .stg_sched_slot_free(stg_sched_slot_free),
      .stg_sched_pending_valid(stg_sched_pending_valid),
      .stg_sched_pending_ctx(stg_sched_pending_ctx),
      .stg_sched_owner_valid(stg_sched_owner_valid),
      .stg_sched_owner_ctx(stg_sched_owner_ctx),
      .sched_stg_cancel(sched_stg_cancel),
      .stg_arr_blk_valid(stg_arr_blk_valid),
      .stg_arr_blk(stg_arr_blk),
      .arr_stg_chain_ready(arr_stg_chain_ready),
      .quant_stg_save_ack_valid(quant_stg_save_ack_valid),
      .quant_stg_save_ack_ctx(quant_stg_save_ack_ctx),
      .host_all_ctx_cfg(host_all_ctx_cfg),
      .fault_all_stop(fault_all_stop),
      .fault_all_epoch(fault_all_epoch),
      .fault_all_clear(fault_all_clear),
      .stg_fault_busy(stg_fault_busy),
      .pend_ptr_q(pend_ptr_q),
      .slot_cmd_q(slot_cmd_q),
      .slot_info_q(slot_info_q),
      .cancel_q(cancel_q),
      .dead_valid_q(dead_valid_q),
      .dead_tag_q(dead_tag_q),
      .dead_busy(dead_busy),
      .build_req(build_req_q),
      .table_ready(table_ready),
      .slot_cfg(slot_cfg),
      .str_active_q(str_active_q),
      .str_slot_q(str_slot_q),
      .str_cycle_q(str_cycle_q),
      .ready_hold(ready_hold),
      .ready_advance(ready_advance),
      .wave_valid_q(wave_valid_q),
      .wave_boundary_q(wave_boundary_q),
      .wave_restore_q(wave_restore_q),
      .wave_flush_q(wave_flush_q),
      .wave_slot_q(wave_slot_q),
      .guard_idle(guard_idle),
      .restore_loaded(restore_loaded),
      .restore_idle(restore_idle),
      .restore_busy(restore_busy),
      .restore_ctx(restore_ctx),
      .restore_chain_event(restore_chain_event),
      .restore_start_q(restore_start_q),
      .restore_start_ctx_q(restore_start_ctx_q),
      .restore_start_high_prio_q(restore_start_high_prio_q)
  );

  // The slots form their own copy of the accept
  assign accept = cmd_stg_tile_valid && cmd_stg_tile_ready;

  // --------------------------------------------------------------------------
  // Combined scale tables
  // --------------------------------------------------------------------------

  logic                      build_idle;
  logic                      build_start;
  logic                      build_slot;
  logic [    15:0][SigW-1:0] table_multiple;
  logic [ExpW-1:0]           table_exp;
  logic                      table_sign;
  logic                      table_nan;
  logic                      table_inf;

  assign build_slot  = build_req_q[1] && !build_req_q[0];
  assign build_start = (build_req_q != '0) && build_idle;

  for (genvar x = 0; x < Slots; x++) begin : g_build
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        build_req_q[x] <= 1'b0;
      end else if (accept && (pend_ptr_q == 1'(x))) begin
        build_req_q[x] <= (cmd_stg_tile.scale_mode == SCALE_E4M3_16);
      end else if ((build_start && (build_slot == 1'(x)))
                   || (dead_valid_q && (dead_tag_q == 1'(x)))) begin
        build_req_q[x] <= 1'b0;
      end
    end
  end

  scn_stg_scale_table #(
      .SigW(SigW),
      .ExpW(ExpW)
  ) u_scale_table (
      .clk          (clk),
      .rst_n        (rst_n),
      .start_valid  (build_start),
      .start_slot   (build_slot),
      .tensor_a     (slot_cmd_q[build_slot].tensor_scale_a),
      .tensor_b     (slot_cmd_q[build_slot].tensor_scale_b),
      .build_idle   (build_idle),
      .table_ready  (table_ready),
      .read_slot    (wave_slot_q),
      .read_multiple(table_multiple),
      .read_exp     (table_exp),
      .read_sign    (table_sign),
      .read_nan     (table_nan),
      .read_inf     (table_inf)
  );

  // --------------------------------------------------------------------------
  // Operand walkers
  // --------------------------------------------------------------------------

  logic [OperandLanes-1:0]                   req_valid;
  logic [OperandLanes-1:0]                   req_pad;
  logic [OperandLanes-1:0]                   req_tag;
  logic [OperandLanes-1:0][   StgCountW-1:0] req_inner;
  logic                                      gather_return_read;
  logic                                      gather_write;
  logic                                      gather_write_tag;
  logic [             1:0][SpadWordBits-1:0] gather_write_word;
  logic                                      gather_inflight;
  logic [        Rows-1:0]                   a_room;
  logic [        Cols-1:0]                   b_room;
  logic [             3:0]                   kn_room;
  logic [             1:0]                   sa_room;
  logic [             1:0]                   sb_room;
  logic [        Rows-1:0]                   a_room_two;
  logic [        Cols-1:0]                   b_room_two;
  logic [             3:0]                   kn_room_two;
  logic [             1:0]                   sa_room_two;
  logic [             1:0]                   sb_room_two;
  logic [        Rows-1:0]                   a_reserve;
  logic [        Cols-1:0]                   b_reserve;
  logic [             3:0]                   kn_reserve;
  logic [             1:0]                   sa_reserve;
  logic [             1:0]                   sb_reserve;

  scn_stg_walkers #(
      .Rows(Rows),
      .Cols(Cols)
  ) u_walkers (
      .clk(clk),
      .rst_n(rst_n),
      .accept(accept),
      .cmd_stg_tile(cmd_stg_tile),
      .pend_ptr_q(pend_ptr_q),
      .dead_valid(dead_valid_q),
      .dead_tag(dead_tag_q),
      .slot_cmd_q(slot_cmd_q),
      .slot_info_q(slot_info_q),
      .stg_spad_req_valid(stg_spad_req_valid[OperandLanes-1:0]),
      .stg_spad_req(stg_spad_req[OperandLanes-1:0]),
      .spad_stg_req_ready(spad_stg_req_ready[OperandLanes-1:0]),
      .spad_stg_rdata(spad_stg_rdata[OperandLanes-1:0]),
      .req_valid(req_valid),
      .req_pad(req_pad),
      .req_tag(req_tag),
      .req_inner(req_inner),
      .gather_return_read(gather_return_read),
      .gather_write(gather_write),
      .gather_write_tag(gather_write_tag),
      .gather_write_word(gather_write_word),
      .gather_inflight(gather_inflight),
      .a_room(a_room),
      .b_room(b_room),
      .kn_room(kn_room),
      .sa_room(sa_room),
      .sb_room(sb_room),
      .a_room_two(a_room_two),
      .b_room_two(b_room_two),
      .kn_room_two(kn_room_two),
      .sa_room_two(sa_room_two),
      .sb_room_two(sb_room_two),
      .a_reserve(a_reserve),
      .b_reserve(b_reserve),
      .kn_reserve(kn_reserve),
      .sa_reserve(sa_reserve),
      .sb_reserve(sb_reserve)
  );

  // --------------------------------------------------------------------------
  // Read return routing
  // --------------------------------------------------------------------------

  logic [OperandLanes-1:0]                   meta_out_valid;
  logic [        Rows-1:0]                   a_write;
  logic [        Rows-1:0]                   a_write_tag;
  logic [        Rows-1:0][SpadWordBits-1:0] a_write_word;
  logic [        Cols-1:0]                   b_write;
  logic [        Cols-1:0]                   b_write_tag;
  logic [        Cols-1:0][SpadWordBits-1:0] b_write_word;
  logic [             3:0]                   kn_write;
  logic [             3:0]                   kn_write_tag;
  logic [             3:0][SpadWordBits-1:0] kn_write_word;
  logic [             1:0]                   sa_write;
  logic [             1:0]                   sa_write_tag;
  logic [             1:0][SpadWordBits-1:0] sa_write_word;
  logic [             1:0]                   sb_write;
  logic [             1:0]                   sb_write_tag;
  logic [             1:0][SpadWordBits-1:0] sb_write_word;

  scn_stg_return #(
      .Rows(Rows),
      .Cols(Cols)
  ) u_return (
      .clk(clk),
      .rst_n(rst_n),
      .req_valid(req_valid),
      .req_pad(req_pad),
      .req_tag(req_tag),
      .req_inner(req_inner),
      .slot_cmd_q(slot_cmd_q),
      .spad_stg_req_ready(spad_stg_req_ready[OperandLanes-1:0]),
      .spad_stg_rdata_valid(spad_stg_rdata_valid[OperandLanes-1:0]),
      .spad_stg_rdata(spad_stg_rdata[OperandLanes-1:0]),
      .gather_return_read(gather_return_read),
      .gather_write(gather_write),
      .gather_write_tag(gather_write_tag),
      .gather_write_word(gather_write_word),
      .meta_out_valid(meta_out_valid),
      .a_write(a_write),
      .a_write_tag(a_write_tag),
      .a_write_word(a_write_word),
      .b_write(b_write),
      .b_write_tag(b_write_tag),
      .b_write_word(b_write_word),
      .kn_write(kn_write),
      .kn_write_tag(kn_write_tag),
      .kn_write_word(kn_write_word),
      .sa_write(sa_write),
      .sa_write_tag(sa_write_tag),
      .sa_write_word(sa_write_word),
      .sb_write(sb_write),
      .sb_write_tag(sb_write_tag),
      .sb_write_word(sb_write_word)
  );

  // --------------------------------------------------------------------------
  // Wavefront assembly
  // --------------------------------------------------------------------------

  logic                   buffer_dead_held;
  scn_a_lane_t [Rows-1:0] wave_a;
  scn_b_lane_t [Cols-1:0] wave_b;

  scn_stg_wave #(
      .Rows   (Rows),
      .Cols   (Cols),
      .KnDepth(KnDepth)
  ) u_wave (
      .clk           (clk),
      .rst_n         (rst_n),
      .a_reserve     (a_reserve),
      .a_write       (a_write),
      .a_write_tag   (a_write_tag),
      .a_write_word  (a_write_word),
      .a_room        (a_room),
      .a_room_two    (a_room_two),
      .b_reserve     (b_reserve),
      .b_write       (b_write),
      .b_write_tag   (b_write_tag),
      .b_write_word  (b_write_word),
      .b_room        (b_room),
      .b_room_two    (b_room_two),
      .kn_reserve    (kn_reserve),
      .kn_write      (kn_write),
      .kn_write_tag  (kn_write_tag),
      .kn_write_word (kn_write_word),
      .kn_room       (kn_room),
      .kn_room_two   (kn_room_two),
      .sa_reserve    (sa_reserve),
      .sa_write      (sa_write),
      .sa_write_tag  (sa_write_tag),
      .sa_write_word (sa_write_word),
      .sa_room       (sa_room),
      .sa_room_two   (sa_room_two),
      .sb_reserve    (sb_reserve),
      .sb_write      (sb_write),
      .sb_write_tag  (sb_write_tag),
      .sb_write_word (sb_write_word),
      .sb_room       (sb_room),
      .sb_room_two   (sb_room_two),
      .dead_valid    (dead_valid_q),
      .dead_tag      (dead_tag_q),
      .dead_held     (buffer_dead_held),
      .slot_cfg      (slot_cfg),
      .str_active    (str_active_q),
      .str_slot      (str_slot_q),
      .str_cycle     (str_cycle_q),
      .pend_ptr      (pend_ptr_q),
      .ready_hold    (ready_hold),
      .ready_advance (ready_advance),
      .table_multiple(table_multiple),
      .table_exp     (table_exp),
      .table_sign    (table_sign),
      .table_nan     (table_nan),
      .table_inf     (table_inf),
      .wave_valid    (wave_valid_q),
      .wave_boundary (wave_boundary_q),
      .wave_restore  (wave_restore_q),
      .wave_flush    (wave_flush_q),
      .wave_a        (wave_a),
      .wave_b        (wave_b)
  );

  // Purge of a cancelled tile ends once none of its words can still arrive
  assign dead_busy = buffer_dead_held || (req_valid != '0) || (meta_out_valid != '0) || !build_idle
                     || gather_inflight;

  // --------------------------------------------------------------------------
  // Input skew
  // --------------------------------------------------------------------------

  scn_stg_skew #(
      .LANES(Rows),
      .WIDTH($bits(scn_a_lane_t))
  ) u_skew_a (
      .clk     (clk),
      .rst_n   (rst_n),
      .lane_in (wave_a),
      .lane_out(stg_arr_a)
  );

  scn_stg_skew #(
      .LANES(Cols),
      .WIDTH($bits(scn_b_lane_t))
  ) u_skew_b (
      .clk     (clk),
      .rst_n   (rst_n),
      .lane_in (wave_b),
      .lane_out(stg_arr_b)
  );

  // --------------------------------------------------------------------------
  // Restore
  // --------------------------------------------------------------------------

  logic restore_abort;
  logic restore_chain_ok;

  assign restore_abort    = cancel_q;
  assign restore_chain_ok = arr_stg_chain_ready && guard_idle;

  scn_stg_restore #(
      .Rows(Rows),
      .Cols(Cols)
  ) u_restore (
      .clk                (clk),
      .rst_n              (rst_n),
      .start_valid        (restore_start_q),
      .start_ctx          (restore_start_ctx_q),
      .start_high_prio    (restore_start_high_prio_q),
      .start_base         (host_all_ctx_cfg[restore_start_ctx_q].save_base),
      .abort              (restore_abort),
      .consume            (wave_restore_q),
      .chain_ok           (restore_chain_ok),
      .restore_idle       (restore_idle),
      .restore_busy       (restore_busy),
      .restore_ctx        (restore_ctx),
      .restore_loaded     (restore_loaded),
      .restore_chain_event(restore_chain_event),
      .spad_req_valid     (stg_spad_req_valid[RestoreLane+:2]),
      .spad_req           (stg_spad_req[RestoreLane+:2]),
      .spad_req_ready     (spad_stg_req_ready[RestoreLane+:2]),
      .spad_rdata_valid   (spad_stg_rdata_valid[RestoreLane+:2]),
      .spad_rdata         (spad_stg_rdata[RestoreLane+:2]),
      .restore_valid      (stg_arr_restore_valid),
      .restore_row        (stg_arr_restore_row),
      .restore_ready      (arr_stg_restore_ready)
  );

endmodule
