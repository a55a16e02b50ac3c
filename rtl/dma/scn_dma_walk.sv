// ============================================================================
// scn_dma_walk.sv
// Per-context 3-D address walk and burst queue
// ============================================================================

module scn_dma_walk
  import scn_pkg::*;
  import scn_dma_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            start_valid,
    input  scn_dma_cmd_t                    start_job,
    input  logic                            start_slot,
    input  logic                            stop,
    input  scn_window_t    [NumWindows-1:0] window,
    output logic                            idle,
    output logic                            busy,
    output logic                            head_valid,
    output scn_dma_burst_t                  head,
    input  logic                            head_pop,
    output logic                            push_valid,
    output logic           [   DmaJobW-1:0] push_job,
    output logic                            gen_end_valid,
    output logic           [   DmaJobW-1:0] gen_end_job
);

  localparam int unsigned RowBytesW = 20;
  localparam int unsigned DimCountW = 16;
  localparam logic [BurstLenW-1:0] ChunkLen = BurstLenW'(ChunkBytes);

  typedef enum logic [1:0] {
    NEXT_LOW  = 2'd0,
    NEXT_HIGH = 2'd1,
    NEXT_DONE = 2'd2
  } next_step_e;

  typedef struct packed {
    logic                 store;
    logic [DmaJobW-1:0]   job;
    logic [RingIdxW-1:0]  desc_idx;
    logic [MemAddrW-1:0]  mem_addr;
    logic [BurstLenW-1:0] len;
    logic [SpadAddrW-1:0] spad_addr;
    logic                 row_end;
    logic                 head_seam;
    logic                 tail_seam;
    logic                 last;
  } raw_burst_t;

  // --------------------------------------------------------------------------
  // Job registers
  // --------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */
  scn_dma_cmd_t               job_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [DmaJobW-1:0] job_id_q;
  logic                       run_q;
  logic                       empty_q;
  logic                       start_empty;

  assign start_empty = (start_job.row_bytes == '0) | (start_job.rows == '0) |
                       (start_job.planes == '0);

  always_ff @(posedge clk) begin
    if (start_valid) begin
      job_q    <= start_job;
      job_id_q <= {start_job.ctx, start_slot};
    end
  end

  // --------------------------------------------------------------------------
  // Walk state
  // --------------------------------------------------------------------------
  logic       [ MemAddrW-1:0] cur_mem_q;
  logic       [SpadAddrW-1:0] cur_spad_q;
  logic       [RowBytesW-1:0] row_left_q;
  logic       [DimCountW-1:0] rows_left_q;
  logic       [DimCountW-1:0] planes_left_q;
  logic       [ MemAddrW-1:0] row_mem_q;
  logic       [SpadAddrW-1:0] row_spad_q;
  logic       [ MemAddrW-1:0] plane_mem_q;
  logic       [SpadAddrW-1:0] plane_spad_q;
  logic       [ MemAddrW-1:0] next_row_mem_q;
  logic       [SpadAddrW-1:0] next_row_spad_q;
  logic       [ MemAddrW-1:0] next_plane_mem_q;
  logic       [SpadAddrW-1:0] next_plane_spad_q;
  logic                       next_row_carry_q;
  logic                       next_plane_carry_q;
  next_step_e                 next_step_q;

  logic       [BurstLenW-1:0] to_boundary;
  logic                       row_end_now;
  logic       [BurstLenW-1:0] burst_len;
  logic                       last_row;
  logic                       last_plane;
  logic                       job_end_now;
  logic                       need_next;
  logic                       emit;
  logic                       raw_valid_q;
  logic                       raw_move;
  logic                       abort;
  raw_burst_t                 raw_q;
  logic       [          3:0] tail_phase;

  assign to_boundary = ChunkLen - BurstLenW'(cur_mem_q[9:0]);
  assign row_end_now = (row_left_q <= RowBytesW'(to_boundary));
  assign burst_len = row_end_now ? row_left_q[BurstLenW-1:0] : to_boundary;
  assign last_row = (rows_left_q == DimCountW'(1));
  assign last_plane = (planes_left_q == DimCountW'(1));
  assign job_end_now = row_end_now & last_row & last_plane;
  assign need_next = row_end_now & ~job_end_now;
  assign emit        = run_q & ~stop & (~raw_valid_q | raw_move) &
                       (~need_next | (next_step_q == NEXT_DONE));
  assign abort = stop & (run_q | raw_valid_q);
  assign tail_phase = cur_spad_q[3:0] + burst_len[3:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q   <= 1'b0;
      empty_q <= 1'b0;
    end else begin
      empty_q <= start_valid & start_empty;
      if (start_valid) begin
        run_q <= ~start_empty;
      end else if (abort | (emit & job_end_now)) begin
        run_q <= 1'b0;
      end
    end
  end

  // Row and plane counters
  always_ff @(posedge clk) begin
    if (start_valid) begin
      rows_left_q   <= start_job.rows;
      planes_left_q <= start_job.planes;
    end else if (emit & need_next) begin
      rows_left_q <= last_row ? job_q.rows : rows_left_q - DimCountW'(1);
      if (last_row) begin
        planes_left_q <= planes_left_q - DimCountW'(1);
      end
    end
  end

  // Current position
  always_ff @(posedge clk) begin
    if (start_valid) begin
      cur_mem_q    <= start_job.mem_addr;
      cur_spad_q   <= start_job.spad_addr;
      row_left_q   <= start_job.row_bytes;
      row_mem_q    <= start_job.mem_addr;
      row_spad_q   <= start_job.spad_addr;
      plane_mem_q  <= start_job.mem_addr;
      plane_spad_q <= start_job.spad_addr;
    end else if (emit & ~row_end_now) begin
      cur_mem_q  <= cur_mem_q + MemAddrW'(burst_len);
      cur_spad_q <= cur_spad_q + SpadAddrW'(burst_len);
      row_left_q <= row_left_q - RowBytesW'(burst_len);
    end else if (emit & need_next & last_row) begin
      cur_mem_q    <= next_plane_mem_q;
      cur_spad_q   <= next_plane_spad_q;
      row_left_q   <= job_q.row_bytes;
      row_mem_q    <= next_plane_mem_q;
      row_spad_q   <= next_plane_spad_q;
      plane_mem_q  <= next_plane_mem_q;
      plane_spad_q <= next_plane_spad_q;
    end else if (emit & need_next) begin
      cur_mem_q  <= next_row_mem_q;
      cur_spad_q <= next_row_spad_q;
      row_left_q <= job_q.row_bytes;
      row_mem_q  <= next_row_mem_q;
      row_spad_q <= next_row_spad_q;
    end
  end

  // --------------------------------------------------------------------------
  // Next row and plane bases
  // --------------------------------------------------------------------------
  // The 48-bit base plus 32-bit stride is split over two cycles to keep one
  // 32-bit add per stage. A row that ends before both halves are ready waits.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_step_q <= NEXT_LOW;
    end else if (start_valid | (emit & need_next)) begin
      next_step_q <= NEXT_LOW;
    end else if (run_q & (next_step_q == NEXT_LOW)) begin
      next_step_q <= NEXT_HIGH;
    end else if (run_q & (next_step_q == NEXT_HIGH)) begin
      next_step_q <= NEXT_DONE;
    end
  end

  always_ff @(posedge clk) begin
    if (run_q & (next_step_q == NEXT_LOW)) begin
      {next_row_carry_q, next_row_mem_q[31:0]} <= {1'b0, row_mem_q[31:0]} +
                                                  {1'b0, job_q.mem_row_stride};
      {next_plane_carry_q, next_plane_mem_q[31:0]} <= {1'b0, plane_mem_q[31:0]} +
                                                      {1'b0, job_q.mem_plane_stride};
      next_row_spad_q <= row_spad_q + job_q.spad_row_stride;
      next_plane_spad_q <= plane_spad_q + job_q.spad_plane_stride;
    end
  end

  always_ff @(posedge clk) begin
    if (run_q & (next_step_q == NEXT_HIGH)) begin
      next_row_mem_q[MemAddrW-1:32] <= row_mem_q[MemAddrW-1:32] +
                                       (MemAddrW - 32)'(next_row_carry_q);
      next_plane_mem_q[MemAddrW-1:32] <= plane_mem_q[MemAddrW-1:32] +
                                         (MemAddrW - 32)'(next_plane_carry_q);
    end
  end

  // --------------------------------------------------------------------------
  // Raw burst register
  // --------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      raw_valid_q <= 1'b0;
    end else if (stop) begin
      raw_valid_q <= 1'b0;
    end else if (emit | raw_move) begin
      raw_valid_q <= emit;
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      raw_q.store     <= job_q.store;
      raw_q.job       <= job_id_q;
      raw_q.desc_idx  <= job_q.desc_idx;
      raw_q.mem_addr  <= cur_mem_q;
      raw_q.len       <= burst_len;
      raw_q.spad_addr <= cur_spad_q;
      raw_q.row_end   <= row_end_now;
      raw_q.head_seam <= (cur_spad_q[3:0] != 4'd0);
      raw_q.tail_seam <= ~row_end_now & (tail_phase != 4'd0);
      raw_q.last      <= job_end_now;
    end
  end

  // --------------------------------------------------------------------------
  // Burst fields and window check
  // --------------------------------------------------------------------------
  scn_dma_burst_t                  derived;
  logic           [   BurstLenW:0] beat_span;
  logic           [     PageW-1:0] raw_page;
  logic           [NumWindows-1:0] window_hit;

  assign beat_span = (BurstLenW + 1)'(raw_q.mem_addr[BeatOffW-1:0]) + (BurstLenW + 1)'(raw_q.len);
  assign raw_page  = raw_q.mem_addr[MemAddrW-1:12];

  always_comb begin
    for (int w = 0; w < int'(NumWindows); w++) begin
      window_hit[w] = (raw_q.store ? window[w].write_en : window[w].read_en) &
                      (raw_page >= window[w].base_page) &
                      (raw_page <= window[w].limit_page);
    end
  end

  always_comb begin
    derived = '0;
    derived.store = raw_q.store;
    derived.job = raw_q.job;
    derived.desc_idx = raw_q.desc_idx;
    derived.mem_addr = raw_q.mem_addr;
    derived.len = raw_q.len;
    derived.spad_addr = raw_q.spad_addr;
    derived.beat_base = raw_q.spad_addr - SpadAddrW'(raw_q.mem_addr[BeatOffW-1:0]);
    derived.row_end = raw_q.row_end;
    derived.head_seam = raw_q.head_seam;
    derived.tail_seam = raw_q.tail_seam;
    derived.beats        = BeatCountW'(beat_span[BurstLenW:BeatOffW]) +
                           BeatCountW'(beat_span[BeatOffW-1:0] != '0);
    derived.first_offset = raw_q.mem_addr[BeatOffW-1:0];
    derived.last_end     = (beat_span[BeatOffW-1:0] == '0) ? BeatEndW'(64) :
                                                             BeatEndW'(beat_span[BeatOffW-1:0]);
    derived.window_ok = |window_hit;
  end

  // --------------------------------------------------------------------------
  // Burst queue
  // --------------------------------------------------------------------------
  logic fifo_in_ready;
  logic fifo_out_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0] fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */
  logic fifo_almost_full;
  /* verilator lint_on UNUSEDSIGNAL */

  assign raw_move = raw_valid_q & fifo_in_ready & ~stop;

  scn_fifo #(
      .WIDTH($bits(scn_dma_burst_t)),
      .DEPTH(2)
  ) u_burst_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (raw_move),
      .in_ready   (fifo_in_ready),
      .in_data    (derived),
      .out_valid  (fifo_out_valid),
      .out_ready  (head_pop),
      .out_data   (head),
      .count      (fifo_count),
      .almost_full(fifo_almost_full)
  );

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  assign head_valid    = fifo_out_valid;
  assign idle          = ~run_q & ~raw_valid_q & ~empty_q;
  assign busy          = run_q | raw_valid_q | empty_q | fifo_out_valid;
  assign push_valid    = raw_move;
  assign push_job      = raw_q.job;
  assign gen_end_valid = (raw_move & raw_q.last) | abort | empty_q;
  assign gen_end_job   = job_id_q;

endmodule
