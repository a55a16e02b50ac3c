// ============================================================================
// scn_dma_wfault.sv
// Window fault pick, report and context halt
// ============================================================================

module scn_dma_wfault
  import scn_pkg::*;
  import scn_dma_pkg::*;
#(
    parameter int unsigned NUM_CTX = NumCtx
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic       [NUM_CTX-1:0]               fault_all_stop,
    input  logic       [NUM_CTX-1:0]               fault_all_clear,
    input  logic       [NUM_CTX-1:0]               head_valid,
    input  logic       [NUM_CTX-1:0]               head_window_ok,
    input  logic       [NUM_CTX-1:0][RingIdxW-1:0] head_desc_idx,
    input  logic       [NUM_CTX-1:0][MemAddrW-1:0] head_mem_addr,
    input  logic       [NUM_CTX-1:0]               fetch_pending,
    input  logic       [NUM_CTX-1:0]               fetch_window_ok,
    input  logic       [NUM_CTX-1:0][MemAddrW-1:0] fetch_addr,
    input  logic       [NUM_CTX-1:0][RingIdxW-1:0] fetch_desc_idx,
    input  logic                                   window_fault_ready,
    output logic                                   window_fault_valid,
    output scn_fault_t                             window_fault,
    output logic       [NUM_CTX-1:0]               fetch_fault,
    output logic       [NUM_CTX-1:0]               burst_fault,
    output logic       [NUM_CTX-1:0]               halted
);

  // --------------------------------------------------------------------------
  // Pick
  // --------------------------------------------------------------------------
  logic                     window_fault_valid_q;
  scn_fault_t               window_fault_q;
  logic                     window_fault_take;
  logic       [NUM_CTX-1:0] burst_window_bad;
  logic       [NUM_CTX-1:0] fetch_window_bad;
  logic       [NUM_CTX-1:0] fault_pick;
  logic       [NUM_CTX-1:0] halted_q;
  logic                     fault_pick_fetch;
  logic       [   CtxW-1:0] fault_pick_ctx;

  always_comb begin
    for (int c = 0; c < int'(NUM_CTX); c++) begin
      burst_window_bad[c] = head_valid[c] & ~head_window_ok[c] & ~fault_all_stop[c] & ~halted_q[c];
      fetch_window_bad[c] = fetch_pending[c] & ~fetch_window_ok[c] & ~fault_all_stop[c] &
                            ~halted_q[c];
    end
  end

  // One window fault per cycle, lowest context first
  always_comb begin
    fault_pick       = '0;
    fault_pick_fetch = 1'b0;
    fault_pick_ctx   = '0;
    for (int c = int'(NUM_CTX) - 1; c >= 0; c--) begin
      if (burst_window_bad[c] | fetch_window_bad[c]) begin
        fault_pick       = '0;
        fault_pick[c]    = 1'b1;
        fault_pick_fetch = fetch_window_bad[c];
        fault_pick_ctx   = CtxW'(c);
      end
    end
  end

  assign window_fault_take = (|fault_pick) & (~window_fault_valid_q | window_fault_ready);
  assign fetch_fault = (window_fault_take & fault_pick_fetch) ? fault_pick : '0;
  assign burst_fault = (window_fault_take & ~fault_pick_fetch) ? fault_pick : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_fault_valid_q <= 1'b0;
    end else if (window_fault_take) begin
      window_fault_valid_q <= 1'b1;
    end else if (window_fault_ready) begin
      window_fault_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (window_fault_take) begin
      window_fault_q.ctx <= fault_pick_ctx;
      window_fault_q.cause <= FAULT_WINDOW;
      window_fault_q.unit <= UNIT_DMA;
      window_fault_q.desc_idx <= fault_pick_fetch ? fetch_desc_idx[fault_pick_ctx] :
                                                    head_desc_idx[fault_pick_ctx];
      window_fault_q.addr     <= fault_pick_fetch ? fetch_addr[fault_pick_ctx] :
                                                    head_mem_addr[fault_pick_ctx];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      halted_q <= '0;
    end else begin
      for (int c = 0; c < int'(NUM_CTX); c++) begin
        if (fault_all_clear[c]) begin
          halted_q[c] <= 1'b0;
        end else if (fault_pick[c] & window_fault_take) begin
          halted_q[c] <= 1'b1;
        end
      end
    end
  end

  assign window_fault_valid = window_fault_valid_q;
  assign window_fault       = window_fault_q;
  assign halted             = halted_q;

endmodule
