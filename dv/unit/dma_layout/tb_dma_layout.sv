// ============================================================================
// tb_dma_layout.sv
// DMA engine testbench at the layout build's parameters
// ============================================================================

// The sizes of the scn_dma, scn_dma_rd and scn_dma_wr entries of
// scripts/flow.sh
module tb_dma_layout;

  localparam int unsigned RespDepth = 4;

  tb_dma #(
      .NUM_CTX   (2),
      .RD_TAGS   (4),
      .WR_TAGS   (2),
      .RESP_DEPTH(RespDepth),
      .TestName  ("dma_layout")
  ) u_tb ();

  initial begin
    if (u_tb.u_dut.u_wr.RESP_DEPTH != RespDepth) begin
      $display("TEST dma_layout FAIL: RESP_DEPTH is %0d", u_tb.u_dut.u_wr.RESP_DEPTH);
      $fatal(1);
    end
  end

endmodule
