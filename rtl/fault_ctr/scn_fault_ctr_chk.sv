// ============================================================================
// scn_fault_ctr_chk.sv
// Assertions for the fault and counter unit
// ============================================================================

module scn_fault_ctr_chk
  import scn_pkg::*;
  import scn_host_if_pkg::*;
#(
    parameter int unsigned NUM_CTX = NumCtx
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic                                        fault_spad_scrub_valid,
    input logic                                        spad_fault_scrub_done,
    input logic           [   NUM_CTX-1:0]             host_fault_reset_req,
    input logic           [   NUM_CTX-1:0]             fault_all_stop,
    input logic           [   NUM_CTX-1:0][EpochW-1:0] fault_all_epoch,
    input logic           [   NUM_CTX-1:0]             fault_all_clear,
    input scn_ctx_state_e [   NUM_CTX-1:0]             fault_host_state,
    input logic           [   NUM_CTX-1:0]             overflow_all,
    input logic           [   NUM_CTX-1:0]             fault_host_irq,
    input logic                                        host_fault_rd_valid,
    input logic           [      CtxW-1:0]             host_fault_rd_ctx,
    input logic           [FaultWordW-1:0]             host_fault_rd_word,
    input logic                                        fault_host_rd_valid,
    input logic           [ HostDataW-1:0]             fault_host_rd_data
);

  // ----------------------------------------------------------------------------
  // Read port
  // ----------------------------------------------------------------------------

  a_rd_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_fault_rd_valid |-> ##FaultReadLatency fault_host_rd_valid)
  else $error("%m: read request not answered after the port latency");

  a_rd_requested :
  assert property (@(posedge clk) disable iff (!rst_n) fault_host_rd_valid |-> $past(
      host_fault_rd_valid, FaultReadLatency
  ))
  else $error("%m: read answer without a request");

  a_rd_ctx_present :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_fault_rd_valid |-> 32'(host_fault_rd_ctx) < NUM_CTX)
  else $error("%m: read of a context the unit does not hold");

  a_rd_word_named :
  assert property (@(posedge clk) disable iff (!rst_n) host_fault_rd_valid |-> host_fault_rd_word
      inside {FaultWordCause, FaultWordAddrLo, FaultWordAddrHi,
              [FaultWordBusyLo:FaultWordWriteHi]})
  else $error("%m: read of a word the unit does not hold");

  a_rd_data_known :
  assert property (@(posedge clk) disable iff (!rst_n) fault_host_rd_valid |-> !$isunknown(
      fault_host_rd_data
  ))
  else $error("%m: read answer unknown");

  // ----------------------------------------------------------------------------
  // Scrub requests
  // ----------------------------------------------------------------------------

  logic scrub_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_open_q <= 1'b0;
    end else if (fault_spad_scrub_valid || spad_fault_scrub_done) begin
      scrub_open_q <= fault_spad_scrub_valid;
    end
  end

  a_one_scrub :
  assert property (@(posedge clk) disable iff (!rst_n) fault_spad_scrub_valid |-> !scrub_open_q)
  else $error("%m: scrub requested while another is open");

  a_done_open :
  assert property (@(posedge clk) disable iff (!rst_n) spad_fault_scrub_done |-> scrub_open_q)
  else $error("%m: scrub done without a request");

  // ----------------------------------------------------------------------------
  // Per-context control
  // ----------------------------------------------------------------------------

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_ctx
    a_state_legal :
    assert property (@(posedge clk) disable iff (!rst_n) fault_host_state[c] inside {CTX_DISABLED,
        CTX_SCRUBBING, CTX_ACTIVE, CTX_FAULTED, CTX_RESETTING})
    else $error("%m: context %0d in an unknown state", c);

    a_stop :
    assert property (@(posedge clk) disable iff (!rst_n)
        fault_all_stop[c] == (fault_host_state[c] != CTX_ACTIVE || fault_all_clear[c]))
    else $error("%m: stop of context %0d disagrees with its state", c);

    a_clear_pulse :
    assert property (@(posedge clk) disable iff (!rst_n) fault_all_clear[c] |=> !fault_all_clear[c])
    else $error("%m: clear of context %0d held", c);

    a_clear_after_resetting :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        fault_all_clear[c]
    ) |-> $past(
        fault_host_state[c]
    ) == CTX_RESETTING && fault_host_state[c] inside {CTX_ACTIVE, CTX_DISABLED})
    else $error("%m: clear of context %0d outside a reset", c);

    a_irq_on_fault :
    assert property (@(posedge clk) disable iff (!rst_n)
        fault_host_irq[c] == (fault_host_state[c] == CTX_FAULTED
            && $past(
        fault_host_state[c]
    ) == CTX_ACTIVE))
    else $error("%m: fault interrupt of context %0d without entry to FAULTED", c);

    a_epoch_step :
    assert property (@(posedge clk) disable iff (!rst_n) fault_all_epoch[c] != $past(
        fault_all_epoch[c]
    ) |-> fault_all_epoch[c] == $past(
        fault_all_epoch[c]
    ) + EpochW'(1))
    else $error("%m: epoch of context %0d jumped", c);

    a_epoch_cause :
    assert property (@(posedge clk) disable iff (!rst_n) fault_all_epoch[c] != $past(
        fault_all_epoch[c]
    ) |-> fault_host_state[c] inside {CTX_FAULTED, CTX_RESETTING})
    else $error("%m: epoch of context %0d advanced without a fault or reset", c);

    a_reset_taken :
    assert property (@(posedge clk) disable iff (!rst_n)
        host_fault_reset_req[c] |=> fault_host_state[c] == CTX_RESETTING)
    else $error("%m: reset request of context %0d not taken", c);

    a_faulted_exit :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        fault_host_state[c]
    ) == CTX_FAULTED |-> fault_host_state[c] inside {CTX_FAULTED, CTX_RESETTING})
    else $error("%m: context %0d left FAULTED without a reset", c);

    a_overflow_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        overflow_all[c] |-> fault_host_state[c] inside {CTX_FAULTED, CTX_RESETTING})
    else $error("%m: overflow of context %0d without a syndrome", c);
  end

endmodule

bind scn_fault_ctr scn_fault_ctr_chk #(
    .NUM_CTX(NUM_CTX)
) u_scn_fault_ctr_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .fault_spad_scrub_valid(fault_spad_scrub_valid),
    .spad_fault_scrub_done (spad_fault_scrub_done),
    .host_fault_reset_req  (host_fault_reset_req),
    .fault_all_stop        (fault_all_stop),
    .fault_all_epoch       (fault_all_epoch),
    .fault_all_clear       (fault_all_clear),
    .fault_host_state      (fault_host_state),
    .overflow_all          (overflow_all),
    .fault_host_irq        (fault_host_irq),
    .host_fault_rd_valid   (host_fault_rd_valid),
    .host_fault_rd_ctx     (host_fault_rd_ctx),
    .host_fault_rd_word    (host_fault_rd_word),
    .fault_host_rd_valid   (fault_host_rd_valid),
    .fault_host_rd_data    (fault_host_rd_data)
);
