// ============================================================================
// scn_spad_chk.sv
// Lane, latency and fault assertions for the scratchpad
// ============================================================================

module scn_spad_chk
  import scn_pkg::*;
#(
    parameter int unsigned NUM_LANES    = 36,
    parameter int unsigned NUM_RD_LANES = 24,
    parameter int unsigned AGE_LIMIT    = 8
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic          [   NUM_LANES-1:0] lane_valid_s0,
    input scn_spad_req_t [   NUM_LANES-1:0] lane_req_s0,
    input logic          [   NUM_LANES-1:0] lane_ready_s0,
    input logic          [   NUM_LANES-1:0] lane_write_s0,
    input logic          [   NUM_LANES-1:0] lane_stop_s0,
    input logic          [NUM_RD_LANES-1:0] read_lane_grant_s0,
    input logic          [NUM_RD_LANES-1:0] rd_valid_s4_q,
    input logic                             spad_fault_valid,
    input scn_fault_t                       spad_fault,
    input logic          [      NumCtx-1:0] spad_fault_busy,
    input logic                             fault_spad_scrub_valid,
    input logic          [ NumGranules-1:0] fault_spad_scrub_mask,
    input logic                             spad_fault_scrub_done
);

  // ----------------------------------------------------------------------------
  // Lane handshakes
  // ----------------------------------------------------------------------------

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    scn_hs_chk #(
        .WIDTH($bits(scn_spad_req_t))
    ) u_hs_chk (
        .clk  (clk),
        .rst_n(rst_n),
        .valid(lane_valid_s0[lane]),
        .ready(lane_ready_s0[lane]),
        .data (lane_req_s0[lane])
    );

    a_write_class :
    assert property (@(posedge clk) disable iff (!rst_n)
        lane_valid_s0[lane] |-> lane_req_s0[lane].write == lane_write_s0[lane])
    else $error("%m: request direction differs from its lane");

    // Independent wait count, bounded by the age limit plus one turn of
    // every other requester of the bank
    int unsigned wait_cycles_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_cycles_q <= 0;
      end else if (lane_valid_s0[lane] && !lane_ready_s0[lane]) begin
        wait_cycles_q <= wait_cycles_q + 1;
      end else begin
        wait_cycles_q <= 0;
      end
    end

    a_wait_bound :
    assert property (@(posedge clk) disable iff (!rst_n) wait_cycles_q <= AGE_LIMIT + NUM_LANES)
    else $error("%m: request waited past the arbitration bound");
  end

  // A write granted to a stopped context, which the banks drop
  c_stopped_write :
  cover property (@(posedge clk) disable iff (!rst_n)
      (lane_valid_s0 & lane_ready_s0 & lane_write_s0 & lane_stop_s0) != '0);

  a_ready_needs_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (lane_ready_s0 & ~lane_valid_s0) == '0)
  else $error("%m: ready without a request");

  // Low in reset and in the first cycle after it
  logic running_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  a_no_ready_after_reset :
  assert property (@(posedge clk) !running_q |-> lane_ready_s0 == '0)
  else $error("%m: lane granted in the first cycle after reset");

  // ----------------------------------------------------------------------------
  // Read latency
  // ----------------------------------------------------------------------------

  logic [SpadRdLatency-1:0][NUM_RD_LANES-1:0] grant_history_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_history_q <= '0;
    end else begin
      grant_history_q <= {grant_history_q[SpadRdLatency-2:0], read_lane_grant_s0};
    end
  end

  a_read_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid_s4_q == grant_history_q[SpadRdLatency-1])
  else $error("%m: read data not exactly SpadRdLatency after its grant");

  // ----------------------------------------------------------------------------
  // Faults and busy
  // ----------------------------------------------------------------------------

  a_fault_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      spad_fault_valid |-> spad_fault.cause == FAULT_PARTITION && spad_fault.unit == UNIT_SPAD &&
      !$isunknown(
      spad_fault
  ))
  else $error("%m: malformed fault report");

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_busy
    a_busy_request :
    assert property (@(posedge clk) disable iff (!rst_n)
        lane_valid_s0[lane] && running_q |=> spad_fault_busy[$past(
        lane_req_s0[lane].ctx
    )])
    else $error("%m: context not busy while it has a request");
  end

  // ----------------------------------------------------------------------------
  // Scrub protocol
  // ----------------------------------------------------------------------------

  logic scrub_running_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_running_q <= 1'b0;
    end else if (fault_spad_scrub_valid && !scrub_running_q) begin
      scrub_running_q <= 1'b1;
    end else if (spad_fault_scrub_done) begin
      scrub_running_q <= 1'b0;
    end
  end

  a_scrub_one_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) fault_spad_scrub_valid |-> !scrub_running_q)
  else $error("%m: scrub request while a scrub runs");

  a_scrub_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n) spad_fault_scrub_done |-> scrub_running_q)
  else $error("%m: scrub done without a request");

  a_scrub_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {fault_spad_scrub_valid, spad_fault_scrub_done}
  ))
  else $error("%m: scrub control unknown");

  a_scrub_mask_known :
  assert property (@(posedge clk) disable iff (!rst_n) fault_spad_scrub_valid |-> !$isunknown(
      fault_spad_scrub_mask
  ))
  else $error("%m: scrub mask unknown");

endmodule

bind scn_spad scn_spad_chk #(
    .NUM_LANES   (NumLanes),
    .NUM_RD_LANES(NumRdLanes),
    .AGE_LIMIT   (AGE_LIMIT)
) u_scn_spad_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .lane_valid_s0         (lane_valid_s0),
    .lane_req_s0           (lane_req_s0),
    .lane_ready_s0         (lane_ready_s0),
    .lane_write_s0         (lane_write_s0),
    .lane_stop_s0          (lane_stop_s0),
    .read_lane_grant_s0    ({spad_dma_rd_req_ready, spad_vec_req_ready, spad_stg_req_ready}),
    .rd_valid_s4_q         (rd_valid_s4_q),
    .spad_fault_valid      (spad_fault_valid),
    .spad_fault            (spad_fault),
    .spad_fault_busy       (spad_fault_busy),
    .fault_spad_scrub_valid(fault_spad_scrub_valid),
    .fault_spad_scrub_mask (fault_spad_scrub_mask),
    .spad_fault_scrub_done (spad_fault_scrub_done)
);
