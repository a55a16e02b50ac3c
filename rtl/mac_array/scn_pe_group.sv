// ============================================================================
// scn_pe_group.sv
// PEs of an array row around one span path
// ============================================================================

module scn_pe_group
  import scn_pkg::*;
  import scn_mac_pkg::*;
#(
    parameter int unsigned GROUP = PeGroup
) (
    input logic clk,
    input logic rst_n,

    // Operands from the west and north, forwarded east and south
    input  scn_a_lane_t             west_group_a,
    input  scn_b_lane_t [GROUP-1:0] north_group_b,
    output scn_a_lane_t             group_east_a,
    output scn_b_lane_t [GROUP-1:0] group_south_b,

    // Shadow chain
    input  logic                   arr_group_shift,
    input  logic [GROUP-1:0][31:0] north_group_shadow,
    output logic [GROUP-1:0][31:0] group_south_shadow
);

  // ----------------------------------------------------------------------------
  // PEs
  // ----------------------------------------------------------------------------

  scn_a_lane_t                   a_east             [GROUP];
  logic        [GROUP-1:0]       pe_path_span_valid;
  scn_span_t   [GROUP-1:0]       pe_path_span;
  logic        [GROUP-1:0]       pe_path_tag_valid;
  logic        [GROUP-1:0][31:0] pe_path_acc;
  logic        [GROUP-1:0]       path_pe_acc_valid;
  logic        [     31:0]       path_pe_acc;
  logic        [GROUP-1:0]       path_pe_exchange;

  for (genvar pe = 0; pe < GROUP; pe++) begin : g_pe
    scn_a_lane_t west_pe_a;

    if (pe == 0) begin : g_west_edge
      assign west_pe_a = west_group_a;
    end else begin : g_west_pe
      assign west_pe_a = a_east[pe-1];
    end

    scn_pe u_pe (
        .clk               (clk),
        .rst_n             (rst_n),
        .west_pe_a         (west_pe_a),
        .north_pe_b        (north_group_b[pe]),
        .pe_east_a         (a_east[pe]),
        .pe_south_b        (group_south_b[pe]),
        .arr_pe_shift      (arr_group_shift),
        .north_pe_shadow   (north_group_shadow[pe]),
        .pe_south_shadow   (group_south_shadow[pe]),
        .pe_path_span_valid(pe_path_span_valid[pe]),
        .pe_path_span      (pe_path_span[pe]),
        .pe_path_tag_valid (pe_path_tag_valid[pe]),
        .pe_path_acc       (pe_path_acc[pe]),
        .path_pe_acc_valid (path_pe_acc_valid[pe]),
        .path_pe_acc       (path_pe_acc),
        .path_pe_exchange  (path_pe_exchange[pe])
    );
  end

  assign group_east_a = a_east[GROUP-1];

  // ----------------------------------------------------------------------------
  // Shared span path
  // ----------------------------------------------------------------------------

  scn_block_acc_path #(
      .GROUP(GROUP)
  ) u_path (
      .clk                 (clk),
      .rst_n               (rst_n),
      .bacc_path_span_valid(pe_path_span_valid),
      .bacc_path_span      (pe_path_span),
      .bacc_path_tag_valid (pe_path_tag_valid),
      .pe_path_acc         (pe_path_acc),
      .path_bacc_acc_valid (path_pe_acc_valid),
      .path_bacc_acc       (path_pe_acc),
      .path_bacc_exchange  (path_pe_exchange)
  );

endmodule
