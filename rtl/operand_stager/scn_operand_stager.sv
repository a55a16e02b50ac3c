// ============================================================================
// scn_operand_stager.sv
// Tile operand streams, boundaries and accumulator restore
// ============================================================================

module scn_operand_stager
  import scn_pkg::*;
  import scn_stg_pkg::*;
#(
    parameter  int unsigned Rows    = ArrayRows,
    parameter  int unsigned Cols    = ArrayCols,
    localparam int unsigned RowIdxW = $clog2(Rows),
    localparam int unsigned GroupW  = (Rows > 8) ? $clog2(Rows / 8) : 1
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

  localparam int unsigned Slots = 2;
  localparam int unsigned OperandLanes = StgRdLanes - 2;
  localparam int unsigned ALanes = 4;
  localparam int unsigned BLanes = 4;
  localparam int unsigned ScaleALane = ALanes + BLanes;
  localparam int unsigned ScaleBLane = ScaleALane + 1;
  localparam int unsigned RestoreLane = OperandLanes;
  localparam int unsigned CountW = 10;
  localparam int unsigned CycleW = TileKW;
  localparam int unsigned MetaDepth = 8;
  localparam int unsigned GuardCycles = 8;
  localparam int unsigned GuardW = 4;
  localparam int unsigned SkewHold = Rows + Cols + 4;
  localparam int unsigned SkewHoldW = 7;
  localparam int unsigned SaveCountW = 3;
  localparam int unsigned SigW = 52;
  localparam int unsigned ExpW = 11;
  localparam int unsigned SaveRowPitch16 = Cols * Fp32W / 8 / SpadWordB;

  typedef struct packed {
    logic [CycleW-1:0]    last_cycle;
    logic [5:0]           row_words;
    logic [5:0]           scale_blocks;
    logic [SpadAddrW-1:0] a_pitch;
    logic [SpadAddrW-1:0] a_pitch3;
    logic [SpadAddrW-1:0] b_pitch;
    logic [SpadAddrW-1:0] b_pitch3;
  } slot_info_t;

  typedef struct packed {
    logic       kn;
    logic       tag;
    logic [4:0] dest;
  } lane_meta_t;

  typedef struct packed {
    logic [SpadAddrW-1:0] base;
    logic [CountW-1:0]    inner_count;
    logic [SpadAddrW-1:0] inner_stride;
    logic [CountW-1:0]    outer_count;
    logic [SpadAddrW-1:0] outer_stride;
  } walk_cfg_t;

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
  logic                       accept;
  logic          [ Slots-1:0] slot_valid_q;
  scn_tile_cmd_t [ Slots-1:0] slot_cmd_q;
  slot_info_t    [ Slots-1:0] slot_info_q;
  logic                       pend_ptr_q;
  logic                       str_active_q;
  logic                       str_slot_q;
  logic          [CycleW-1:0] cycle_q;
  logic                       dead_valid_q;
  logic                       dead_tag_q;
  logic          [  CtxW-1:0] dead_ctx_q;
  logic                       dead_busy;

  assign accept = cmd_stg_tile_valid && tile_ready_q;

  // Each view of a slot uses only some of the command fields
  /* verilator lint_off UNUSEDSIGNAL */
  scn_tile_cmd_t pend_cmd;
  scn_tile_cmd_t str_cmd;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          pend_present;
  logic          pend_stopped;
  logic          pend_cont;
  logic          pend_need_boundary;
  logic          pend_need_restore;
  logic          pend_table_ok;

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

  logic          [GuardW-1:0] guard_q;
  logic                       chain_ok;
  logic                       data_ready;
  logic                       restore_loaded;
  logic                       restore_idle;
  logic                       restore_busy;
  logic          [  CtxW-1:0] restore_ctx;
  logic                       restore_chain_event;
  logic                       start_ok;
  logic                       stream_ok;
  logic                       emit;
  logic                       emit_boundary;
  logic                       emit_restore;
  logic                       flush;
  logic                       cancel;
  logic                       str_last;
  logic                       cur_slot;
  logic          [CycleW-1:0] cur_cycle;
  /* verilator lint_off UNUSEDSIGNAL */
  scn_tile_cmd_t              cur_cmd;
  slot_info_t                 cur_info;
  /* verilator lint_on UNUSEDSIGNAL */

  assign chain_ok = arr_stg_chain_ready && (guard_q == '0);
  assign cur_slot = str_active_q ? str_slot_q : pend_ptr_q;
  assign cur_cycle = str_active_q ? cycle_q : '0;
  assign cur_cmd = slot_cmd_q[cur_slot];
  assign cur_info = slot_info_q[cur_slot];

  assign start_ok = !str_active_q && pend_present && !pend_stopped && pend_table_ok
                    && data_ready && (!pend_need_boundary || chain_ok)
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

  assign dead_valid_d = cancel || (dead_valid_q && dead_busy);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= '0;
      pend_ptr_q   <= 1'b0;
      tile_ready_q <= 1'b0;
    end else begin
      slot_valid_q <= slot_valid_d;
      pend_ptr_q   <= pend_ptr_d;
      tile_ready_q <= !slot_valid_d[pend_ptr_d] && !dead_valid_d;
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
      dead_valid_q <= 1'b0;
      dead_tag_q   <= 1'b0;
      dead_ctx_q   <= '0;
    end else begin
      dead_valid_q <= dead_valid_d;
      if (cancel) begin
        dead_tag_q <= pend_ptr_q;
        dead_ctx_q <= pend_cmd.ctx;
      end
    end
  end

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
  // Combined scale tables
  // --------------------------------------------------------------------------

  logic [Slots-1:0]           build_req_q;
  logic                       build_idle;
  logic                       build_start;
  logic                       build_slot;
  logic [Slots-1:0]           table_ready;
  logic [     15:0][SigW-1:0] table_multiple;
  logic [ ExpW-1:0]           table_exp;
  logic                       table_sign;
  logic                       table_nan;
  logic                       table_inf;

  assign build_slot  = build_req_q[1] && !build_req_q[0];
  assign build_start = (build_req_q != '0) && build_idle;

  for (genvar x = 0; x < Slots; x++) begin : g_build
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        build_req_q[x] <= 1'b0;
      end else if (accept && (pend_ptr_q == 1'(x))) begin
        build_req_q[x] <= (cmd_stg_tile.scale_mode == SCALE_E4M3_16);
      end else if ((build_start && (build_slot == 1'(x)))
                   || (cancel && (pend_ptr_q == 1'(x)))) begin
        build_req_q[x] <= 1'b0;
      end
    end
  end

  assign pend_table_ok = (pend_cmd.scale_mode != SCALE_E4M3_16)
                         || (table_ready[pend_ptr_q] && !build_req_q[pend_ptr_q]);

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
      .read_slot    (cur_slot),
      .read_multiple(table_multiple),
      .read_exp     (table_exp),
      .read_sign    (table_sign),
      .read_nan     (table_nan),
      .read_inf     (table_inf)
  );

  // --------------------------------------------------------------------------
  // Operand walkers
  // --------------------------------------------------------------------------

  // Lanes 0-3 read A rows j, j + 4, ... Lanes 4-7 read B columns the same
  // way, or for a K x N operand the K rows that feed FIFO j. Lanes 8 and 9
  // read the A and B scale runs.
  logic          [OperandLanes-1:0]                    walk_todo_q;
  logic                                                walk_todo_slot_q;
  logic          [OperandLanes-1:0]                    walk_busy;
  logic          [OperandLanes-1:0]                    walk_tag;
  logic          [OperandLanes-1:0][       CountW-1:0] walk_inner;
  logic          [OperandLanes-1:0]                    walk_room;
  logic          [OperandLanes-1:0]                    walk_start;
  logic          [OperandLanes-1:0]                    load_valid;
  logic          [OperandLanes-1:0][       CountW-1:0] load_inner;
  logic          [OperandLanes-1:0]                    req_valid;
  logic          [OperandLanes-1:0][SpadWordAddrW-1:0] req_word_addr;
  logic          [OperandLanes-1:0]                    req_tag;
  logic          [OperandLanes-1:0][       CountW-1:0] req_inner;
  walk_cfg_t     [OperandLanes-1:0]                    walk_cfg;
  logic                                                gather_start;
  logic                                                gather_free;
  logic                                                gather_drained;
  logic                                                gather_inflight;
  logic          [OperandLanes-1:0]                    walk_free;
  logic          [OperandLanes-1:0]                    req_pad;
  logic          [OperandLanes-1:0]                    lane_started;
  /* verilator lint_off UNUSEDSIGNAL */
  scn_tile_cmd_t                                       todo_cmd;
  slot_info_t                                          todo_info;
  /* verilator lint_on UNUSEDSIGNAL */

  assign todo_cmd  = slot_cmd_q[walk_todo_slot_q];
  assign todo_info = slot_info_q[walk_todo_slot_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_todo_q      <= '0;
      walk_todo_slot_q <= 1'b0;
    end else if (accept) begin
      walk_todo_q      <= '1;
      walk_todo_slot_q <= pend_ptr_q;
    end else if (cancel && (pend_ptr_q == walk_todo_slot_q)) begin
      walk_todo_q <= '0;
    end else begin
      walk_todo_q <= walk_todo_q & ~lane_started;
    end
  end

  function automatic logic [SpadAddrW-1:0] pitch_times(input logic [1:0] count,
                                                       input logic [SpadAddrW-1:0] pitch,
                                                       input logic [SpadAddrW-1:0] pitch3);
    unique case (count)
      2'd0:    return '0;
      2'd1:    return pitch;
      2'd2:    return {pitch[SpadAddrW-2:0], 1'b0};
      default: return pitch3;
    endcase
  endfunction

  function automatic logic [CountW-1:0] lane_share(input logic [5:0] valid_count,
                                                   input logic [1:0] lane);
    if (valid_count > 6'(lane)) begin
      return CountW'(6'(valid_count - 6'(lane) + 6'd3) >> 2);
    end
    return '0;
  endfunction

  logic [CountW:0] kn_count_even;
  logic [CountW:0] kn_count_odd;

  assign kn_count_even = (CountW + 1)'(todo_cmd.k_len) + (CountW + 1)'(1);
  assign kn_count_odd  = (CountW + 1)'(todo_cmd.k_len);

  always_comb begin
    for (int j = 0; j < ALanes; j++) begin
      walk_cfg[j].base = todo_cmd.a_addr +
          pitch_times(2'(j), todo_info.a_pitch, todo_info.a_pitch3);
      walk_cfg[j].inner_count = lane_share(todo_cmd.blk.m_valid, 2'(j));
      walk_cfg[j].inner_stride = {todo_info.a_pitch[SpadAddrW-3:0], 2'b00};
      walk_cfg[j].outer_count = CountW'(todo_info.row_words);
      walk_cfg[j].outer_stride = SpadAddrW'(SpadWordB);
    end
    for (int j = 0; j < BLanes; j++) begin
      if (!todo_cmd.b_kn) begin
        walk_cfg[ALanes+j].base = todo_cmd.b_addr +
            pitch_times(2'(j), todo_info.b_pitch, todo_info.b_pitch3);
        walk_cfg[ALanes+j].inner_count = lane_share(todo_cmd.blk.n_valid, 2'(j));
        walk_cfg[ALanes+j].inner_stride = {todo_info.b_pitch[SpadAddrW-3:0], 2'b00};
        walk_cfg[ALanes+j].outer_count = CountW'(todo_info.row_words);
        walk_cfg[ALanes+j].outer_stride = SpadAddrW'(SpadWordB);
      end else if (todo_cmd.b_fmt == ELEM_E2M1) begin
        walk_cfg[ALanes+j].base = todo_cmd.b_addr +
            pitch_times(2'(j), todo_info.b_pitch, todo_info.b_pitch3);
        walk_cfg[ALanes+j].inner_count  = (todo_cmd.k_len > TileKW'(j))
            ? CountW'((todo_cmd.k_len - TileKW'(j) + TileKW'(3)) >> 2) : '0;
        walk_cfg[ALanes+j].inner_stride = {todo_info.b_pitch[SpadAddrW-3:0], 2'b00};
        walk_cfg[ALanes+j].outer_count = CountW'(1);
        walk_cfg[ALanes+j].outer_stride = '0;
      end else begin
        // Byte elements: FIFO j takes half j % 2 of the K rows with k % 2 = j / 2
        walk_cfg[ALanes+j].base = todo_cmd.b_addr + pitch_times(
            2'(j / 2), todo_info.b_pitch, todo_info.b_pitch3) + SpadAddrW'(SpadWordB * (j % 2));
        walk_cfg[ALanes+j].inner_count  =
            ((j % 2 == 1) && (todo_cmd.blk.n_valid <= 6'd16)) ? '0
            : ((j / 2 == 0) ? CountW'(kn_count_even >> 1) : CountW'(kn_count_odd >> 1));
        walk_cfg[ALanes+j].inner_stride = {todo_info.b_pitch[SpadAddrW-2:0], 1'b0};
        walk_cfg[ALanes+j].outer_count = CountW'(1);
        walk_cfg[ALanes+j].outer_stride = '0;
      end
    end
    walk_cfg[ScaleALane].base         = todo_cmd.a_scale_addr;
    walk_cfg[ScaleALane].inner_count  = CountW'(2);
    walk_cfg[ScaleALane].inner_stride = SpadAddrW'(SpadWordB);
    walk_cfg[ScaleALane].outer_count  = CountW'(todo_info.scale_blocks);
    walk_cfg[ScaleALane].outer_stride = {todo_cmd.a_scale_pitch16, 4'd0};
    walk_cfg[ScaleBLane].base         = todo_cmd.b_scale_addr;
    walk_cfg[ScaleBLane].inner_count  = CountW'(2);
    walk_cfg[ScaleBLane].inner_stride = SpadAddrW'(SpadWordB);
    walk_cfg[ScaleBLane].outer_count  = CountW'(todo_info.scale_blocks);
    walk_cfg[ScaleBLane].outer_stride = {todo_cmd.b_scale_pitch16, 4'd0};
  end

  // Room of the buffer that the next word of each walker goes to
  logic [        Rows-1:0] a_room;
  logic [        Cols-1:0] b_room;
  logic [      BLanes-1:0] kn_room;
  logic [             1:0] sa_room;
  logic [             1:0] sb_room;
  logic [OperandLanes-1:0] walk_kn;

  for (genvar l = 0; l < OperandLanes; l++) begin : g_walk_kn
    assign walk_kn[l] = (l >= ALanes) && (l < ALanes + BLanes) && slot_cmd_q[walk_tag[l]].b_kn;
  end

  for (genvar j = 0; j < ALanes; j++) begin : g_a_room
    assign walk_room[j] = a_room[j+4*walk_inner[j][2:0]];
  end

  for (genvar j = 0; j < BLanes; j++) begin : g_b_room
    assign walk_room[ALanes+j] = walk_kn[ALanes+j] ? kn_room[j]
                                                   : b_room[j+4*walk_inner[ALanes+j][2:0]];
  end

  assign walk_room[ScaleALane] = sa_room[walk_inner[ScaleALane][0]];
  assign walk_room[ScaleBLane] = sb_room[walk_inner[ScaleBLane][0]];

  // --------------------------------------------------------------------------
  // Im2col setup
  // --------------------------------------------------------------------------

  // A CONV tile needs the window origin of each row before its A and scale
  // walks start. The table is built from the slot as soon as it is written.
  logic                                        conv_build_slot;
  logic              [ Slots-1:0]              conv_ready;
  scn_stg_conv_cfg_t [ Slots-1:0]              conv_cfg;
  logic              [ALanes-1:0]              conv_walk_slot;
  logic              [ALanes-1:0][RowIdxW-1:0] conv_walk_row;
  scn_stg_conv_row_t [ALanes-1:0]              conv_walk_entry;
  logic              [GroupW-1:0]              gather_group;
  scn_stg_conv_row_t [       7:0]              gather_entry;
  logic                                        gather_tag;
  logic                                        todo_conv_ok;
  logic                                        todo_gather;

  scn_stg_conv_rows #(
      .Rows (Rows),
      .Ports(ALanes)
  ) u_conv_rows (
      .clk         (clk),
      .rst_n       (rst_n),
      .start_valid (accept && cmd_stg_tile.conv),
      .start_slot  (pend_ptr_q),
      .start_cmd   (slot_cmd_q[conv_build_slot]),
      .build_slot  (conv_build_slot),
      .table_ready (conv_ready),
      .table_cfg   (conv_cfg),
      .walk_slot   (conv_walk_slot),
      .walk_row    (conv_walk_row),
      .walk_entry  (conv_walk_entry),
      .gather_slot (gather_tag),
      .gather_group(gather_group),
      .gather_entry(gather_entry)
  );

  assign todo_conv_ok = !todo_cmd.conv || conv_ready[walk_todo_slot_q];
  assign todo_gather  = todo_cmd.conv && (todo_cmd.scale_mode != SCALE_NONE);

  for (genvar j = 0; j < ALanes; j++) begin : g_conv_port
    assign conv_walk_slot[j] = walk_tag[j];
    assign conv_walk_row[j]  = RowIdxW'(j) + RowIdxW'(4 * walk_inner[j][2:0]);
  end

  // --------------------------------------------------------------------------
  // Walkers
  // --------------------------------------------------------------------------


  for (genvar l = 0; l < OperandLanes; l++) begin : g_walker
    localparam bit ConvLane = (l < ALanes);
    localparam bit GatherLane = (l == ScaleALane);

    scn_stg_conv_cfg_t start_conv_cfg;
    scn_stg_conv_cfg_t walk_conv_cfg;
    scn_stg_conv_row_t walk_conv_row;

    // A walker must not start on a tile that is cancelled in the same cycle.
    // The A scale lane of a CONV tile belongs to the scale gather, and the
    // two never have requests queued at once.
    if (GatherLane) begin : g_gather_lane
      assign walk_start[l] = walk_todo_q[l] && walk_free[l] && !todo_gather && gather_drained
                             && !(cancel && (pend_ptr_q == walk_todo_slot_q));
      assign lane_started[l] = walk_start[l] || gather_start;
    end else begin : g_plain_lane
      assign walk_start[l] = walk_todo_q[l] && walk_free[l] && (!ConvLane || todo_conv_ok)
                             && !(cancel && (pend_ptr_q == walk_todo_slot_q));
      assign lane_started[l] = walk_start[l];
    end

    if (ConvLane) begin : g_conv
      assign start_conv_cfg = conv_cfg[walk_todo_slot_q];
      assign walk_conv_cfg  = conv_cfg[walk_tag[l]];
      assign walk_conv_row  = conv_walk_entry[l];
    end else begin : g_no_conv
      assign start_conv_cfg = '0;
      assign walk_conv_cfg  = '0;
      assign walk_conv_row  = '0;
    end

    scn_stg_walker #(
        .CountW(CountW)
    ) u_walker (
        .clk               (clk),
        .rst_n             (rst_n),
        .start_valid       (walk_start[l]),
        .start_tag         (walk_todo_slot_q),
        .start_conv        (ConvLane && todo_cmd.conv),
        .start_base        (walk_cfg[l].base),
        .start_inner_count (walk_cfg[l].inner_count),
        .start_inner_stride(walk_cfg[l].inner_stride),
        .start_outer_count (walk_cfg[l].outer_count),
        .start_outer_stride(walk_cfg[l].outer_stride),
        .start_conv_cfg    (start_conv_cfg),
        .abort_valid       (cancel),
        .abort_tag         (pend_ptr_q),
        .walk_busy         (walk_busy[l]),
        .walk_free         (walk_free[l]),
        .walk_tag          (walk_tag[l]),
        .walk_inner        (walk_inner[l]),
        .walk_room         (walk_room[l]),
        .conv_cfg          (walk_conv_cfg),
        .conv_row          (walk_conv_row),
        .load_valid        (load_valid[l]),
        .load_inner        (load_inner[l]),
        .req_valid         (req_valid[l]),
        .req_pad           (req_pad[l]),
        .req_word_addr     (req_word_addr[l]),
        .req_tag           (req_tag[l]),
        .req_inner         (req_inner[l]),
        .req_ready         (spad_stg_req_ready[l])
    );

    if (!GatherLane) begin : g_lane_req
      always_comb begin
        stg_spad_req[l]           = '0;
        stg_spad_req[l].ctx       = slot_cmd_q[req_tag[l]].ctx;
        stg_spad_req[l].high_prio = slot_cmd_q[req_tag[l]].high_prio;
        stg_spad_req[l].word_addr = req_word_addr[l];
      end

      assign stg_spad_req_valid[l] = req_valid[l];
    end
  end

  // --------------------------------------------------------------------------
  // A scale gather of CONV tiles
  // --------------------------------------------------------------------------

  logic                                       gather_req_valid;
  logic [SpadWordAddrW-1:0]                   gather_req_word_addr;
  logic                                       gather_req_tag;
  logic                                       gather_return_read;
  logic                                       gather_reserve;
  logic                                       gather_write;
  logic                                       gather_write_tag;
  logic [              1:0][SpadWordBits-1:0] gather_write_word;
  logic                                       lane_tag;

  assign gather_start = walk_todo_q[ScaleALane] && todo_gather && todo_conv_ok && gather_free
                        && !walk_busy[ScaleALane] && !req_valid[ScaleALane]
                        && !(cancel && (pend_ptr_q == walk_todo_slot_q));

  scn_stg_scale_gather #(
      .Rows(Rows)
  ) u_gather (
      .clk            (clk),
      .rst_n          (rst_n),
      .start_valid    (gather_start),
      .start_tag      (walk_todo_slot_q),
      .start_rows     (todo_cmd.blk.m_valid),
      .start_blocks   (todo_info.scale_blocks),
      .start_base     (todo_cmd.a_scale_addr),
      .start_cfg      (conv_cfg[walk_todo_slot_q]),
      .abort_valid    (cancel),
      .abort_tag      (pend_ptr_q),
      .gather_free    (gather_free),
      .gather_drained (gather_drained),
      .gather_inflight(gather_inflight),
      .gather_tag     (gather_tag),
      .cfg            (conv_cfg[gather_tag]),
      .table_group    (gather_group),
      .table_entry    (gather_entry),
      .room           (sa_room),
      .reserve        (gather_reserve),
      .req_valid      (gather_req_valid),
      .req_word_addr  (gather_req_word_addr),
      .req_tag        (gather_req_tag),
      .req_ready      (spad_stg_req_ready[ScaleALane]),
      .rdata          (spad_stg_rdata[ScaleALane]),
      .return_read    (gather_return_read),
      .write_valid    (gather_write),
      .write_tag      (gather_write_tag),
      .write_word     (gather_write_word)
  );

  assign lane_tag = gather_req_valid ? gather_req_tag : req_tag[ScaleALane];

  always_comb begin
    stg_spad_req[ScaleALane] = '0;
    stg_spad_req[ScaleALane].ctx = slot_cmd_q[lane_tag].ctx;
    stg_spad_req[ScaleALane].high_prio = slot_cmd_q[lane_tag].high_prio;
    stg_spad_req[ScaleALane].word_addr = gather_req_valid ? gather_req_word_addr
                                                          : req_word_addr[ScaleALane];
  end

  assign stg_spad_req_valid[ScaleALane] = req_valid[ScaleALane] || gather_req_valid;

  // --------------------------------------------------------------------------
  // Credit reservations
  // --------------------------------------------------------------------------

  logic [  Rows-1:0] a_reserve;
  logic [  Cols-1:0] b_reserve;
  logic [BLanes-1:0] kn_reserve;
  logic [       1:0] sa_reserve;
  logic [       1:0] sb_reserve;

  for (genvar r = 0; r < Rows; r++) begin : g_a_reserve
    assign a_reserve[r] = load_valid[r%4] && (load_inner[r%4][2:0] == 3'(r / 4));
  end

  for (genvar n = 0; n < Cols; n++) begin : g_b_reserve
    assign b_reserve[n] = load_valid[ALanes+n%4] && !walk_kn[ALanes+n%4]
                          && (load_inner[ALanes+n%4][2:0] == 3'(n / 4));
  end

  for (genvar q = 0; q < BLanes; q++) begin : g_kn_reserve
    assign kn_reserve[q] = load_valid[ALanes+q] && walk_kn[ALanes+q];
  end

  for (genvar h = 0; h < 2; h++) begin : g_scale_reserve
    assign sa_reserve[h] = (load_valid[ScaleALane] && (load_inner[ScaleALane][0] == 1'(h)))
                           || gather_reserve;
    assign sb_reserve[h] = load_valid[ScaleBLane] && (load_inner[ScaleBLane][0] == 1'(h));
  end

  // --------------------------------------------------------------------------
  // Read return routing
  // --------------------------------------------------------------------------

  logic       [OperandLanes-1:0]                          meta_push;
  // At most SpadRdLatency reads are in flight per lane, so the metadata FIFO
  // never fills. The checker asserts it.
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [OperandLanes-1:0]                          meta_in_ready;
  logic       [OperandLanes-1:0]                          meta_out_valid;
  lane_meta_t [OperandLanes-1:0]                          meta_in;
  lane_meta_t [OperandLanes-1:0]                          meta_out;
  logic       [OperandLanes-1:0][$clog2(MetaDepth+1)-1:0] meta_count;
  logic       [OperandLanes-1:0]                          meta_almost_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [OperandLanes-1:0]                          lane_return;

  // Padded A words return through a delay line of the read latency
  logic       [OperandLanes-1:0][      SpadRdLatency-1:0] pad_pipe_q;
  // Only the A lanes pad, but every lane carries the pipe to keep one shape
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [OperandLanes-1:0]                          pad_return;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [OperandLanes-1:0]                          lane_data_valid;

  for (genvar l = 0; l < OperandLanes; l++) begin : g_pad_pipe
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pad_pipe_q[l] <= '0;
      end else begin
        pad_pipe_q[l] <= {pad_pipe_q[l][SpadRdLatency-2:0], req_pad[l]};
      end
    end

    assign pad_return[l] = pad_pipe_q[l][SpadRdLatency-1];
  end

  for (genvar l = 0; l < OperandLanes; l++) begin : g_meta
    if (l == ScaleALane) begin : g_gather_lane
      assign lane_data_valid[l] = spad_stg_rdata_valid[l] && !gather_return_read;
    end else begin : g_plain_lane
      assign lane_data_valid[l] = spad_stg_rdata_valid[l] || pad_return[l];
    end
    assign meta_push[l] = (req_valid[l] && spad_stg_req_ready[l]) || req_pad[l];
    assign meta_in[l].kn = (l >= ALanes) && (l < ALanes + BLanes) && slot_cmd_q[req_tag[l]].b_kn;
    assign meta_in[l].tag = req_tag[l];
    assign meta_in[l].dest = (l < ALanes + BLanes) ? 5'((l % 4) + 4 * req_inner[l][2:0])
                                                   : 5'(req_inner[l][0]);
    assign lane_return[l] = lane_data_valid[l] && meta_out_valid[l];

    scn_fifo #(
        .WIDTH($bits(lane_meta_t)),
        .DEPTH(MetaDepth)
    ) u_meta (
        .clk        (clk),
        .rst_n      (rst_n),
        .in_valid   (meta_push[l]),
        .in_ready   (meta_in_ready[l]),
        .in_data    (meta_in[l]),
        .out_valid  (meta_out_valid[l]),
        .out_ready  (lane_data_valid[l]),
        .out_data   (meta_out[l]),
        .count      (meta_count[l]),
        .almost_full(meta_almost_full[l])
    );
  end

  logic [Rows-1:0] a_write;
  logic [Rows-1:0] a_write_tag;
  logic [Rows-1:0][SpadWordBits-1:0] a_write_word;
  logic [Cols-1:0] b_write;
  logic [Cols-1:0] b_write_tag;
  logic [Cols-1:0][SpadWordBits-1:0] b_write_word;
  logic [BLanes-1:0] kn_write;
  logic [BLanes-1:0] kn_write_tag;
  logic [BLanes-1:0][SpadWordBits-1:0] kn_write_word;
  logic [1:0] sa_write;
  logic [1:0] sa_route_write;
  logic [1:0] sa_write_tag;
  logic [1:0][SpadWordBits-1:0] sa_write_word;
  logic [1:0] sb_write;
  logic [1:0] sb_write_tag;
  logic [1:0][SpadWordBits-1:0] sb_write_word;

  for (genvar r = 0; r < Rows; r++) begin : g_a_write
    assign a_write[r]      = lane_return[r%4] && (meta_out[r%4].dest == 5'(r));
    assign a_write_tag[r]  = meta_out[r%4].tag;
    assign a_write_word[r] = pad_return[r%4] ? '0 : spad_stg_rdata[r%4];
  end

  for (genvar n = 0; n < Cols; n++) begin : g_b_write
    assign b_write[n] = lane_return[ALanes+n%4] && !meta_out[ALanes+n%4].kn
                        && (meta_out[ALanes+n%4].dest == 5'(n));
    assign b_write_tag[n] = meta_out[ALanes+n%4].tag;
    assign b_write_word[n] = spad_stg_rdata[ALanes+n%4];
  end

  for (genvar q = 0; q < BLanes; q++) begin : g_kn_write
    assign kn_write[q]      = lane_return[ALanes+q] && meta_out[ALanes+q].kn;
    assign kn_write_tag[q]  = meta_out[ALanes+q].tag;
    assign kn_write_word[q] = spad_stg_rdata[ALanes+q];
  end

  for (genvar h = 0; h < 2; h++) begin : g_scale_write
    assign sa_route_write[h] = lane_return[ScaleALane] && (meta_out[ScaleALane].dest == 5'(h));
    assign sa_write[h]       = sa_route_write[h] || gather_write;
    assign sa_write_tag[h]   = gather_write ? gather_write_tag : meta_out[ScaleALane].tag;
    assign sa_write_word[h]  = gather_write ? gather_write_word[h] : spad_stg_rdata[ScaleALane];
    assign sb_write[h]       = lane_return[ScaleBLane] && (meta_out[ScaleBLane].dest == 5'(h));
    assign sb_write_tag[h]   = meta_out[ScaleBLane].tag;
    assign sb_write_word[h]  = spad_stg_rdata[ScaleBLane];
  end

  // --------------------------------------------------------------------------
  // Wavefront assembly
  // --------------------------------------------------------------------------

  logic                   buffer_dead_held;
  scn_a_lane_t [Rows-1:0] wave_a;
  scn_b_lane_t [Cols-1:0] wave_b;

  scn_stg_wave #(
      .Rows(Rows),
      .Cols(Cols)
  ) u_wave (
      .clk             (clk),
      .rst_n           (rst_n),
      .a_reserve       (a_reserve),
      .a_write         (a_write),
      .a_write_tag     (a_write_tag),
      .a_write_word    (a_write_word),
      .a_room          (a_room),
      .b_reserve       (b_reserve),
      .b_write         (b_write),
      .b_write_tag     (b_write_tag),
      .b_write_word    (b_write_word),
      .b_room          (b_room),
      .kn_reserve      (kn_reserve),
      .kn_write        (kn_write),
      .kn_write_tag    (kn_write_tag),
      .kn_write_word   (kn_write_word),
      .kn_room         (kn_room),
      .sa_reserve      (sa_reserve),
      .sa_write        (sa_write),
      .sa_write_tag    (sa_write_tag),
      .sa_write_word   (sa_write_word),
      .sa_room         (sa_room),
      .sb_reserve      (sb_reserve),
      .sb_write        (sb_write),
      .sb_write_tag    (sb_write_tag),
      .sb_write_word   (sb_write_word),
      .sb_room         (sb_room),
      .dead_valid      (dead_valid_q),
      .dead_tag        (dead_tag_q),
      .dead_held       (buffer_dead_held),
      .cur_slot        (cur_slot),
      .cur_cycle       (cur_cycle),
      .cur_a_fmt       (cur_cmd.a_fmt),
      .cur_b_fmt       (cur_cmd.b_fmt),
      .cur_scale_mode  (cur_cmd.scale_mode),
      .cur_b_kn        (cur_cmd.b_kn),
      .cur_k_len       (cur_cmd.k_len),
      .cur_m_valid     (cur_cmd.blk.m_valid),
      .cur_n_valid     (cur_cmd.blk.n_valid),
      .cur_row_words   (cur_info.row_words),
      .cur_scale_blocks(cur_info.scale_blocks),
      .cur_data_ready  (data_ready),
      .table_multiple  (table_multiple),
      .table_exp       (table_exp),
      .table_sign      (table_sign),
      .table_nan       (table_nan),
      .table_inf       (table_inf),
      .emit_valid      (emit),
      .emit_boundary   (emit_boundary),
      .emit_restore    (emit_restore),
      .flush_valid     (flush),
      .wave_a          (wave_a),
      .wave_b          (wave_b)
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

  assign stg_arr_blk_valid = blk_valid_q;
  assign stg_arr_blk       = blk_q;

  // --------------------------------------------------------------------------
  // Restore
  // --------------------------------------------------------------------------

  logic restore_start;
  logic restore_abort;

  assign restore_start = restore_idle && pend_present && !pend_stopped && pend_need_restore
                         && !cancel && (save_count_q[pend_cmd.ctx] == '0);
  assign restore_abort = cancel;

  scn_stg_restore #(
      .Rows(Rows),
      .Cols(Cols)
  ) u_restore (
      .clk                (clk),
      .rst_n              (rst_n),
      .start_valid        (restore_start),
      .start_ctx          (pend_cmd.ctx),
      .start_high_prio    (pend_cmd.high_prio),
      .start_base         (host_all_ctx_cfg[pend_cmd.ctx].save_base),
      .abort              (restore_abort),
      .consume            (emit_restore),
      .chain_ok           (chain_ok),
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
