// ============================================================================
// scn_dma_rd_chk.sv
// Read path tag and seam assertions
// ============================================================================

module scn_dma_rd_chk
  import scn_pkg::*;
  import scn_dma_pkg::*;
#(
    parameter  int unsigned RD_TAGS   = NumReadTags,
    localparam int unsigned TagIndexW = (RD_TAGS > 1) ? $clog2(RD_TAGS) : 1
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 beat_fire,
    input logic [TagIndexW-1:0] tag,
    input logic [TagIndexW-1:0] prev,
    input logic                 first_beat,
    input logic                 last_beat,
    input logic                 head_park,
    input logic                 head_resolve,
    input logic                 tail_park,
    input logic                 tail_resolve,
    input logic                 discard,
    input logic                 beat_last_flag,
    input logic [  RD_TAGS-1:0] tag_valid_q,
    input logic [  RD_TAGS-1:0] beats_done_q,
    input logic [  RD_TAGS-1:0] seam_pending_q,
    input logic [  RD_TAGS-1:0] lo_done_q,
    input logic [  RD_TAGS-1:0] hi_done_q,
    input logic                 alloc_valid,
    input logic [TagIndexW-1:0] alloc_tag,
    input logic                 emit_valid_q,
    input logic                 free_any,
    input logic [TagIndexW-1:0] free_tag
);

  // Beats arrive only for live tags, and RLAST matches the burst length
  a_beat_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_fire |-> tag_valid_q[tag] && !beats_done_q[tag]);

  a_rlast :
  assert property (@(posedge clk) disable iff (!rst_n) beat_fire |-> (beat_last_flag == last_beat));

  // Each seam half is parked once, and a parked half waits for the other
  a_head_park_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_fire && head_park |-> !hi_done_q[prev] && tag_valid_q[prev] && seam_pending_q[prev]);

  a_head_resolve_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_fire && head_resolve |-> tag_valid_q[prev] && seam_pending_q[prev]);

  a_tail_park_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_fire && tail_park |-> !lo_done_q[tag] && seam_pending_q[tag]);

  a_tail_resolve_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_fire && tail_resolve |-> seam_pending_q[tag]);

  a_seam_halves :
  assert property (@(posedge clk) disable iff (!rst_n)
      (lo_done_q & hi_done_q & seam_pending_q & tag_valid_q) == '0);

  // A tag is never allocated while live, and is freed only with all beats in
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> !tag_valid_q[alloc_tag]);

  a_free_done :
  assert property (@(posedge clk) disable iff (!rst_n) free_any |-> beats_done_q[free_tag]);

  c_head_park :
  cover property (@(posedge clk) disable iff (!rst_n) beat_fire && head_park);

  c_tail_park :
  cover property (@(posedge clk) disable iff (!rst_n) beat_fire && tail_park);

  c_discard :
  cover property (@(posedge clk) disable iff (!rst_n) beat_fire && discard && first_beat);

  c_emit :
  cover property (@(posedge clk) disable iff (!rst_n) emit_valid_q);

endmodule

bind scn_dma_rd scn_dma_rd_chk #(
    .RD_TAGS(RD_TAGS)
) u_scn_dma_rd_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .beat_fire     (beat_fire),
    .tag           (tag),
    .prev          (prev),
    .first_beat    (first_beat),
    .last_beat     (last_beat),
    .head_park     (head_park),
    .head_resolve  (head_resolve),
    .tail_park     (tail_park),
    .tail_resolve  (tail_resolve),
    .discard       (discard),
    .beat_last_flag(beat.last),
    .tag_valid_q   (tag_valid_q),
    .beats_done_q  (beats_done_q),
    .seam_pending_q(seam_pending_q),
    .lo_done_q     (lo_done_q),
    .hi_done_q     (hi_done_q),
    .alloc_valid   (alloc_valid),
    .alloc_tag     (alloc_tag),
    .emit_valid_q  (emit_valid_q),
    .free_any      (free_any),
    .free_tag      (free_tag)
);
