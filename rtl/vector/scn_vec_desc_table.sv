// ============================================================================
// scn_vec_desc_table.sv
// Block descriptions of rows in flight
// ============================================================================

module scn_vec_desc_table
  import scn_pkg::*;
#(
    parameter  int unsigned DEPTH = 4,
    localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk,
    input logic rst_n,

    // Tail
    input  logic          push,
    input  scn_blk_info_t push_info,
    output logic          room,

    // Head
    input  logic          pop,
    output scn_blk_info_t head_info,

    // Contexts with a block in the table
    output logic [NumCtx-1:0] ctx_busy
);

  scn_blk_info_t [DEPTH-1:0] info_q;
  logic          [DEPTH-1:0] used_q;
  logic          [PTR_W-1:0] head_q;
  logic          [PTR_W-1:0] tail_q;

  assign room      = !used_q[tail_q];
  assign head_info = info_q[head_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= '0;
      tail_q <= '0;
      used_q <= '0;
    end else begin
      if (push) begin
        tail_q         <= (tail_q == PTR_W'(DEPTH - 1)) ? '0 : tail_q + PTR_W'(1);
        used_q[tail_q] <= 1'b1;
      end
      if (pop) begin
        head_q         <= (head_q == PTR_W'(DEPTH - 1)) ? '0 : head_q + PTR_W'(1);
        used_q[head_q] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      info_q[tail_q] <= push_info;
    end
  end

  always_comb begin
    ctx_busy = '0;
    for (int entry = 0; entry < DEPTH; entry++) begin
      if (used_q[entry]) begin
        ctx_busy[info_q[entry].ctx] = 1'b1;
      end
    end
  end

endmodule
