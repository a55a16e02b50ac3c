// ============================================================================
// scn_vec_fetch.sv
// Bias and column scale prefetch into two slots
// ============================================================================

module scn_vec_fetch
  import scn_pkg::*;
#(
    parameter int unsigned LANES    = VecLanes,
    parameter int unsigned RD_LANES = VecRdLanes
) (
    input logic clk,
    input logic rst_n,

    // Launch of one block
    input  logic                     vec_fetch_launch,
    input  logic                     vec_fetch_slot,
    input  logic [         CtxW-1:0] vec_fetch_ctx,
    input  logic                     vec_fetch_high_prio,
    input  logic                     vec_fetch_need_scale,
    input  logic                     vec_fetch_need_bias,
    input  logic [SpadWordAddrW-1:0] vec_fetch_scale_word,
    input  logic [SpadWordAddrW-1:0] vec_fetch_bias_word,
    output logic                     fetch_vec_idle,
    output logic [              1:0] fetch_vec_scale_ready,
    output logic [              1:0] fetch_vec_bias_ready,
    output logic [       NumCtx-1:0] fetch_vec_busy,

    // Table reads
    input  logic                        vec_fetch_scale_slot,
    output logic [LANES-1:0][Fp32W-1:0] fetch_vec_scale,
    input  logic                        vec_fetch_bias_slot,
    output logic [LANES-1:0][Fp32W-1:0] fetch_vec_bias,

    // Scratchpad read lanes
    output logic          [RD_LANES-1:0]                   vec_spad_req_valid,
    output scn_spad_req_t [RD_LANES-1:0]                   vec_spad_req,
    input  logic          [RD_LANES-1:0]                   spad_vec_req_ready,
    input  logic          [RD_LANES-1:0]                   spad_vec_rdata_valid,
    input  logic          [RD_LANES-1:0][SpadWordBits-1:0] spad_vec_rdata
);

  localparam int unsigned VectorWords = LANES * Fp32W / SpadWordBits;

  if (VectorWords != RD_LANES) begin : g_lane_check
    $error("scn_vec_fetch: one vector must take one word per read lane");
  end

  typedef struct packed {
    logic valid;
    logic bias;
    logic slot;
  } return_t;

  // ----------------------------------------------------------------------------
  // Requests
  // ----------------------------------------------------------------------------

  logic          [RD_LANES-1:0]                    pend_scale_q;
  logic          [RD_LANES-1:0]                    pend_bias_q;
  scn_spad_req_t [RD_LANES-1:0]                    req_q;
  logic          [RD_LANES-1:0][SpadWordAddrW-1:0] bias_word_q;
  logic                                            slot_q;
  logic          [    CtxW-1:0]                    ctx_q;
  return_t       [RD_LANES-1:0][SpadRdLatency-1:0] return_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_scale_q <= '0;
      pend_bias_q  <= '0;
      return_q     <= '0;
    end else begin
      for (int lane = 0; lane < RD_LANES; lane++) begin
        return_q[lane][0].valid <= vec_spad_req_valid[lane] && spad_vec_req_ready[lane];
        return_q[lane][0].bias  <= !pend_scale_q[lane];
        return_q[lane][0].slot  <= slot_q;
        for (int stage = 1; stage < SpadRdLatency; stage++) begin
          return_q[lane][stage] <= return_q[lane][stage-1];
        end
      end
      if (vec_fetch_launch) begin
        pend_scale_q <= {RD_LANES{vec_fetch_need_scale}};
        pend_bias_q  <= {RD_LANES{vec_fetch_need_bias}};
      end else begin
        for (int lane = 0; lane < RD_LANES; lane++) begin
          if (spad_vec_req_ready[lane]) begin
            if (pend_scale_q[lane]) begin
              pend_scale_q[lane] <= 1'b0;
            end else begin
              pend_bias_q[lane] <= 1'b0;
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (vec_fetch_launch) begin
      slot_q <= vec_fetch_slot;
      ctx_q  <= vec_fetch_ctx;
      for (int lane = 0; lane < RD_LANES; lane++) begin
        req_q[lane].ctx <= vec_fetch_ctx;
        req_q[lane].high_prio <= vec_fetch_high_prio;
        req_q[lane].write <= 1'b0;
        req_q[lane].wdata <= '0;
        req_q[lane].word_addr <= (vec_fetch_need_scale ? vec_fetch_scale_word : vec_fetch_bias_word)
                               + SpadWordAddrW'(lane);
        bias_word_q[lane] <= vec_fetch_bias_word + SpadWordAddrW'(lane);
      end
    end else begin
      for (int lane = 0; lane < RD_LANES; lane++) begin
        if (pend_scale_q[lane] && spad_vec_req_ready[lane]) begin
          req_q[lane].word_addr <= bias_word_q[lane];
        end
      end
    end
  end

  assign vec_spad_req_valid = pend_scale_q | pend_bias_q;
  assign vec_spad_req       = req_q;
  assign fetch_vec_idle     = (pend_scale_q | pend_bias_q) == '0;

  logic [RD_LANES-1:0] return_last_valid;

  always_comb begin
    for (int lane = 0; lane < RD_LANES; lane++) begin
      return_last_valid[lane] = return_q[lane][SpadRdLatency-1].valid;
    end
  end

  // ----------------------------------------------------------------------------
  // Slot tables
  // ----------------------------------------------------------------------------

  logic [1:0][RD_LANES-1:0][SpadWordBits-1:0] scale_q;
  logic [1:0][RD_LANES-1:0][SpadWordBits-1:0] bias_q;
  logic [1:0][RD_LANES-1:0]                   scale_valid_q;
  logic [1:0][RD_LANES-1:0]                   bias_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scale_valid_q <= '0;
      bias_valid_q  <= '0;
    end else begin
      if (vec_fetch_launch) begin
        scale_valid_q[vec_fetch_slot] <= '0;
        bias_valid_q[vec_fetch_slot]  <= '0;
      end
      for (int lane = 0; lane < RD_LANES; lane++) begin
        if (return_last_valid[lane]) begin
          if (return_q[lane][SpadRdLatency-1].bias) begin
            bias_valid_q[return_q[lane][SpadRdLatency-1].slot][lane] <= 1'b1;
          end else begin
            scale_valid_q[return_q[lane][SpadRdLatency-1].slot][lane] <= 1'b1;
          end
        end
      end
    end
  end

  // Read data arrives exactly SpadRdLatency cycles after the grant, so the
  // return line names its slot and vector
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < RD_LANES; lane++) begin
      if (return_last_valid[lane] && spad_vec_rdata_valid[lane]) begin
        if (return_q[lane][SpadRdLatency-1].bias) begin
          bias_q[return_q[lane][SpadRdLatency-1].slot][lane] <= spad_vec_rdata[lane];
        end else begin
          scale_q[return_q[lane][SpadRdLatency-1].slot][lane] <= spad_vec_rdata[lane];
        end
      end
    end
  end

  assign fetch_vec_scale_ready = {&scale_valid_q[1], &scale_valid_q[0]};
  assign fetch_vec_bias_ready  = {&bias_valid_q[1], &bias_valid_q[0]};
  assign fetch_vec_scale       = scale_q[vec_fetch_scale_slot];
  assign fetch_vec_bias        = bias_q[vec_fetch_bias_slot];

  // ----------------------------------------------------------------------------
  // Busy
  // ----------------------------------------------------------------------------

  logic in_flight;

  always_comb begin
    in_flight = !fetch_vec_idle;
    for (int lane = 0; lane < RD_LANES; lane++) begin
      for (int stage = 0; stage < SpadRdLatency; stage++) begin
        in_flight |= return_q[lane][stage].valid;
      end
    end
    fetch_vec_busy = '0;
    fetch_vec_busy[ctx_q] = in_flight;
  end

endmodule
