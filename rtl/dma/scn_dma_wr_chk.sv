// ============================================================================
// scn_dma_wr_chk.sv
// Store path slot and buffer assertions
// ============================================================================

module scn_dma_wr_chk
  import scn_pkg::*;
  import scn_dma_pkg::*;
#(
    parameter int unsigned WR_TAGS = NumWriteTags
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 issue_valid,
    input logic                 slot_free,
    input logic [  WrSlots-1:0] slot_valid_q,
    input logic [  WrSlots-1:0] slot_filled_q,
    input logic [  WrSlotW-1:0] fill_ptr_q,
    input logic [  WrSlotW-1:0] w_ptr_q,
    input logic                 fill_step,
    input logic                 w_read,
    input logic                 aw_issue,
    input logic [          1:0] aw_open_q,
    input logic [  WR_TAGS-1:0] wtag_valid_q,
    input logic                 b_valid,
    input logic [WriteTagW-1:0] b_tag,
    input logic                 w_inflight_q,
    input logic                 w_fifo_in_ready
);

  a_issue_slot :
  assert property (@(posedge clk) disable iff (!rst_n) issue_valid |-> slot_free);

  // Fill and drain never share a slot RAM in one cycle
  a_ram_port :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_step && w_read |-> fill_ptr_q != w_ptr_q);

  a_drain_filled :
  assert property (@(posedge clk) disable iff (!rst_n)
      w_read |-> slot_valid_q[w_ptr_q] && slot_filled_q[w_ptr_q]);

  a_aw_open :
  assert property (@(posedge clk) disable iff (!rst_n) aw_issue |-> aw_open_q <= 2'd1);

  a_b_live :
  assert property (@(posedge clk) disable iff (!rst_n) b_valid |-> wtag_valid_q[b_tag]);

  a_w_room :
  assert property (@(posedge clk) disable iff (!rst_n) w_inflight_q |-> w_fifo_in_ready);

  c_two_open :
  cover property (@(posedge clk) disable iff (!rst_n) aw_issue && aw_open_q == 2'd1);

endmodule

bind scn_dma_wr scn_dma_wr_chk #(
    .WR_TAGS(WR_TAGS)
) u_scn_dma_wr_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .issue_valid    (issue_valid),
    .slot_free      (slot_free),
    .slot_valid_q   (slot_valid_q),
    .slot_filled_q  (slot_filled_q),
    .fill_ptr_q     (fill_ptr_q),
    .w_ptr_q        (w_ptr_q),
    .fill_step      (fill_step),
    .w_read         (w_read),
    .aw_issue       (aw_issue),
    .aw_open_q      (aw_open_q),
    .wtag_valid_q   (wtag_valid_q),
    .b_valid        (b_valid),
    .b_tag          (b_tag),
    .w_inflight_q   (w_inflight_q),
    .w_fifo_in_ready(w_fifo_in_ready)
);
