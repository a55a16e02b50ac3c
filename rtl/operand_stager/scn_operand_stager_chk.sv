// ============================================================================
// scn_operand_stager_chk.sv
// Operand stager handshake and invariant checks
// ============================================================================

module scn_operand_stager_chk
  import scn_pkg::*;
#(
    parameter int unsigned Rows = ArrayRows,
    parameter int unsigned Cols = ArrayCols
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           cmd_stg_tile_valid,
    input logic                           cmd_stg_tile_ready,
    input scn_tile_cmd_t                  cmd_stg_tile,
    input logic                           stg_all_commit_valid,
    input logic                           stg_all_cancel_valid,
    input logic                           stg_sched_slot_free,
    input logic                           stg_sched_pending_valid,
    input logic          [StgRdLanes-1:0] stg_spad_req_valid,
    input scn_spad_req_t [StgRdLanes-1:0] stg_spad_req,
    input logic          [StgRdLanes-1:0] spad_stg_req_ready,
    // Only the corner lane flags are checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input scn_a_lane_t                    stg_arr_a0,
    input scn_b_lane_t                    stg_arr_b0,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                           stg_arr_blk_valid,
    input logic                           stg_arr_restore_valid,
    input logic                           arr_stg_restore_ready,
    input logic                           restore_abort,
    input logic          [           1:0] slot_valid_q,
    input logic                           str_active_q,
    input logic                           str_slot_q,
    input logic                           pend_ptr_q,
    input logic                           dead_valid_q,
    input logic                           emit,
    input logic                           flush,
    input logic                           emit_boundary,
    input logic                           chain_ok,
    input logic          [StgRdLanes-3:0] meta_push,
    input logic          [StgRdLanes-3:0] meta_in_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic          [StgRdLanes-1:0] spad_stg_rdata_valid,
    input logic          [StgRdLanes-3:0] req_valid,
    input logic          [StgRdLanes-3:0] req_pad,
    input logic          [StgRdLanes-3:0] pad_return,
    input logic          [StgRdLanes-3:0] walk_start,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                           todo_conv,
    input logic                           todo_conv_ok,
    input logic                           gather_start,
    input logic                           gather_req_valid,
    input logic                           gather_return_read,
    input logic                           gather_reserve,
    input logic                           gather_write,
    input logic          [           1:0] gather_room,
    input logic          [           1:0] sa_route_write,
    input logic                           wave_valid,
    input logic                           wave_slot,
    input logic                           wave_block_live,
    input logic          [      Rows-1:0] wave_a_needed,
    input logic          [      Cols-1:0] wave_b_needed,
    input logic          [           3:0] wave_kn_needed,
    input logic          [      Rows-1:0] a_head_valid,
    input logic          [      Rows-1:0] a_head_tag,
    input logic          [      Cols-1:0] b_head_valid,
    input logic          [      Cols-1:0] b_head_tag,
    input logic          [           3:0] kn_head_valid,
    input logic          [           3:0] kn_head_tag,
    input logic          [           1:0] sa_head_valid,
    input logic          [           1:0] sa_head_tag,
    input logic          [           1:0] sb_head_valid,
    input logic          [           1:0] sb_head_tag
);

  // --------------------------------------------------------------------------
  // Tile command handshake
  // --------------------------------------------------------------------------

  a_tile_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_stg_tile_valid && !cmd_stg_tile_ready |=> cmd_stg_tile_valid)
  else $error("%m: tile command dropped before accept");

  a_tile_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_stg_tile_valid && !cmd_stg_tile_ready |=> $stable(
      cmd_stg_tile
  ))
  else $error("%m: tile command changed while held");

  a_tile_k_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_stg_tile_valid |-> (cmd_stg_tile.k_len != '0) && (cmd_stg_tile.k_len <= TileKW'(TileKMax)))
  else $error("%m: tile K length out of range");

  a_tile_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_stg_tile_valid |-> (cmd_stg_tile.a_addr[3:0] == 4'd0) && (cmd_stg_tile.b_addr[3:0] == 4'd0)
      && (cmd_stg_tile.a_scale_addr[3:0] == 4'd0) && (cmd_stg_tile.b_scale_addr[3:0] == 4'd0))
  else $error("%m: tile address not word aligned");

  a_tile_valid_rows :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_stg_tile_valid |-> (cmd_stg_tile.blk.m_valid != '0) && (cmd_stg_tile.blk.m_valid <= 6'(Rows))
      && (cmd_stg_tile.blk.n_valid != '0) && (cmd_stg_tile.blk.n_valid <= 6'(Cols)))
  else $error("%m: tile valid rows or columns out of range");

  // --------------------------------------------------------------------------
  // Slots, commit and cancel
  // --------------------------------------------------------------------------

  a_commit_cancel_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(stg_all_commit_valid && stg_all_cancel_valid))
  else $error("%m: commit and cancel in one cycle");

  a_free_means_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      stg_sched_slot_free |-> !slot_valid_q[pend_ptr_q] && !dead_valid_q)
  else $error("%m: slot reported free while occupied");

  a_pending_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
      stg_sched_slot_free |-> !stg_sched_pending_valid)
  else $error("%m: pending tile reported with a free slot");

  a_stream_slot_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      str_active_q |-> slot_valid_q[str_slot_q] && (str_slot_q != pend_ptr_q))
  else $error("%m: streaming tile lost its slot");

  // --------------------------------------------------------------------------
  // Wavefronts
  // --------------------------------------------------------------------------

  a_boundary_needs_chain :
  assert property (@(posedge clk) disable iff (!rst_n) (emit_boundary || flush) |-> chain_ok)
  else $error("%m: boundary sent while the chain is busy");

  a_flush_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(emit && flush))
  else $error("%m: flush and data wavefront together");

  a_edge_kind_match :
  assert property (@(posedge clk) disable iff (!rst_n)
      (stg_arr_a0.valid == stg_arr_b0.valid) && (stg_arr_a0.boundary == stg_arr_b0.boundary))
  else $error("%m: A and B corner lanes disagree");

  a_blk_with_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) stg_arr_blk_valid |-> stg_arr_a0.boundary)
  else $error("%m: block description without a boundary");

  // The readiness registered a cycle ahead must leave every needed word at
  // its buffer head when the wavefront is formed
  a_wave_words_present :
  assert property (@(posedge clk) disable iff (!rst_n)
      wave_valid |-> ((~wave_a_needed | (a_head_valid & ~(a_head_tag ^ {Rows{wave_slot}}))) == '1)
      && ((~wave_b_needed | (b_head_valid & ~(b_head_tag ^ {Cols{wave_slot}}))) == '1)
      && ((~wave_kn_needed | (kn_head_valid & ~(kn_head_tag ^ {4{wave_slot}}))) == '1))
  else $error("%m: wavefront formed without its operand words");

  a_wave_scales_present :
  assert property (@(posedge clk) disable iff (!rst_n)
      wave_valid && wave_block_live |-> (&sa_head_valid) && (&sb_head_valid)
      && (sa_head_tag == {2{wave_slot}}) && (sb_head_tag == {2{wave_slot}}))
  else $error("%m: wavefront formed without its block scales");

  a_restore_with_boundary :
  assert property (@(posedge clk) disable iff (!rst_n)
      stg_arr_a0.restore |-> stg_arr_a0.boundary && stg_arr_a0.valid)
  else $error("%m: restore flag without a data boundary");

  // --------------------------------------------------------------------------
  // Scratchpad lanes
  // --------------------------------------------------------------------------

  for (genvar l = 0; l < StgRdLanes; l++) begin : g_lane
    scn_hs_chk #(
        .WIDTH($bits(scn_spad_req_t))
    ) u_hs (
        .clk  (clk),
        .rst_n(rst_n),
        .valid(stg_spad_req_valid[l]),
        .ready(spad_stg_req_ready[l]),
        .data (stg_spad_req[l])
    );

    a_read_only :
    assert property (@(posedge clk) disable iff (!rst_n)
        stg_spad_req_valid[l] |-> !stg_spad_req[l].write)
    else $error("%m: stager lane issued a write");
  end

  a_meta_room :
  assert property (@(posedge clk) disable iff (!rst_n) (meta_push & ~meta_in_ready) == '0)
  else $error("%m: read metadata FIFO overflow");

  // --------------------------------------------------------------------------
  // Im2col
  // --------------------------------------------------------------------------

  for (genvar l = 0; l < 4; l++) begin : g_conv_lane
    a_pad_alone :
    assert property (@(posedge clk) disable iff (!rst_n) !(req_pad[l] && req_valid[l]))
    else $error("%m: pad and read from one walker in one cycle");

    a_pad_return_free :
    assert property (@(posedge clk) disable iff (!rst_n) pad_return[l] |-> !spad_stg_rdata_valid[l])
    else $error("%m: padded word returns with read data");

    a_conv_walk_ready :
    assert property (@(posedge clk) disable iff (!rst_n)
        walk_start[l] && todo_conv |-> todo_conv_ok)
    else $error("%m: im2col walk started before its window table");
  end

  a_gather_ready :
  assert property (@(posedge clk) disable iff (!rst_n) gather_start |-> todo_conv && todo_conv_ok)
  else $error("%m: scale gather started before its window table");

  a_gather_lane_owner :
  assert property (@(posedge clk) disable iff (!rst_n) !(gather_req_valid && req_valid[8]))
  else $error("%m: scale gather and walker share the scale lane");

  a_gather_return_data :
  assert property (@(posedge clk) disable iff (!rst_n) gather_return_read |-> spad_stg_rdata_valid[8])
  else $error("%m: scale gather return without read data");

  a_gather_credit :
  assert property (@(posedge clk) disable iff (!rst_n) gather_reserve |-> $past(&gather_room))
  else $error("%m: scale gather reserved a full buffer");

  a_gather_write_alone :
  assert property (@(posedge clk) disable iff (!rst_n) gather_write |-> (sa_route_write == '0))
  else $error("%m: scale gather and walker write the scale buffer together");

  // --------------------------------------------------------------------------
  // Restore rows
  // --------------------------------------------------------------------------

  a_restore_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      stg_arr_restore_valid && !arr_stg_restore_ready && !restore_abort |=> stg_arr_restore_valid)
  else $error("%m: restore row dropped before accept");

endmodule

bind scn_operand_stager scn_operand_stager_chk #(
    .Rows(Rows),
    .Cols(Cols)
) u_scn_operand_stager_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .cmd_stg_tile_valid     (cmd_stg_tile_valid),
    .cmd_stg_tile_ready     (cmd_stg_tile_ready),
    .cmd_stg_tile           (cmd_stg_tile),
    .stg_all_commit_valid   (stg_all_commit_valid),
    .stg_all_cancel_valid   (stg_all_cancel_valid),
    .stg_sched_slot_free    (stg_sched_slot_free),
    .stg_sched_pending_valid(stg_sched_pending_valid),
    .stg_spad_req_valid     (stg_spad_req_valid),
    .stg_spad_req           (stg_spad_req),
    .spad_stg_req_ready     (spad_stg_req_ready),
    .stg_arr_a0             (stg_arr_a[0]),
    .stg_arr_b0             (stg_arr_b[0]),
    .stg_arr_blk_valid      (stg_arr_blk_valid),
    .stg_arr_restore_valid  (stg_arr_restore_valid),
    .arr_stg_restore_ready  (arr_stg_restore_ready),
    .restore_abort          (restore_abort),
    .slot_valid_q           (u_slots.slot_valid_q),
    .str_active_q           (u_slots.str_active_q),
    .str_slot_q             (u_slots.str_slot_q),
    .pend_ptr_q             (pend_ptr_q),
    .dead_valid_q           (dead_valid_q),
    .emit                   (u_slots.emit),
    .flush                  (u_slots.flush),
    .emit_boundary          (u_slots.emit_boundary),
    .chain_ok               (u_slots.chain_ok),
    .meta_push              (u_return.meta_push),
    .meta_in_ready          (u_return.meta_in_ready),
    .spad_stg_rdata_valid   (spad_stg_rdata_valid),
    .req_valid              (req_valid),
    .req_pad                (req_pad),
    .pad_return             (u_return.pad_return),
    .walk_start             (u_walkers.walk_start),
    .todo_conv              (u_walkers.todo_cmd.conv),
    .todo_conv_ok           (u_walkers.todo_conv_ok),
    .gather_start           (u_walkers.gather_start),
    .gather_req_valid       (u_walkers.gather_req_valid),
    .gather_return_read     (gather_return_read),
    .gather_reserve         (u_walkers.gather_reserve),
    .gather_write           (gather_write),
    .gather_room            (u_walkers.gather_room),
    .sa_route_write         (u_return.sa_route_write),
    .wave_valid             (u_wave.emit),
    .wave_slot              (u_wave.wave_decode_q.slot),
    .wave_block_live        (u_wave.wave_decode_q.block_live),
    .wave_a_needed          (u_wave.wave_decode_q.a_needed),
    .wave_b_needed          (u_wave.wave_decode_q.b_needed),
    .wave_kn_needed         (u_wave.wave_decode_q.kn_needed),
    .a_head_valid           (u_wave.a_head_valid),
    .a_head_tag             (u_wave.a_head_tag),
    .b_head_valid           (u_wave.b_head_valid),
    .b_head_tag             (u_wave.b_head_tag),
    .kn_head_valid          (u_wave.kn_head_valid),
    .kn_head_tag            (u_wave.kn_head_tag),
    .sa_head_valid          (u_wave.sa_head_valid),
    .sa_head_tag            (u_wave.sa_head_tag),
    .sb_head_valid          (u_wave.sb_head_valid),
    .sb_head_tag            (u_wave.sb_head_tag)
);
