// ============================================================================
// scn_host_if_chk.sv
// Assertions for the host interface
// ============================================================================

module scn_host_if_chk
  import scn_pkg::*;
  import scn_host_if_pkg::*;
#(
    parameter int unsigned NUM_CTX = NumCtx
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         s_axil_awvalid,
    input logic                         s_axil_awready,
    input logic                         s_axil_wvalid,
    input logic                         s_axil_wready,
    input logic                         s_axil_bvalid,
    input logic                         s_axil_bready,
    input logic         [          1:0] s_axil_bresp,
    input logic                         s_axil_arvalid,
    input logic                         s_axil_arready,
    input logic                         s_axil_rvalid,
    input logic                         s_axil_rready,
    input logic         [HostDataW-1:0] s_axil_rdata,
    input logic         [          1:0] s_axil_rresp,
    input logic         [  NUM_CTX-1:0] irq,
    input scn_ctx_cfg_t [  NUM_CTX-1:0] host_all_ctx_cfg,
    input logic                         host_cmd_doorbell_valid,
    input logic         [     CtxW-1:0] host_cmd_doorbell_ctx,
    input logic         [  NUM_CTX-1:0] host_cmd_ring_reset,
    input logic         [  NUM_CTX-1:0] host_fault_reset_req,
    input logic                         axi_reg_wr_valid,
    input logic                         axi_reg_rd_valid,
    input logic                         reg_axi_rd_done,
    input logic                         host_fault_rd_valid,
    input logic         [     CtxW-1:0] host_fault_rd_ctx,
    input logic                         fault_host_rd_valid
);

  // ----------------------------------------------------------------------------
  // Response channels
  // ----------------------------------------------------------------------------

  scn_hs_chk #(
      .WIDTH(2)
  ) u_b_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(s_axil_bvalid),
      .ready(s_axil_bready),
      .data (s_axil_bresp)
  );

  scn_hs_chk #(
      .WIDTH(HostDataW + 2)
  ) u_r_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(s_axil_rvalid),
      .ready(s_axil_rready),
      .data ({s_axil_rresp, s_axil_rdata})
  );

  a_bresp_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid |-> s_axil_bresp != AxiRespExOkay)
  else $error("%m: EXOKAY write response");

  a_rresp_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid |-> s_axil_rresp == AxiRespOkay || s_axil_rresp == AxiRespDecErr)
  else $error("%m: read response neither OKAY nor DECERR");

  a_decerr_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && s_axil_rresp == AxiRespDecErr |-> s_axil_rdata == '0)
  else $error("%m: DECERR read returned data");

  // ----------------------------------------------------------------------------
  // Quiet in reset
  // ----------------------------------------------------------------------------

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready
      && !s_axil_bvalid && !s_axil_rvalid && irq == '0)
  else $error("%m: ready, valid or interrupt high in reset");

  // ----------------------------------------------------------------------------
  // One write and one read at a time
  // ----------------------------------------------------------------------------

  logic [1:0] aw_open_q;
  logic [1:0] w_open_q;
  logic [1:0] ar_open_q;
  logic       b_done;
  logic       r_done;

  assign b_done = s_axil_bvalid && s_axil_bready;
  assign r_done = s_axil_rvalid && s_axil_rready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_open_q <= '0;
      w_open_q  <= '0;
      ar_open_q <= '0;
    end else begin
      aw_open_q <= aw_open_q + 2'(s_axil_awvalid && s_axil_awready) - 2'(b_done);
      w_open_q  <= w_open_q + 2'(s_axil_wvalid && s_axil_wready) - 2'(b_done);
      ar_open_q <= ar_open_q + 2'(s_axil_arvalid && s_axil_arready) - 2'(r_done);
    end
  end

  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) aw_open_q <= 2'd1 && w_open_q <= 2'd1)
  else $error("%m: more than one write open");

  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) ar_open_q <= 2'd1)
  else $error("%m: more than one read open");

  a_b_after_aw_w :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid |-> aw_open_q == 2'd1 && w_open_q == 2'd1)
  else $error("%m: write response without address and data");

  a_r_after_ar :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> ar_open_q == 2'd1)
  else $error("%m: read response without address");

  a_wr_rd_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(axi_reg_wr_valid && axi_reg_rd_valid))
  else $error("%m: write and read sampled in one cycle");

  // ----------------------------------------------------------------------------
  // Register reads
  // ----------------------------------------------------------------------------

  logic sample_open_q;
  logic fault_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_open_q <= 1'b0;
    end else if (axi_reg_rd_valid || reg_axi_rd_done) begin
      sample_open_q <= axi_reg_rd_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fault_open_q <= 1'b0;
    end else if (host_fault_rd_valid || fault_host_rd_valid) begin
      fault_open_q <= host_fault_rd_valid;
    end
  end

  a_rd_one_sample :
  assert property (@(posedge clk) disable iff (!rst_n) axi_reg_rd_valid |-> !sample_open_q)
  else $error("%m: read sampled while another waits for its data");

  a_rd_done_open :
  assert property (@(posedge clk) disable iff (!rst_n) reg_axi_rd_done |-> sample_open_q)
  else $error("%m: read data without a sampled read");

  a_rd_no_write :
  assert property (@(posedge clk) disable iff (!rst_n) sample_open_q |-> !axi_reg_wr_valid)
  else $error("%m: write executed while a read waits for its data");

  a_fault_rd_one :
  assert property (@(posedge clk) disable iff (!rst_n) host_fault_rd_valid |-> !fault_open_q)
  else $error("%m: second fault unit read while one is open");

  a_fault_rd_ctx :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_fault_rd_valid |-> 32'(host_fault_rd_ctx) < NUM_CTX)
  else $error("%m: fault unit read of a missing context");

  a_fault_rd_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_fault_rd_valid |-> ##FaultReadLatency fault_host_rd_valid)
  else $error("%m: fault unit read not answered after the port latency");

  a_fault_rd_answer_open :
  assert property (@(posedge clk) disable iff (!rst_n) fault_host_rd_valid |-> fault_open_q)
  else $error("%m: fault unit answer without a read");

  // ----------------------------------------------------------------------------
  // Pulses to other units
  // ----------------------------------------------------------------------------

  a_doorbell_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_cmd_doorbell_valid |=> !host_cmd_doorbell_valid)
  else $error("%m: doorbell held for two cycles");

  a_doorbell_known :
  assert property (@(posedge clk) disable iff (!rst_n) host_cmd_doorbell_valid |-> !$isunknown(
      host_cmd_doorbell_ctx
  ))
  else $error("%m: doorbell context unknown");

  a_ring_reset_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      |host_cmd_ring_reset |=> host_cmd_ring_reset == '0)
  else $error("%m: ring reset held for two cycles");

  a_reset_req_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      |host_fault_reset_req |=> host_fault_reset_req == '0)
  else $error("%m: reset request held for two cycles");

  // ----------------------------------------------------------------------------
  // Isolation invariants
  // ----------------------------------------------------------------------------

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_ctx
    for (genvar j = c + 1; j < NUM_CTX; j++) begin : g_pair
      a_masks_disjoint :
      assert property (@(posedge clk) disable iff (!rst_n)
          host_all_ctx_cfg[c].enable && host_all_ctx_cfg[j].enable
          |-> (host_all_ctx_cfg[c].granule_mask & host_all_ctx_cfg[j].granule_mask) == '0)
      else $error("%m: enabled contexts %0d and %0d share a granule", c, j);
    end

    a_isolation_frozen :
    assert property (@(posedge clk) disable iff (!rst_n) host_all_ctx_cfg[c].enable && $past(
        host_all_ctx_cfg[c].enable
    ) |-> $stable(
        host_all_ctx_cfg[c].granule_mask
    ) && $stable(
        host_all_ctx_cfg[c].stream_id
    ) && $stable(
        host_all_ctx_cfg[c].high_prio
    ) && $stable(
        host_all_ctx_cfg[c].window
    ))
    else $error("%m: isolation register of enabled context %0d changed", c);

    a_weight_nonzero :
    assert property (@(posedge clk) disable iff (!rst_n) host_all_ctx_cfg[c].weight != '0)
    else $error("%m: weight of context %0d is zero", c);
  end

endmodule

bind scn_host_if scn_host_if_chk #(
    .NUM_CTX(NUM_CTX)
) u_scn_host_if_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .s_axil_awvalid         (s_axil_awvalid),
    .s_axil_awready         (s_axil_awready),
    .s_axil_wvalid          (s_axil_wvalid),
    .s_axil_wready          (s_axil_wready),
    .s_axil_bvalid          (s_axil_bvalid),
    .s_axil_bready          (s_axil_bready),
    .s_axil_bresp           (s_axil_bresp),
    .s_axil_arvalid         (s_axil_arvalid),
    .s_axil_arready         (s_axil_arready),
    .s_axil_rvalid          (s_axil_rvalid),
    .s_axil_rready          (s_axil_rready),
    .s_axil_rdata           (s_axil_rdata),
    .s_axil_rresp           (s_axil_rresp),
    .irq                    (irq),
    .host_all_ctx_cfg       (host_all_ctx_cfg),
    .host_cmd_doorbell_valid(host_cmd_doorbell_valid),
    .host_cmd_doorbell_ctx  (host_cmd_doorbell_ctx),
    .host_cmd_ring_reset    (host_cmd_ring_reset),
    .host_fault_reset_req   (host_fault_reset_req),
    .axi_reg_wr_valid       (axi_reg_wr_valid),
    .axi_reg_rd_valid       (axi_reg_rd_valid),
    .reg_axi_rd_done        (reg_axi_rd_done),
    .host_fault_rd_valid    (host_fault_rd_valid),
    .host_fault_rd_ctx      (host_fault_rd_ctx),
    .fault_host_rd_valid    (fault_host_rd_valid)
);
