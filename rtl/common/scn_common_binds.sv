// ============================================================================
// scn_common_binds.sv
// Checker binds for the common blocks
// ============================================================================

bind scn_fifo scn_fifo_chk #(
    .WIDTH      (WIDTH),
    .DEPTH      (DEPTH),
    .AFULL_LEVEL(AFULL_LEVEL)
) u_scn_fifo_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid   (in_valid),
    .in_ready   (in_ready),
    .in_data    (in_data),
    .out_valid  (out_valid),
    .out_ready  (out_ready),
    .out_data   (out_data),
    .count      (count),
    .almost_full(almost_full)
);

bind scn_skid scn_skid_chk #(
    .WIDTH(WIDTH)
) u_scn_skid_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data)
);

bind scn_rr_arb scn_rr_arb_chk #(
    .N(N)
) u_scn_rr_arb_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .req         (req),
    .grant_accept(grant_accept),
    .grant       (grant),
    .grant_index (grant_index),
    .grant_valid (grant_valid)
);

bind scn_prio_rr_arb scn_prio_rr_arb_chk #(
    .N(N)
) u_scn_prio_rr_arb_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .req         (req),
    .req_high    (req_high),
    .grant_accept(grant_accept),
    .grant       (grant),
    .grant_index (grant_index),
    .grant_valid (grant_valid)
);

bind scn_sram_sp scn_sram_sp_chk #(
    .WORDS(WORDS),
    .WIDTH(WIDTH)
) u_scn_sram_sp_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .ce   (ce),
    .we   (we),
    .addr (addr),
    .wdata(wdata),
    .rdata(rdata)
);

bind scn_rst_sync scn_rst_sync_chk #(
    .STAGES(STAGES)
) u_scn_rst_sync_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .rst_sync_n(rst_sync_n)
);
