// ============================================================================
// scn_dma_rd_formal_top.sv
// Read response steering proof harness for the DMA read tags
// ============================================================================

module scn_dma_rd_formal_top
  import scn_pkg::*;
  import scn_dma_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           alloc_valid,
    input logic          [  ReadTagW-1:0] alloc_tag,
    input scn_dma_rtag_t                  alloc_entry,
    input logic          [    NumCtx-1:0] stop,
    input logic                           m_axi_rvalid,
    input logic          [    MemIdW-1:0] m_axi_rid,
    input logic          [           1:0] m_axi_rresp,
    input logic                           m_axi_rlast,
    input logic          [DmaWrLanes-1:0] spad_dma_wr_req_ready,
    input logic                           fault_ready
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
  // Read tags
  // ----------------------------------------------------------------------------

  logic                                     m_axi_rready;
  logic           [         DmaWrLanes-1:0] dma_spad_wr_req_valid;
  scn_spad_req_t  [         DmaWrLanes-1:0] dma_spad_wr_req;
  logic                                     dma_cmd_fetch_valid;
  scn_fetch_rsp_t                           dma_cmd_fetch;
  logic                                     read_bytes_valid;
  logic           [               CtxW-1:0] read_bytes_ctx;
  logic                                     fault_valid;
  scn_fault_t                               fault;
  logic                                     error_valid;
  logic           [            DmaJobW-1:0] error_job;
  logic           [        NumReadTags-1:0] tag_valid;
  logic                                     free_valid;
  scn_dma_free_t                            free;
  logic                                     low_done_valid;
  logic           [             NumCtx-1:0] ctx_busy;
  logic           [NumCtx * JobsPerCtx-1:0] job_words_busy;

  scn_dma_rd u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .alloc_valid          (alloc_valid),
      .alloc_tag            (alloc_tag),
      .alloc_entry          (alloc_entry),
      .stop                 (stop),
      .m_axi_rvalid         (m_axi_rvalid),
      .m_axi_rready         (m_axi_rready),
      .m_axi_rid            (m_axi_rid),
      .m_axi_rdata          ('0),
      .m_axi_rresp          (m_axi_rresp),
      .m_axi_rlast          (m_axi_rlast),
      .dma_spad_wr_req_valid(dma_spad_wr_req_valid),
      .dma_spad_wr_req      (dma_spad_wr_req),
      .spad_dma_wr_req_ready(spad_dma_wr_req_ready),
      .dma_cmd_fetch_valid  (dma_cmd_fetch_valid),
      .dma_cmd_fetch        (dma_cmd_fetch),
      .read_bytes_valid     (read_bytes_valid),
      .read_bytes_ctx       (read_bytes_ctx),
      .fault_valid          (fault_valid),
      .fault                (fault),
      .fault_ready          (fault_ready),
      .error_valid          (error_valid),
      .error_job            (error_job),
      .tag_valid            (tag_valid),
      .free_valid           (free_valid),
      .free                 (free),
      .low_done_valid       (low_done_valid),
      .ctx_busy             (ctx_busy),
      .job_words_busy       (job_words_busy)
  );

  // ----------------------------------------------------------------------------
  // Issuer and memory model
  // ----------------------------------------------------------------------------

  // The engine allocates only free tags with 1 to 16 beats. The memory
  // returns exactly the allocated beats of each tag, in any tag order.
  logic [NumReadTags-1:0]                 open_q;
  logic [NumReadTags-1:0][      CtxW-1:0] ctx_q;
  logic [NumReadTags-1:0][BeatCountW-1:0] left_q;
  logic                                   r_fire;
  logic                                   r_hold_q;
  logic [     MemIdW-1:0]                 r_id_q;
  logic [            1:0]                 r_resp_q;
  logic                                   r_last_q;

  assign r_fire = m_axi_rvalid && m_axi_rready;

  always_comb begin
    if (rst_n) begin
      assume (!alloc_valid || (!tag_valid[alloc_tag] && (alloc_entry.beats != '0) &&
                               (alloc_entry.beats <= BeatCountW'(MaxBurstBeat))));
      assume (!m_axi_rvalid || (open_q[m_axi_rid] && (left_q[m_axi_rid] != '0)));
      assume (!m_axi_rvalid || (m_axi_rlast == (left_q[m_axi_rid] == BeatCountW'(1))));
      assume (!r_hold_q || (m_axi_rvalid && (m_axi_rid == r_id_q) && (m_axi_rresp == r_resp_q) &&
                            (m_axi_rlast == r_last_q)));
    end else begin
      assume (!alloc_valid);
      assume (!m_axi_rvalid);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= '0;
      ctx_q  <= '0;
      left_q <= '0;
    end else begin
      if (r_fire) begin
        left_q[m_axi_rid] <= left_q[m_axi_rid] - BeatCountW'(1);
      end
      if (alloc_valid) begin
        open_q[alloc_tag] <= 1'b1;
        ctx_q[alloc_tag]  <= alloc_entry.ctx;
        left_q[alloc_tag] <= alloc_entry.beats;
      end
      if (free_valid) begin
        open_q[u_dut.free_tag] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_hold_q <= 1'b0;
      r_id_q   <= '0;
      r_resp_q <= '0;
      r_last_q <= 1'b0;
    end else begin
      r_hold_q <= m_axi_rvalid && !m_axi_rready;
      r_id_q   <= m_axi_rid;
      r_resp_q <= m_axi_rresp;
      r_last_q <= m_axi_rlast;
    end
  end

  // ----------------------------------------------------------------------------
  // Steering properties
  // ----------------------------------------------------------------------------

  logic                beat_fire;
  logic [ReadTagW-1:0] beat_tag;
  logic [ReadTagW-1:0] free_tag;

  assign beat_fire = u_dut.beat_fire;
  assign beat_tag  = u_dut.tag;
  assign free_tag  = u_dut.free_tag;

  // Tag records agree with the model. These invariants let induction
  // discard unreachable tag states.
  logic [NumReadTags-1:0][BeatCountW-1:0] beats_q;
  localparam int unsigned RbeatW = MemIdW + MemDataW + 3;
  localparam int unsigned SumW = 8;

  logic [MemIdW-1:0] skid_main_id;
  logic [MemIdW-1:0] skid_spare_id;

  always_ff @(posedge clk) begin
    if (alloc_valid) begin
      beats_q[alloc_tag] <= alloc_entry.beats;
    end
  end

  assign skid_main_id  = u_dut.u_r_skid.main_data_q[RbeatW-1-:MemIdW];
  assign skid_spare_id = u_dut.u_r_skid.skid_data_q[RbeatW-1-:MemIdW];

  for (genvar t = 0; t < NumReadTags; t++) begin : g_tag
    logic [SumW-1:0] in_skid;
    logic [SumW-1:0] accounted;

    // Beats in the skid buffer and in the lookup register
    assign in_skid = SumW'(u_dut.u_r_skid.main_valid_q && (skid_main_id == MemIdW'(t))) +
        SumW'(u_dut.u_r_skid.skid_valid_q && (skid_spare_id == MemIdW'(t))) +
        SumW'(u_dut.beat_valid && (u_dut.beat.id == MemIdW'(t)));
    assign accounted = SumW'(u_dut.beat_count_q[t]) + in_skid + SumW'(left_q[t]);

    always_ff @(posedge clk) begin
      if (rst_n) begin
        a_skid_open : assert ((in_skid == '0) || open_q[t]);
        a_record_ctx : assert (!open_q[t] || (u_dut.tag_q[t].ctx == ctx_q[t]));
        a_record_beats : assert (!open_q[t] || (u_dut.tag_q[t].beats == beats_q[t]));
        a_beats_accounted : assert (!open_q[t] || (accounted == SumW'(beats_q[t])));
        a_beats_done :
        assert (!open_q[t] || (u_dut.beats_done_q[t] == (u_dut.beat_count_q[t] == beats_q[t])));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      a_tag_table : assert (tag_valid == open_q);
      a_beat_live : assert (!beat_fire || open_q[beat_tag]);
      a_beat_ctx : assert (!beat_fire || (u_dut.entry.ctx == ctx_q[beat_tag]));
      a_lookup_record : assert (!u_dut.beat_valid || (u_dut.entry == u_dut.tag_q[beat_tag]));
      a_free_open : assert (!free_valid || open_q[free_tag]);
      a_free_complete :
      assert (!free_valid || ((left_q[free_tag] == '0) &&
                                                 !(u_dut.beat_valid && (beat_tag == free_tag))));
      a_free_ctx : assert (!free_valid || (free.ctx == ctx_q[free_tag]));
    end
  end

endmodule
