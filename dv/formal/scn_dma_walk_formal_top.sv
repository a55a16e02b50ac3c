// ============================================================================
// scn_dma_walk_formal_top.sv
// Window check proof harness for one context walker
// ============================================================================

module scn_dma_walk_formal_top
  import scn_pkg::*;
  import scn_dma_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          start_valid,
    input scn_dma_cmd_t                  start_job,
    input logic                          start_slot,
    input logic                          stop,
    input scn_window_t  [NumWindows-1:0] window,
    input logic                          head_pop
);

  // ----------------------------------------------------------------------------
  // Start in reset
  // ----------------------------------------------------------------------------

  // The initial value exists only in the proof harness
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // ----------------------------------------------------------------------------
  // Environment
  // ----------------------------------------------------------------------------

  // Windows hold still, and a job starts only on an idle walker
  scn_window_t [NumWindows-1:0] window_q;
  logic                         idle;

  always_ff @(posedge clk) begin
    window_q <= window;
  end

  always_comb begin
    if (started_q) begin
      assume (window == window_q);
    end
    if (!idle || !rst_n) begin
      assume (!start_valid);
    end
  end

  // ----------------------------------------------------------------------------
  // Walker
  // ----------------------------------------------------------------------------

  logic                         busy;
  logic                         head_valid;
  scn_dma_burst_t               head;
  logic                         push_valid;
  logic           [DmaJobW-1:0] push_job;
  logic                         gen_end_valid;
  logic           [DmaJobW-1:0] gen_end_job;

  scn_dma_walk u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .start_valid  (start_valid),
      .start_job    (start_job),
      .start_slot   (start_slot),
      .stop         (stop),
      .window       (window),
      .idle         (idle),
      .busy         (busy),
      .head_valid   (head_valid),
      .head         (head),
      .head_pop     (head_pop && head_valid),
      .push_valid   (push_valid),
      .push_job     (push_job),
      .gen_end_valid(gen_end_valid),
      .gen_end_job  (gen_end_job)
  );

  // ----------------------------------------------------------------------------
  // Reference window check
  // ----------------------------------------------------------------------------

  // Bursts are checked as they enter the queue, which keeps them in order and
  // unchanged. The AXI burst covers whole beats from the aligned start.
  logic                          push;
  scn_dma_burst_t                burst;
  logic           [MemAddrW-1:0] burst_first;
  logic           [MemAddrW-1:0] burst_last;
  logic           [   PageW-1:0] burst_page;
  logic                          burst_one_page;
  logic                          burst_allowed;

  assign push           = u_dut.raw_move;
  assign burst          = u_dut.derived;
  assign burst_first    = {burst.mem_addr[MemAddrW-1:BeatOffW], BeatOffW'(0)};
  assign burst_last     = burst_first + MemAddrW'({burst.beats, 6'd0}) - MemAddrW'(1);
  assign burst_page     = burst_first[MemAddrW-1:12];
  assign burst_one_page = (burst_last[MemAddrW-1:12] == burst_page);

  always_comb begin
    burst_allowed = 1'b0;
    for (int w = 0; w < int'(NumWindows); w++) begin
      burst_allowed = burst_allowed |
          ((burst.store ? window[w].write_en : window[w].read_en) &&
           (burst_page >= window[w].base_page) && (burst_page <= window[w].limit_page));
    end
  end

  // The raw burst never passes a 1 KiB boundary. This invariant lets
  // induction discard unreachable raw bursts.
  logic [BurstLenW:0] raw_end;

  assign raw_end = (BurstLenW + 1)'(u_dut.raw_q.mem_addr[9:0]) + (BurstLenW + 1)'(u_dut.raw_q.len);

  always_ff @(posedge clk) begin
    if (rst_n) begin
      a_run_row :
      assert (!u_dut.run_q || ((u_dut.row_left_q != '0) && (u_dut.job_q.row_bytes != '0)));
      a_raw_chunk :
      assert (!u_dut.raw_valid_q ||
          ((u_dut.raw_q.len != '0) && (raw_end <= (BurstLenW + 1)'(ChunkBytes))));
      a_window_ok : assert (!push || (burst.window_ok == burst_allowed));
      a_one_page : assert (!push || burst_one_page);
      a_beats :
      assert (!push || ((burst.beats != '0) && (burst.beats <= BeatCountW'(MaxBurstBeat))));
      a_bytes_covered :
      assert (!push ||
          ((BurstLenW + 1)'(burst.first_offset) + (BurstLenW + 1)'(burst.len) <=
           (BurstLenW + 1)'({burst.beats, 6'd0})));
    end
  end

endmodule
