// ============================================================================
// scn_cmd_tile_gen_chk.sv
// Assertions for the shared tile generator
// ============================================================================

module scn_cmd_tile_gen_chk
  import scn_pkg::*;
  import scn_cmd_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       sel_valid_q,
    input logic                       sel_vec_q,
    input logic                       g1_valid_q,
    input logic                       g1_vec_q,
    input logic                       g2_valid_q,
    input logic                       g2_vec_q,
    input logic                       g3_valid_q,
    input logic                       g3_vec_q,
    input logic                       cmd_stg_tile_valid,
    input logic                       cmd_stg_tile_ready,
    input scn_tile_cmd_t              cmd_stg_tile,
    input logic                       cmd_vec_job_valid,
    input logic                       cmd_vec_job_ready,
    input scn_vec_cmd_t               cmd_vec_job,
    input logic          [NumCtx-1:0] tile_ctx_vec_take
);

  // --------------------------------------------------------------------------
  // Streams
  // --------------------------------------------------------------------------

  scn_hs_chk #(
      .WIDTH($bits(scn_vec_cmd_t))
  ) u_vec_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(cmd_vec_job_valid),
      .ready(cmd_vec_job_ready),
      .data (cmd_vec_job)
  );

  // --------------------------------------------------------------------------
  // One tile of each kind in flight
  // --------------------------------------------------------------------------

  a_one_array_tile :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {
        sel_valid_q && !sel_vec_q,
        g1_valid_q && !g1_vec_q,
        g2_valid_q && !g2_vec_q,
        g3_valid_q && !g3_vec_q,
        cmd_stg_tile_valid
      }
  ))
  else $error("%m: two array tiles in the tile generator");

  a_one_vector_tile :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {
        sel_valid_q && sel_vec_q,
        g1_valid_q && g1_vec_q,
        g2_valid_q && g2_vec_q,
        g3_valid_q && g3_vec_q,
        cmd_vec_job_valid
      }
  ))
  else $error("%m: two vector tiles in the tile generator");

  a_take_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(tile_ctx_vec_take))
  else $error("%m: two vector tiles taken in one cycle");

  // --------------------------------------------------------------------------
  // Tile shape
  // --------------------------------------------------------------------------

  a_tile_k_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_stg_tile_valid |-> cmd_stg_tile.k_len != '0
                             && cmd_stg_tile.k_len <= ((cmd_stg_tile.a_fmt == ELEM_E2M1)
                                                       ? TileKW'(TileKMax)
                                                       : TileKW'(TileCyclesMax)))
  else $error("%m: tile K range of zero or past 512 elements or 256 cycles");

  a_tile_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_stg_tile_valid |-> cmd_stg_tile.blk.m_valid != '0 && cmd_stg_tile.blk.m_valid <= 6'd32
                             && cmd_stg_tile.blk.n_valid != '0
                             && cmd_stg_tile.blk.n_valid <= 6'd32)
  else $error("%m: tile of no rows or columns, or of more than 32");

  a_pv_tile :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_stg_tile_valid && cmd_stg_tile.blk.attn.op inside {EPI_ATTN_PV, EPI_ATTN_LAST}
      |-> cmd_stg_tile.b_kn && cmd_stg_tile.a_fmt == ELEM_E4M3
          && cmd_stg_tile.k_len == TileKW'(cmd_stg_tile.blk.attn.keys_valid)
          && cmd_stg_tile.first_k && cmd_stg_tile.last_k)
  else $error("%m: PV tile with a bad operand shape");

  a_vector_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_vec_job_valid |-> cmd_vec_job.cols_valid != '0 && cmd_vec_job.cols_valid <= 6'd32
                            && cmd_vec_job.blk.m_valid != '0 && cmd_vec_job.blk.m_valid <= 6'd32)
  else $error("%m: vector tile of no rows or lanes, or of more than 32");

  c_vector_tile :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_vec_job_valid && cmd_vec_job_ready);

  c_both_kinds :
  cover property (@(posedge clk) disable iff (!rst_n) g1_valid_q && g2_valid_q);

endmodule

bind scn_cmd_tile_gen scn_cmd_tile_gen_chk u_scn_cmd_tile_gen_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .sel_valid_q       (sel_valid_q),
    .sel_vec_q         (sel_vec_q),
    .g1_valid_q        (g1_valid_q),
    .g1_vec_q          (g1_vec_q),
    .g2_valid_q        (g2_valid_q),
    .g2_vec_q          (g2_vec_q),
    .g3_valid_q        (g3_valid_q),
    .g3_vec_q          (g3_vec_q),
    .cmd_stg_tile_valid(cmd_stg_tile_valid),
    .cmd_stg_tile_ready(cmd_stg_tile_ready),
    .cmd_stg_tile      (cmd_stg_tile),
    .cmd_vec_job_valid (cmd_vec_job_valid),
    .cmd_vec_job_ready (cmd_vec_job_ready),
    .cmd_vec_job       (cmd_vec_job),
    .tile_ctx_vec_take (tile_ctx_vec_take)
);
