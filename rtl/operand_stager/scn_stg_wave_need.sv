// ============================================================================
// scn_stg_wave_need.sv
// Buffer needs of one wavefront position
// ============================================================================

module scn_stg_wave_need
  import scn_pkg::*;
  import scn_stg_pkg::*;
#(
    parameter  int unsigned Rows    = ArrayRows,
    parameter  int unsigned Cols    = ArrayCols,
    localparam int unsigned KnFifos = 4,
    localparam int unsigned CycleW  = StgCycleW
) (
    // The B format and the last cycle are not needs
    /* verilator lint_off UNUSEDSIGNAL */
    input  scn_stg_wave_cfg_t               cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic              [ CycleW-1:0] cycle,
    output logic                            fp4,
    output logic                            word_live,
    output logic                            word_last,
    output logic                            span_start,
    output logic                            half_start,
    output logic                            block_start,
    output logic                            block_live,
    output logic              [        3:0] element_live,
    output logic              [        1:0] kn_pair,
    output logic              [   Rows-1:0] row_live,
    output logic              [   Cols-1:0] col_live,
    output logic              [   Rows-1:0] a_needed,
    output logic              [   Cols-1:0] b_needed,
    output logic              [KnFifos-1:0] kn_needed
);

  // --------------------------------------------------------------------------
  // Position decode
  // --------------------------------------------------------------------------

  logic [       5:0] word_index;
  logic [CycleW-1:0] block_index;
  logic [CycleW+1:0] element_base;
  logic              kn_high_live;

  assign fp4 = (cfg.a_fmt == ELEM_E2M1);
  assign word_index = fp4 ? 6'(cycle >> 3) : 6'(cycle >> 4);
  assign word_last = fp4 ? (cycle[2:0] == 3'd7) : (cycle[3:0] == 4'd15);
  assign word_live = (word_index < cfg.row_words);
  assign span_start = fp4 ? (cycle[2:0] == 3'd0) : (cycle[4:0] == 5'd0);
  assign half_start = (cfg.scale_mode == SCALE_E4M3_16)
                      && (fp4 ? (cycle[1:0] == 2'd0) : (cycle[3:0] == 4'd0));
  assign block_start = (cfg.scale_mode == SCALE_E4M3_16) ? half_start
                       : ((cfg.scale_mode == SCALE_E8M0_32) && span_start);
  assign block_index = (cfg.scale_mode == SCALE_E4M3_16)
                       ? (fp4 ? (cycle >> 2) : (cycle >> 4))
                       : (fp4 ? (cycle >> 3) : (cycle >> 5));
  assign block_live = block_start && (block_index < CycleW'(cfg.scale_blocks));
  assign element_base = fp4 ? {cycle, 2'b00} : {2'b00, cycle};
  assign kn_high_live = (cfg.n_valid > 6'd16);
  assign kn_pair = {cycle[0], 1'b0};

  for (genvar j = 0; j < 4; j++) begin : g_element_live
    assign element_live[j] = ((element_base + (CycleW + 2)'(j)) < (CycleW + 2)'(cfg.k_len))
                             && (fp4 || (j == 0));
  end

  // --------------------------------------------------------------------------
  // Needs
  // --------------------------------------------------------------------------

  for (genvar r = 0; r < Rows; r++) begin : g_a_need
    assign row_live[r] = (6'(r) < cfg.m_valid);
    assign a_needed[r] = row_live[r] && word_live;
  end

  for (genvar n = 0; n < Cols; n++) begin : g_b_need
    assign col_live[n] = (6'(n) < cfg.n_valid);
    assign b_needed[n] = !cfg.b_kn && col_live[n] && word_live;
  end

  for (genvar q = 0; q < KnFifos; q++) begin : g_kn_need
    if (q % 2 == 0) begin : g_low
      assign kn_needed[q] = cfg.b_kn && (fp4 ? element_live[q]
                                        : (element_live[0] && (kn_pair == 2'(q))));
    end else begin : g_high
      assign kn_needed[q] = cfg.b_kn && (fp4 ? element_live[q]
                                        : (element_live[0] && kn_high_live
                                           && (kn_pair == 2'(q - 1))));
    end
  end

endmodule
