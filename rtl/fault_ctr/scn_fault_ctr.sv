// ============================================================================
// scn_fault_ctr.sv
// Context states, fault capture, scrub queue and counters
// ============================================================================

module scn_fault_ctr
  import scn_pkg::*;
  import scn_host_if_pkg::*;
#(
    parameter int unsigned NUM_CTX      = NumCtx,
    parameter int unsigned DRAIN_CYCLES = 4
) (
    input logic clk,
    input logic rst_n,

    // Fault reports
    input logic       cmd_fault_valid,
    input scn_fault_t cmd_fault,
    input logic       sched_fault_valid,
    input scn_fault_t sched_fault,
    input logic       dma_fault_valid,
    input scn_fault_t dma_fault,
    input logic       spad_fault_valid,
    input scn_fault_t spad_fault,

    // Work in flight
    input logic [NUM_CTX-1:0] cmd_fault_busy,
    input logic [NUM_CTX-1:0] dma_fault_busy,
    input logic [NUM_CTX-1:0] spad_fault_busy,
    input logic [NUM_CTX-1:0] stg_fault_busy,
    input logic [NUM_CTX-1:0] arr_fault_busy,
    input logic [NUM_CTX-1:0] vec_fault_busy,
    input logic [NUM_CTX-1:0] quant_fault_busy,

    // Host interface
    input logic [NUM_CTX-1:0]                  host_fault_reset_req,
    input logic [NUM_CTX-1:0]                  host_fault_enable,
    input logic [NUM_CTX-1:0][NumGranules-1:0] host_fault_granule_mask,

    // Scrub
    output logic                   fault_spad_scrub_valid,
    output logic [       CtxW-1:0] fault_spad_scrub_ctx,
    output logic [NumGranules-1:0] fault_spad_scrub_mask,
    input  logic                   spad_fault_scrub_done,

    // Counter events
    input logic [NUM_CTX-1:0] sched_fault_busy_inc,
    input logic [NUM_CTX-1:0] sched_fault_stall_inc,
    input logic               dma_fault_read_bytes_valid,
    input logic [   CtxW-1:0] dma_fault_read_bytes_ctx,
    input logic [        6:0] dma_fault_read_bytes,
    input logic               dma_fault_write_bytes_valid,
    input logic [   CtxW-1:0] dma_fault_write_bytes_ctx,
    input logic [        6:0] dma_fault_write_bytes,

    // Context control
    output logic [NUM_CTX-1:0]             fault_all_stop,
    output logic [NUM_CTX-1:0][EpochW-1:0] fault_all_epoch,
    output logic [NUM_CTX-1:0]             fault_all_clear,

    // Status to the host interface
    output scn_ctx_state_e [NUM_CTX-1:0] fault_host_state,
    output logic           [NUM_CTX-1:0] fault_host_busy,
    output logic           [NUM_CTX-1:0] fault_host_irq,

    // Syndrome and counter reads
    input  logic                  host_fault_rd_valid,
    input  logic [      CtxW-1:0] host_fault_rd_ctx,
    input  logic [FaultWordW-1:0] host_fault_rd_word,
    output logic                  fault_host_rd_valid,
    output logic [ HostDataW-1:0] fault_host_rd_data
);

  localparam int unsigned NumSources = 4;
  localparam int unsigned DrainW = $clog2(DRAIN_CYCLES + 1);
  localparam int unsigned BytesW = 7;

  // ----------------------------------------------------------------------------
  // Fault sources
  // ----------------------------------------------------------------------------

  // Listed in priority order. When several sources report the first fault of
  // a context in one cycle, the lowest index (lowest unit code) is recorded.
  logic       [NumSources-1:0] source_valid;
  scn_fault_t [NumSources-1:0] source_fault;

  assign source_valid = {spad_fault_valid, dma_fault_valid, sched_fault_valid, cmd_fault_valid};
  assign source_fault = {spad_fault, dma_fault, sched_fault, cmd_fault};

  // ----------------------------------------------------------------------------
  // Busy inputs
  // ----------------------------------------------------------------------------

  logic [NUM_CTX-1:0] busy_in_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_in_q <= '0;
    end else begin
      busy_in_q <= cmd_fault_busy | dma_fault_busy | spad_fault_busy | stg_fault_busy
          | arr_fault_busy | vec_fault_busy | quant_fault_busy;
    end
  end

  // ----------------------------------------------------------------------------
  // Enable edges
  // ----------------------------------------------------------------------------

  logic [NUM_CTX-1:0] enable_now;
  logic [NUM_CTX-1:0] enable_q;
  logic [NUM_CTX-1:0] enable_rise;

  assign enable_now  = host_fault_enable;
  assign enable_rise = enable_now & ~enable_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= '0;
    end else begin
      enable_q <= enable_now;
    end
  end

  // ----------------------------------------------------------------------------
  // Scrub queue
  // ----------------------------------------------------------------------------

  logic [    NUM_CTX-1:0] scrub_pending_q;
  logic [    NUM_CTX-1:0] scrub_issue;
  logic [    NUM_CTX-1:0] scrub_finish;
  logic [    NUM_CTX-1:0] scrub_busy;
  logic                   scrub_active_q;
  logic [       CtxW-1:0] scrub_ctx_q;
  logic                   scrub_valid_q;
  logic [NumGranules-1:0] scrub_mask_q;
  logic                   scrub_start;
  logic [       CtxW-1:0] scrub_next_ctx;

  // Lowest pending context goes first
  always_comb begin
    scrub_next_ctx = '0;
    for (int c = NUM_CTX - 1; c >= 0; c--) begin
      if (scrub_pending_q[c]) begin
        scrub_next_ctx = CtxW'(c);
      end
    end
  end

  assign scrub_start = !scrub_active_q && |scrub_pending_q;

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_scrub
    assign scrub_issue[c]  = scrub_start && scrub_next_ctx == CtxW'(c);
    assign scrub_finish[c] = scrub_active_q && spad_fault_scrub_done && scrub_ctx_q == CtxW'(c);
    assign scrub_busy[c]   = scrub_pending_q[c] || (scrub_active_q && scrub_ctx_q == CtxW'(c));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_pending_q <= '0;
    end else if (|enable_rise || scrub_start) begin
      scrub_pending_q <= (scrub_pending_q & ~scrub_issue) | enable_rise;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_active_q <= 1'b0;
    end else if (scrub_start || spad_fault_scrub_done) begin
      scrub_active_q <= scrub_start;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_valid_q <= 1'b0;
    end else begin
      scrub_valid_q <= scrub_start;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_ctx_q  <= '0;
      scrub_mask_q <= '0;
    end else if (scrub_start) begin
      scrub_ctx_q  <= scrub_next_ctx;
      scrub_mask_q <= host_fault_granule_mask[scrub_next_ctx];
    end
  end

  assign fault_spad_scrub_valid = scrub_valid_q;
  assign fault_spad_scrub_ctx   = scrub_ctx_q;
  assign fault_spad_scrub_mask  = scrub_mask_q;

  // ----------------------------------------------------------------------------
  // Per-context state
  // ----------------------------------------------------------------------------

  scn_fault_t [NUM_CTX-1:0] syndrome_all;
  logic       [NUM_CTX-1:0] overflow_all;

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_ctx
    logic           [NumSources-1:0] hit;
    logic                            any_hit;
    logic                            multi_hit;
    scn_fault_t                      first_fault;
    logic                            reset_req;
    logic                            idle;
    logic                            drained;
    logic                            record;
    logic                            complete;
    logic                            enter_resetting;
    scn_ctx_state_e                  state_q;
    scn_ctx_state_e                  state_d;
    logic           [    DrainW-1:0] drain_q;
    logic           [    EpochW-1:0] epoch_q;
    logic                            stop_q;
    logic                            clear_q;
    logic                            irq_q;
    logic                            busy_q;
    logic                            held_q;
    logic                            overflow_q;
    scn_fault_t                      syndrome_q;

    // Fault selection
    for (genvar s = 0; s < NumSources; s++) begin : g_hit
      assign hit[s] = source_valid[s] && source_fault[s].ctx == CtxW'(c);
    end

    assign any_hit   = |hit;
    assign multi_hit = (hit & (hit - NumSources'(1))) != '0;

    always_comb begin
      first_fault = source_fault[NumSources-1];
      for (int s = NumSources - 1; s >= 0; s--) begin
        if (hit[s]) begin
          first_fault = source_fault[s];
        end
      end
    end

    // Drain detection
    assign reset_req       = host_fault_reset_req[c];
    assign idle            = !busy_in_q[c] && !scrub_busy[c];
    assign drained         = idle && drain_q >= DrainW'(DRAIN_CYCLES - 1);

    // A reset request wins over a fault in the same cycle, and a request made
    // while RESETTING starts the drain count again. An enable that rises in
    // the completing cycle holds the reset until its scrub ends.
    assign enter_resetting = reset_req && state_q != CTX_RESETTING;
    assign record          = state_q == CTX_ACTIVE && any_hit && !reset_req;
    assign complete        = state_q == CTX_RESETTING && drained && !enable_rise[c] && !reset_req;

    always_comb begin
      state_d = state_q;
      if (enter_resetting) begin
        state_d = CTX_RESETTING;
      end else begin
        case (state_q)
          CTX_DISABLED: begin
            if (enable_rise[c]) begin
              state_d = CTX_SCRUBBING;
            end
          end
          CTX_SCRUBBING: begin
            if (scrub_finish[c]) begin
              state_d = enable_now[c] ? CTX_ACTIVE : CTX_DISABLED;
            end
          end
          CTX_ACTIVE: begin
            if (any_hit) begin
              state_d = CTX_FAULTED;
            end else if (!enable_now[c]) begin
              state_d = CTX_DISABLED;
            end
          end
          CTX_RESETTING: begin
            if (complete) begin
              state_d = enable_now[c] ? CTX_ACTIVE : CTX_DISABLED;
            end
          end
          default: state_d = state_q;
        endcase
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        state_q <= CTX_DISABLED;
      end else if (state_d != state_q) begin
        state_q <= state_d;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        drain_q <= '0;
      end else if (reset_req || !idle) begin
        drain_q <= '0;
      end else if (state_q == CTX_RESETTING && !drained) begin
        drain_q <= drain_q + DrainW'(1);
      end
    end

    // Epoch advances on the first fault and on every reset request
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        epoch_q <= '0;
      end else if (enter_resetting || record) begin
        epoch_q <= epoch_q + EpochW'(1);
      end
    end

    // Syndrome, held until the reset completes
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        syndrome_q <= '0;
        held_q     <= 1'b0;
      end else if (complete || record) begin
        syndrome_q <= record ? first_fault : '0;
        held_q     <= record;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        overflow_q <= 1'b0;
      end else if (complete) begin
        overflow_q <= 1'b0;
      end else if (record) begin
        overflow_q <= multi_hit;
      end else if (held_q && any_hit) begin
        overflow_q <= 1'b1;
      end
    end

    // Stop stays high in the clear cycle, so a unit never takes new work in
    // the cycle in which it returns its state for the context to reset.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stop_q  <= 1'b1;
        clear_q <= 1'b0;
        irq_q   <= 1'b0;
        busy_q  <= 1'b0;
      end else begin
        stop_q  <= state_d != CTX_ACTIVE || complete;
        clear_q <= complete;
        irq_q   <= record;
        busy_q  <= busy_in_q[c] || scrub_busy[c] || enable_rise[c];
      end
    end

    assign fault_all_stop[c]   = stop_q;
    assign fault_all_epoch[c]  = epoch_q;
    assign fault_all_clear[c]  = clear_q;
    assign fault_host_state[c] = state_q;
    assign fault_host_busy[c]  = busy_q;
    assign fault_host_irq[c]   = irq_q;
    assign syndrome_all[c]     = syndrome_q;
    assign overflow_all[c]     = overflow_q;
  end

  // ----------------------------------------------------------------------------
  // Counters
  // ----------------------------------------------------------------------------

  logic [NUM_CTX-1:0][CounterW-1:0] busy_cycles;
  logic [NUM_CTX-1:0][CounterW-1:0] stall_cycles;
  logic [NUM_CTX-1:0][CounterW-1:0] read_bytes;
  logic [NUM_CTX-1:0][CounterW-1:0] write_bytes;

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_count
    scn_fault_ctr_count #(
        .WIDTH   (CounterW),
        .LOW_W   (32),
        .AMOUNT_W(1)
    ) u_busy_cycles (
        .clk       (clk),
        .rst_n     (rst_n),
        .add_valid (sched_fault_busy_inc[c]),
        .add_amount(1'b1),
        .count     (busy_cycles[c])
    );

    scn_fault_ctr_count #(
        .WIDTH   (CounterW),
        .LOW_W   (32),
        .AMOUNT_W(1)
    ) u_stall_cycles (
        .clk       (clk),
        .rst_n     (rst_n),
        .add_valid (sched_fault_stall_inc[c]),
        .add_amount(1'b1),
        .count     (stall_cycles[c])
    );

    scn_fault_ctr_count #(
        .WIDTH   (CounterW),
        .LOW_W   (32),
        .AMOUNT_W(BytesW)
    ) u_read_bytes (
        .clk       (clk),
        .rst_n     (rst_n),
        .add_valid (dma_fault_read_bytes_valid && dma_fault_read_bytes_ctx == CtxW'(c)),
        .add_amount(dma_fault_read_bytes),
        .count     (read_bytes[c])
    );

    scn_fault_ctr_count #(
        .WIDTH   (CounterW),
        .LOW_W   (32),
        .AMOUNT_W(BytesW)
    ) u_write_bytes (
        .clk       (clk),
        .rst_n     (rst_n),
        .add_valid (dma_fault_write_bytes_valid && dma_fault_write_bytes_ctx == CtxW'(c)),
        .add_amount(dma_fault_write_bytes),
        .count     (write_bytes[c])
    );
  end

  // ----------------------------------------------------------------------------
  // Read port
  // ----------------------------------------------------------------------------

  scn_fault_ctr_rd #(
      .NUM_CTX(NUM_CTX)
  ) u_rd (
      .clk                (clk),
      .rst_n              (rst_n),
      .host_fault_rd_valid(host_fault_rd_valid),
      .host_fault_rd_ctx  (host_fault_rd_ctx),
      .host_fault_rd_word (host_fault_rd_word),
      .fault_host_rd_valid(fault_host_rd_valid),
      .fault_host_rd_data (fault_host_rd_data),
      .syndrome           (syndrome_all),
      .overflow           (overflow_all),
      .busy_cycles        (busy_cycles),
      .stall_cycles       (stall_cycles),
      .read_bytes         (read_bytes),
      .write_bytes        (write_bytes)
  );

endmodule
