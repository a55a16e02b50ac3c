// ============================================================================
// scn_vec_desc_table_chk.sv
// Block description table assertions
// ============================================================================

module scn_vec_desc_table_chk
  import scn_pkg::*;
#(
    parameter  int unsigned DEPTH = 4,
    localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       push,
    input logic                       room,
    input scn_blk_info_t              push_info,
    input logic                       pop,
    input logic          [ DEPTH-1:0] used_q,
    input logic          [ PTR_W-1:0] head_q,
    input logic          [ PTR_W-1:0] tail_q,
    input logic          [NumCtx-1:0] ctx_busy
);

  // Entries from the head up to the tail are used, and only those
  function automatic logic [DEPTH-1:0] span(input logic [PTR_W-1:0] head,
                                            input logic [PTR_W-1:0] tail, input logic full);
    logic [DEPTH-1:0] mask;
    mask = '0;
    for (int entry = 0; entry < DEPTH; entry++) begin
      if (full || (head <= tail ? (PTR_W'(entry) >= head && PTR_W'(entry) < tail)
                                : (PTR_W'(entry) >= head || PTR_W'(entry) < tail))) begin
        mask[entry] = 1'b1;
      end
    end
    return mask;
  endfunction

  // ----------------------------------------------------------------------------
  // Push and pop
  // ----------------------------------------------------------------------------

  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> room)
  else $error("%m: block description pushed into a used entry");

  a_pop_used :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> used_q[head_q])
  else $error("%m: block description popped from an empty table");

  // ----------------------------------------------------------------------------
  // Invariants
  // ----------------------------------------------------------------------------

  a_used_span :
  assert property (@(posedge clk) disable iff (!rst_n) used_q == span(
      head_q, tail_q, used_q[head_q] && head_q == tail_q
  ))
  else $error("%m: used entries %b do not run from head %0d to tail %0d", used_q, head_q, tail_q);

  a_push_busy :
  assert property (@(posedge clk) disable iff (!rst_n) push |=> ctx_busy[$past(push_info.ctx)])
  else $error("%m: pushed block left its context idle");

  a_idle_empty :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_busy == '0 |-> used_q == '0)
  else $error("%m: table holds blocks of no busy context");

endmodule

bind scn_vec_desc_table scn_vec_desc_table_chk #(
    .DEPTH(DEPTH)
) u_scn_vec_desc_table_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .push     (push),
    .room     (room),
    .push_info(push_info),
    .pop      (pop),
    .used_q   (used_q),
    .head_q   (head_q),
    .tail_q   (tail_q),
    .ctx_busy (ctx_busy)
);
