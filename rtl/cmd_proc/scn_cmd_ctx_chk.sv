// ============================================================================
// scn_cmd_ctx_chk.sv
// Assertions for one context of the command processor
// ============================================================================

module scn_cmd_ctx_chk
  import scn_pkg::*;
  import scn_cmd_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input scn_cmd_run_t run_q,
    input logic         tile_out_q,
    input logic         vec_out_q,
    input logic         p_wait_q,
    input logic         ctx_sched_tile_ready,
    input logic         ctx_tile_vec_req,
    input logic         tile_ctx_vec_take,
    input logic         tile_ctx_vec_sent,
    input logic         stg_ctx_commit
);

  // --------------------------------------------------------------------------
  // Attention order
  // --------------------------------------------------------------------------

  a_p_wait_no_tile :
  assert property (@(posedge clk) disable iff (!rst_n) p_wait_q |=> !ctx_sched_tile_ready)
  else $error("%m: tile ready while a PV tile waits for its P block");

  a_p_wait_attn :
  assert property (@(posedge clk) disable iff (!rst_n)
      p_wait_q |-> run_q.valid && run_q.kind == KIND_ATTN && run_q.pv && run_q.j_idx == '0)
  else $error("%m: P wait outside the first PV tile of a key tile");

  // --------------------------------------------------------------------------
  // Vector tiles
  // --------------------------------------------------------------------------

  a_vector_no_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
      run_q.valid && run_q.kind == KIND_VECTOR |=> !ctx_sched_tile_ready)
  else $error("%m: scheduler tile ready for a VECTOR job");

  a_vector_one :
  assert property (@(posedge clk) disable iff (!rst_n) vec_out_q |-> !ctx_tile_vec_req)
  else $error("%m: vector request while a vector tile is out");

  a_vector_take :
  assert property (@(posedge clk) disable iff (!rst_n) tile_ctx_vec_take |-> ctx_tile_vec_req)
  else $error("%m: vector tile taken without a request");

  a_vector_sent :
  assert property (@(posedge clk) disable iff (!rst_n) tile_ctx_vec_sent |-> vec_out_q)
  else $error("%m: vector tile sent that was not taken");

  a_one_kind :
  assert property (@(posedge clk) disable iff (!rst_n) !(tile_out_q && vec_out_q))
  else $error("%m: array and vector tiles out at once");

  a_commit_granted :
  assert property (@(posedge clk) disable iff (!rst_n) stg_ctx_commit |-> tile_out_q)
  else $error("%m: commit of a tile that was not granted");

  // --------------------------------------------------------------------------
  // Tile position
  // --------------------------------------------------------------------------

  a_position_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      run_q.valid |-> run_q.m_idx <= run_q.m_last && run_q.n_idx <= run_q.n_last
                      && run_q.k_idx <= run_q.k_last && run_q.g_idx <= run_q.g_last
                      && run_q.j_idx <= run_q.j_last)
  else $error("%m: tile position past the job");

  a_conv_k_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      run_q.valid && run_q.kind == KIND_CONV |-> run_q.c < run_q.step.chp
                                                 && run_q.ox < run_q.step.ow)
  else $error("%m: CONV channel offset or output column out of range");

  c_p_wait :
  cover property (@(posedge clk) disable iff (!rst_n) p_wait_q ##1 !p_wait_q);

  c_vector_sent :
  cover property (@(posedge clk) disable iff (!rst_n) tile_ctx_vec_sent);

endmodule

bind scn_cmd_ctx scn_cmd_ctx_chk u_scn_cmd_ctx_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .run_q               (run_q),
    .tile_out_q          (tile_out_q),
    .vec_out_q           (vec_out_q),
    .p_wait_q            (p_wait_q),
    .ctx_sched_tile_ready(ctx_sched_tile_ready),
    .ctx_tile_vec_req    (ctx_tile_vec_req),
    .tile_ctx_vec_take   (tile_ctx_vec_take),
    .tile_ctx_vec_sent   (tile_ctx_vec_sent),
    .stg_ctx_commit      (stg_ctx_commit)
);
