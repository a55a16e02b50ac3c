// ============================================================================
// scn_vec_reduce.sv
// Pairwise lane tree over eight four-lane chunks
// ============================================================================

module scn_vec_reduce
  import scn_pkg::*;
#(
    parameter bit MAXIMUM = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic reduce_enable,

    // Chunk k holds lanes 4k to 4k+3, and the eight chunks of a row arrive on
    // consecutive enabled cycles
    input logic                  reduce_chunk_valid_s0,
    input logic [2:0]            reduce_chunk_index_s0,
    input logic [3:0][Fp32W-1:0] reduce_chunk_s0,

    // Row result, ResultLatency enabled cycles after chunk 0
    output logic             reduce_result_valid,
    output logic [Fp32W-1:0] reduce_result
);

  // The enable comes a cycle early. This module keeps its own copy and
  // hands the early one on.
  logic enable_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= 1'b1;
    end else begin
      enable_q <= reduce_enable;
    end
  end

  localparam int unsigned NodeLatency = MAXIMUM ? 1 : 5;

  typedef struct packed {
    logic       valid;
    logic [2:0] index;
  } node_tag_t;

  // ----------------------------------------------------------------------------
  // Nodes
  // ----------------------------------------------------------------------------

  localparam int unsigned Nodes = 6;

  logic      [Nodes-1:0][    Fp32W-1:0] node_a;
  logic      [Nodes-1:0][    Fp32W-1:0] node_b;
  logic      [Nodes-1:0][    Fp32W-1:0] node_y;
  node_tag_t [Nodes-1:0]                node_tag_in;
  node_tag_t [Nodes-1:0][NodeLatency:1] node_tag_q;

  for (genvar node = 0; node < Nodes; node++) begin : g_node
    if (MAXIMUM) begin : g_max
      scn_vec_fmax #(
          .AHEAD(1'b1)
      ) u_fmax (
          .clk           (clk),
          .rst_n         (rst_n),
          .fmax_enable   (reduce_enable),
          .fmax_a_s0     (node_a[node]),
          .fmax_b_s0     (node_b[node]),
          .fmax_result_s1(node_y[node])
      );
    end else begin : g_sum
      scn_vec_fadd #(
          .AHEAD(1'b1)
      ) u_fadd (
          .clk           (clk),
          .rst_n         (rst_n),
          .fadd_enable   (reduce_enable),
          .fadd_a_s0     (node_a[node]),
          .fadd_b_s0     (node_b[node]),
          .fadd_result_s5(node_y[node])
      );
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        node_tag_q[node] <= '0;
      end else if (enable_q) begin
        node_tag_q[node][1] <= node_tag_in[node];
        for (int stage = 2; stage <= NodeLatency; stage++) begin
          node_tag_q[node][stage] <= node_tag_q[node][stage-1];
        end
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Levels 1 and 2 within a chunk
  // ----------------------------------------------------------------------------

  node_tag_t chunk_tag;
  node_tag_t pair_tag;
  node_tag_t quad_tag;

  assign chunk_tag.valid = reduce_chunk_valid_s0;
  assign chunk_tag.index = reduce_chunk_index_s0;
  assign pair_tag        = node_tag_q[0][NodeLatency];
  assign quad_tag        = node_tag_q[2][NodeLatency];

  assign node_a[0]       = reduce_chunk_s0[0];
  assign node_b[0]       = reduce_chunk_s0[1];
  assign node_a[1]       = reduce_chunk_s0[2];
  assign node_b[1]       = reduce_chunk_s0[3];
  assign node_tag_in[0]  = chunk_tag;
  assign node_tag_in[1]  = chunk_tag;

  assign node_a[2]       = node_y[0];
  assign node_b[2]       = node_y[1];
  assign node_tag_in[2]  = pair_tag;

  // ----------------------------------------------------------------------------
  // Levels 3 to 5 across chunks
  // ----------------------------------------------------------------------------

  // Each level keeps its even (lower-lane) input until the odd one arrives on
  // a later cycle
  logic      [Fp32W-1:0] hold_3_q;
  logic      [Fp32W-1:0] hold_4_q;
  logic      [Fp32W-1:0] hold_5_q;
  node_tag_t             level_3_tag;
  node_tag_t             level_4_tag;
  // The last level has a single node, so its index is not read
  /* verilator lint_off UNUSEDSIGNAL */
  node_tag_t             level_5_tag;
  /* verilator lint_on UNUSEDSIGNAL */

  assign level_3_tag = node_tag_q[3][NodeLatency];
  assign level_4_tag = node_tag_q[4][NodeLatency];
  assign level_5_tag = node_tag_q[5][NodeLatency];

  always_ff @(posedge clk) begin
    if (enable_q) begin
      if (quad_tag.valid && !quad_tag.index[0]) begin
        hold_3_q <= node_y[2];
      end
      if (level_3_tag.valid && !level_3_tag.index[0]) begin
        hold_4_q <= node_y[3];
      end
      if (level_4_tag.valid && !level_4_tag.index[0]) begin
        hold_5_q <= node_y[4];
      end
    end
  end

  assign node_a[3]            = hold_3_q;
  assign node_b[3]            = node_y[2];
  assign node_tag_in[3].valid = quad_tag.valid && quad_tag.index[0];
  assign node_tag_in[3].index = {1'b0, quad_tag.index[2:1]};

  assign node_a[4]            = hold_4_q;
  assign node_b[4]            = node_y[3];
  assign node_tag_in[4].valid = level_3_tag.valid && level_3_tag.index[0];
  assign node_tag_in[4].index = {1'b0, level_3_tag.index[2:1]};

  assign node_a[5]            = hold_5_q;
  assign node_b[5]            = node_y[4];
  assign node_tag_in[5].valid = level_4_tag.valid && level_4_tag.index[0];
  assign node_tag_in[5].index = {1'b0, level_4_tag.index[2:1]};

  assign reduce_result_valid  = level_5_tag.valid;
  assign reduce_result        = node_y[5];

endmodule
