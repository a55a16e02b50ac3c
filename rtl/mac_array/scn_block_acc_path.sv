// ============================================================================
// scn_block_acc_path.sv
// Span path shared by the PEs of a group
// ============================================================================

module scn_block_acc_path
  import scn_mac_pkg::*;
#(
    parameter  int unsigned GROUP = PeGroup,
    localparam int unsigned IdW   = (GROUP > 1) ? $clog2(GROUP) : 1
) (
    input logic clk,
    input logic rst_n,

    // Closed spans and boundaries of the PEs, at most one of each per cycle
    input logic      [GROUP-1:0] bacc_path_span_valid,
    input scn_span_t [GROUP-1:0] bacc_path_span,
    input logic      [GROUP-1:0] bacc_path_tag_valid,

    // Active accumulators of the PEs
    input logic [GROUP-1:0][31:0] pe_path_acc,

    // Accumulator update and exchange of one PE
    output logic [GROUP-1:0] path_bacc_acc_valid,
    output logic [     31:0] path_bacc_acc,
    output logic [GROUP-1:0] path_bacc_exchange
);

  // ----------------------------------------------------------------------------
  // Input select
  // ----------------------------------------------------------------------------

  // The skew gives PE j every wavefront j cycles after PE 0, and spans and
  // boundaries of one PE come at least eight cycles apart, so the valids
  // are one-hot and an OR of the gated inputs selects.
  logic                span_valid;
  scn_span_t           span;
  logic      [IdW-1:0] span_id;
  logic                tag_valid;
  logic      [IdW-1:0] tag_id;

  always_comb begin
    span_valid = |bacc_path_span_valid;
    tag_valid  = |bacc_path_tag_valid;
    span       = '0;
    span_id    = '0;
    tag_id     = '0;
    for (int pe = 0; pe < GROUP; pe++) begin
      if (bacc_path_span_valid[pe]) begin
        span    = span | bacc_path_span[pe];
        span_id = span_id | IdW'(pe);
      end
      if (bacc_path_tag_valid[pe]) begin
        tag_id = tag_id | IdW'(pe);
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Carry resolve and normalization
  // ----------------------------------------------------------------------------

  logic                       norm_valid;
  logic        [     IdW-1:0] norm_id;
  logic                       norm_sign;
  logic                       norm_zero;
  logic        [SpanSumW-1:0] norm_sig;
  logic signed [SpanExpW-1:0] norm_exp;
  logic                       norm_nan;
  logic                       norm_inf;
  logic                       norm_inf_sign;
  logic                       norm_tag_valid;
  logic        [     IdW-1:0] norm_tag_id;

  scn_block_acc_norm #(
      .ID_W(IdW)
  ) u_norm (
      .clk                 (clk),
      .rst_n               (rst_n),
      .path_norm_span_valid(span_valid),
      .path_norm_span      (span),
      .path_norm_span_id   (span_id),
      .path_norm_tag_valid (tag_valid),
      .path_norm_tag_id    (tag_id),
      .norm_add_valid      (norm_valid),
      .norm_add_id         (norm_id),
      .norm_add_sign       (norm_sign),
      .norm_add_zero       (norm_zero),
      .norm_add_sig        (norm_sig),
      .norm_add_exp        (norm_exp),
      .norm_add_nan        (norm_nan),
      .norm_add_inf        (norm_inf),
      .norm_add_inf_sign   (norm_inf_sign),
      .norm_add_tag_valid  (norm_tag_valid),
      .norm_add_tag_id     (norm_tag_id)
  );

  // ----------------------------------------------------------------------------
  // Scale and add
  // ----------------------------------------------------------------------------

  logic           add_valid;
  logic [IdW-1:0] add_id;
  logic           add_tag_valid;
  logic [IdW-1:0] add_tag_id;

  scn_block_acc_add #(
      .SIG_W(SpanSumW),
      .TAG_W(IdW),
      .ID_W (IdW),
      .EXP_W(SpanExpW)
  ) u_add (
      .clk                 (clk),
      .rst_n               (rst_n),
      .norm_add_valid_a    (norm_valid),
      .norm_add_id_a       (norm_id),
      .norm_add_sign_a     (norm_sign),
      .norm_add_zero_a     (norm_zero),
      .norm_add_sig_a      (norm_sig),
      .norm_add_exp_a      (norm_exp),
      .norm_add_nan_a      (norm_nan),
      .norm_add_inf_a      (norm_inf),
      .norm_add_inf_sign_a (norm_inf_sign),
      .norm_add_tag_valid_a(norm_tag_valid),
      .norm_add_tag_a      (norm_tag_id),
      .pe_add_acc          (pe_path_acc[norm_id]),
      .add_pe_acc_valid_r  (add_valid),
      .add_pe_id_r         (add_id),
      .add_pe_acc_r        (path_bacc_acc),
      .add_pe_tag_valid_r  (add_tag_valid),
      .add_pe_tag_r        (add_tag_id)
  );

  // ----------------------------------------------------------------------------
  // Return to the PEs
  // ----------------------------------------------------------------------------

  for (genvar pe = 0; pe < GROUP; pe++) begin : g_return
    assign path_bacc_acc_valid[pe] = add_valid && (add_id == IdW'(pe));
    assign path_bacc_exchange[pe]  = add_tag_valid && (add_tag_id == IdW'(pe));
  end

endmodule
