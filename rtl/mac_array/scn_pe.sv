// ============================================================================
// scn_pe.sv
// Output-stationary PE with active and shadow accumulators
// ============================================================================

module scn_pe
  import scn_pkg::*;
  import scn_mac_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Operands from the west and north, forwarded east and south
    input  scn_a_lane_t west_pe_a,
    input  scn_b_lane_t north_pe_b,
    output scn_a_lane_t pe_east_a,
    output scn_b_lane_t pe_south_b,

    // Shadow chain
    input  logic        arr_pe_shift,
    input  logic [31:0] north_pe_shadow,
    output logic [31:0] pe_south_shadow,

    // Shared span path of the group
    output logic             pe_path_span_valid,
    output scn_span_t        pe_path_span,
    output logic             pe_path_tag_valid,
    output logic      [31:0] pe_path_acc,
    input  logic             path_pe_acc_valid,
    input  logic      [31:0] path_pe_acc,
    input  logic             path_pe_exchange
);

  // ----------------------------------------------------------------------------
  // Operand registers
  // ----------------------------------------------------------------------------

  // Lane control is reset. The payload is loaded only with a valid operand.
  scn_a_lane_t a_payload_q;
  scn_b_lane_t b_payload_q;
  scn_a_lane_t a_q;
  scn_b_lane_t b_q;
  logic        a_valid_q;
  logic        a_span_start_q;
  logic        a_half_start_q;
  logic        a_boundary_q;
  logic        a_restore_q;
  logic        b_valid_q;
  logic        b_span_start_q;
  logic        b_half_start_q;
  logic        b_boundary_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_valid_q      <= 1'b0;
      a_span_start_q <= 1'b0;
      a_half_start_q <= 1'b0;
      a_boundary_q   <= 1'b0;
      a_restore_q    <= 1'b0;
      b_valid_q      <= 1'b0;
      b_span_start_q <= 1'b0;
      b_half_start_q <= 1'b0;
      b_boundary_q   <= 1'b0;
    end else begin
      a_valid_q      <= west_pe_a.valid;
      a_span_start_q <= west_pe_a.span_start;
      a_half_start_q <= west_pe_a.half_start;
      a_boundary_q   <= west_pe_a.boundary;
      a_restore_q    <= west_pe_a.restore;
      b_valid_q      <= north_pe_b.valid;
      b_span_start_q <= north_pe_b.span_start;
      b_half_start_q <= north_pe_b.half_start;
      b_boundary_q   <= north_pe_b.boundary;
    end
  end

  always_ff @(posedge clk) begin
    if (west_pe_a.valid) begin
      a_payload_q <= west_pe_a;
    end
    if (north_pe_b.valid) begin
      b_payload_q <= north_pe_b;
    end
  end

  always_comb begin
    a_q            = a_payload_q;
    a_q.valid      = a_valid_q;
    a_q.span_start = a_span_start_q;
    a_q.half_start = a_half_start_q;
    a_q.boundary   = a_boundary_q;
    a_q.restore    = a_restore_q;
    b_q            = b_payload_q;
    b_q.valid      = b_valid_q;
    b_q.span_start = b_span_start_q;
    b_q.half_start = b_half_start_q;
    b_q.boundary   = b_boundary_q;
  end

  assign pe_east_a  = a_q;
  assign pe_south_b = b_q;

  // ----------------------------------------------------------------------------
  // Block accumulator
  // ----------------------------------------------------------------------------

  logic [31:0] active_q;
  logic [31:0] shadow_q;
  logic        bacc_pe_acc_valid;
  logic [31:0] bacc_pe_acc;
  logic        bacc_pe_exchange;
  logic        bacc_pe_restore;
  logic [31:0] bacc_pe_final;

  scn_block_acc u_block_acc (
      .clk                 (clk),
      .rst_n               (rst_n),
      .pe_bacc_a_p1        (a_q),
      .pe_bacc_b_p1        (b_q),
      .pe_bacc_acc         (active_q),
      .bacc_path_span_valid(pe_path_span_valid),
      .bacc_path_span      (pe_path_span),
      .bacc_path_tag_valid (pe_path_tag_valid),
      .path_bacc_acc_valid (path_pe_acc_valid),
      .path_bacc_acc       (path_pe_acc),
      .path_bacc_exchange  (path_pe_exchange),
      .bacc_pe_acc_valid   (bacc_pe_acc_valid),
      .bacc_pe_acc         (bacc_pe_acc),
      .bacc_pe_exchange    (bacc_pe_exchange),
      .bacc_pe_restore     (bacc_pe_restore),
      .bacc_pe_final       (bacc_pe_final)
  );

  assign pe_path_acc = active_q;

  // ----------------------------------------------------------------------------
  // Active and shadow accumulators
  // ----------------------------------------------------------------------------

  // The exchange and the chain shift never meet in one cycle, because the
  // array starts a pass only after every PE has exchanged.
  always_ff @(posedge clk) begin
    if (bacc_pe_exchange) begin
      active_q <= bacc_pe_restore ? shadow_q : '0;
    end else if (bacc_pe_acc_valid) begin
      active_q <= bacc_pe_acc;
    end
  end

  always_ff @(posedge clk) begin
    if (bacc_pe_exchange) begin
      shadow_q <= bacc_pe_final;
    end else if (arr_pe_shift) begin
      shadow_q <= north_pe_shadow;
    end
  end

  assign pe_south_shadow = shadow_q;

endmodule
