// ============================================================================
// scn_block_acc_sum.sv
// Exact span sum of shifted terms
// ============================================================================

module scn_block_acc_sum
  import scn_mac_pkg::*;
#(
    parameter  int unsigned TERM_W = 32,
    localparam int unsigned ShiftW = 7
) (
    input logic clk,

    // One signed term per cycle, added at term_shift
    input logic                     bacc_sum_term_valid,
    input logic                     bacc_sum_term_first,
    input logic signed [TERM_W-1:0] bacc_sum_term,
    input logic        [ShiftW-1:0] bacc_sum_term_shift,

    // Sum of the terms so far, carries between chunks still pending
    output logic [SpanChunks-1:0][SpanChunkW-1:0] sum_bacc_chunk_q,
    output logic [SpanChunks-2:0]                 sum_bacc_carry_q
);

  // ----------------------------------------------------------------------------
  // Term accumulator
  // ----------------------------------------------------------------------------

  // The carry between chunks is held for a cycle, so each cycle holds one
  // chunk-wide add. The carry out of the top chunk is dropped, because the
  // true sum fits the width.
  logic [  SpanSumW-1:0]               placed;
  logic [SpanChunks-1:0][SpanChunkW:0] chunk_sum;

  always_comb begin
    placed    = '0;
    chunk_sum = '0;
    if (bacc_sum_term_valid) begin
      placed = {{(SpanSumW - TERM_W) {bacc_sum_term[TERM_W-1]}}, bacc_sum_term} << bacc_sum_term_shift;
      for (int chunk = 0; chunk < SpanChunks; chunk++) begin
        chunk_sum[chunk] = {1'b0, placed[chunk*SpanChunkW+:SpanChunkW]};
        if (!bacc_sum_term_first) begin
          chunk_sum[chunk] = chunk_sum[chunk] + {1'b0, sum_bacc_chunk_q[chunk]};
          if (chunk > 0) begin
            chunk_sum[chunk] = chunk_sum[chunk] + (SpanChunkW + 1)'(sum_bacc_carry_q[chunk-1]);
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (bacc_sum_term_valid) begin
      for (int chunk = 0; chunk < SpanChunks; chunk++) begin
        sum_bacc_chunk_q[chunk] <= chunk_sum[chunk][SpanChunkW-1:0];
      end
      for (int chunk = 0; chunk < SpanChunks - 1; chunk++) begin
        sum_bacc_carry_q[chunk] <= chunk_sum[chunk][SpanChunkW];
      end
    end
  end

endmodule
