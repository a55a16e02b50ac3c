// ============================================================================
// scn_dma_rd.sv
// Read tags, beat realignment and seam merge
// ============================================================================

module scn_dma_rd
  import scn_pkg::*;
  import scn_dma_pkg::*;
#(
    parameter  int unsigned NUM_CTX   = NumCtx,
    parameter  int unsigned RD_TAGS   = NumReadTags,
    localparam int unsigned NUM_JOBS  = NUM_CTX * JobsPerCtx,
    localparam int unsigned CtxIndexW = (NUM_CTX > 1) ? $clog2(NUM_CTX) : 1,
    localparam int unsigned TagIndexW = (RD_TAGS > 1) ? $clog2(RD_TAGS) : 1
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            alloc_valid,
    input  logic           [ TagIndexW-1:0] alloc_tag,
    input  scn_dma_rtag_t                   alloc_entry,
    input  logic           [   NUM_CTX-1:0] stop,
    input  logic                            m_axi_rvalid,
    output logic                            m_axi_rready,
    input  logic           [    MemIdW-1:0] m_axi_rid,
    input  logic           [  MemDataW-1:0] m_axi_rdata,
    input  logic           [           1:0] m_axi_rresp,
    input  logic                            m_axi_rlast,
    output logic           [DmaWrLanes-1:0] dma_spad_wr_req_valid,
    output scn_spad_req_t  [DmaWrLanes-1:0] dma_spad_wr_req,
    input  logic           [DmaWrLanes-1:0] spad_dma_wr_req_ready,
    output logic                            dma_cmd_fetch_valid,
    output scn_fetch_rsp_t                  dma_cmd_fetch,
    output logic                            read_bytes_valid,
    output logic           [      CtxW-1:0] read_bytes_ctx,
    output logic           [ByteCountW-1:0] read_bytes,
    output logic                            fault_pending,
    output logic                            fault_valid,
    output scn_fault_t                      fault,
    input  logic                            fault_ready,
    output logic                            error_valid,
    output logic           [   DmaJobW-1:0] error_job,
    output logic           [   RD_TAGS-1:0] tag_valid,
    output logic                            free_valid,
    output scn_dma_free_t                   free,
    output logic                            low_done_valid,
    output logic           [   NUM_CTX-1:0] ctx_busy,
    output logic           [  NUM_JOBS-1:0] job_words_busy
);

  localparam int unsigned WinWords = 5;

  typedef struct packed {
    logic [MemIdW-1:0]   id;
    logic [MemDataW-1:0] data;
    logic [1:0]          resp;
    logic                last;
  } rbeat_t;

  // --------------------------------------------------------------------------
  // Read data input buffer
  // --------------------------------------------------------------------------
  rbeat_t rbeat_in;
  rbeat_t in_beat;
  logic   in_valid;
  logic   in_take;

  assign rbeat_in = '{id: m_axi_rid, data: m_axi_rdata, resp: m_axi_rresp, last: m_axi_rlast};

  scn_skid #(
      .WIDTH($bits(rbeat_t))
  ) u_r_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (m_axi_rvalid),
      .in_ready (m_axi_rready),
      .in_data  (rbeat_in),
      .out_valid(in_valid),
      .out_ready(in_take),
      .out_data (in_beat)
  );

  // --------------------------------------------------------------------------
  // Tag table
  // --------------------------------------------------------------------------
  scn_dma_rtag_t                    tag_q          [ RD_TAGS];
  logic          [     RD_TAGS-1:0] tag_valid_q;
  logic          [  BeatCountW-1:0] beat_count_q   [ RD_TAGS];
  logic          [     RD_TAGS-1:0] beats_done_q;
  logic          [     RD_TAGS-1:0] error_q;
  logic          [     RD_TAGS-1:0] seam_pending_q;
  logic          [     RD_TAGS-1:0] lo_done_q;
  logic          [     RD_TAGS-1:0] hi_done_q;
  logic          [SpadWordBits-1:0] carry_q        [ RD_TAGS];
  logic          [SpadWordBits-1:0] seam_q         [ RD_TAGS];

  // --------------------------------------------------------------------------
  // Lookup stage
  // --------------------------------------------------------------------------
  // The tag record and the three seam words a beat may need are read one
  // cycle ahead into registers, so no tag-indexed read sits in front of the
  // realignment. The beat being processed in the same cycle may write one of
  // those words, and then its new value is taken instead of the stored one.
  // RLAST is redundant with the beat count and is only checked.
  /* verilator lint_off UNUSEDSIGNAL */
  rbeat_t                           beat;
  scn_dma_rtag_t                    entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                             beat_valid;
  logic                             beat_take;
  logic          [SpadWordBits-1:0] carry_tag_q;
  logic          [SpadWordBits-1:0] carry_prev_q;
  logic          [SpadWordBits-1:0] seam_tag_q;
  logic          [   TagIndexW-1:0] in_tag;
  logic          [   TagIndexW-1:0] in_prev;
  logic          [SpadWordBits-1:0] carry_new;
  logic          [SpadWordBits-1:0] seam_new;
  logic                             carry_update;
  logic                             seam_update;
  logic                             lookup_load;

  // --------------------------------------------------------------------------
  // Beat decode
  // --------------------------------------------------------------------------
  logic          [   TagIndexW-1:0] tag;
  logic          [   TagIndexW-1:0] prev;
  logic          [   CtxIndexW-1:0] entry_ctx;
  logic          [  BeatCountW-1:0] beat_index;
  logic                             first_beat;
  logic                             last_beat;
  logic                             beat_error;
  logic                             discard;
  logic          [             3:0] rot;
  logic          [    BeatEndW-1:0] lo_byte;
  logic          [    BeatEndW-1:0] hi_byte;
  logic          [    BeatEndW-1:0] start_byte;
  logic          [    BeatEndW-1:0] finish_byte;
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [    BeatEndW-1:0] finish_last;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [             2:0] first_word;
  logic          [             2:0] last_word;
  logic                             start_partial;
  logic                             finish_partial;
  logic          [SpadWordBits-1:0] lower_src;
  logic          [SpadWordBits-1:0] upper_src;
  logic                             lower_ready;
  logic                             upper_ready;
  logic                             upper_to_carry;
  logic          [SpadWordBits-1:0] word_data      [WinWords];
  logic          [    WinWords-1:0] word_active;
  logic          [    WinWords-1:0] word_write;
  logic                             head_resolve;
  logic                             head_park;
  logic                             tail_resolve;
  logic                             tail_park;
  logic                             carry_write;
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [   SpadAddrW-1:0] beat_spad;
  /* verilator lint_on UNUSEDSIGNAL */

  assign tag            = beat.id[TagIndexW-1:0];
  assign prev           = entry.prev_tag[TagIndexW-1:0];
  assign entry_ctx      = entry.ctx[CtxIndexW-1:0];
  assign beat_index     = beat_count_q[tag];
  assign first_beat     = (beat_index == '0);
  assign last_beat      = (beat_index == entry.beats - BeatCountW'(1));
  assign beat_error     = beat.resp[1];
  assign discard        = stop[entry_ctx] | error_q[tag] | beat_error | entry.fetch;
  assign rot            = entry.beat_base[3:0];
  assign lo_byte        = first_beat ? BeatEndW'(entry.first_offset) : '0;
  assign hi_byte        = last_beat ? entry.last_end : BeatEndW'(64);
  assign start_byte     = lo_byte + BeatEndW'(rot);
  assign finish_byte    = hi_byte + BeatEndW'(rot);
  assign finish_last    = finish_byte - BeatEndW'(1);
  assign first_word     = start_byte[6:4];
  assign last_word      = finish_last[6:4];
  assign start_partial  = (start_byte[3:0] != 4'd0);
  assign finish_partial = (finish_byte[3:0] != 4'd0);
  assign beat_spad      = entry.beat_base + SpadAddrW'({beat_index, 6'd0});

  // Lower part comes from this burst's previous beat, or for a head seam
  // from the tail that the previous burst parked in its own carry slot
  assign lower_src      = first_beat ? carry_prev_q : carry_tag_q;
  assign lower_ready    = first_beat ? lo_done_q[prev] : 1'b1;

  // Upper part is zero fill at a row end, the next burst's parked head at a
  // tail seam, or nothing yet when the word carries into the next beat
  assign upper_src      = (last_beat & entry.tail_seam) ? seam_tag_q : '0;
  assign upper_ready    = last_beat & (entry.row_end | hi_done_q[tag]);
  assign upper_to_carry = ~last_beat | (entry.tail_seam & ~hi_done_q[tag]);

  // Beat rotated into five scratchpad words
  logic [WinWords-1:0][SpadWordBits-1:0] word_data_packed;

  scn_dma_rd_align u_align (
      .beat_data  (beat.data),
      .rot        (rot),
      .start_byte (start_byte),
      .finish_byte(finish_byte),
      .lower_src  (lower_src),
      .upper_src  (upper_src),
      .word_data  (word_data_packed)
  );

  always_comb begin
    for (int k = 0; k < int'(WinWords); k++) begin
      word_data[k] = word_data_packed[k];
      word_active[k] = (3'(k) >= first_word) & (3'(k) <= last_word);
      word_write[k]  = word_active[k] & ~discard &
                       ~((3'(k) == first_word) & start_partial & ~lower_ready) &
                       ~((3'(k) == last_word) & finish_partial & ~upper_ready);
    end
  end

  assign head_resolve = ~discard & first_beat & entry.head_seam & lo_done_q[prev];
  assign head_park    = ~discard & first_beat & entry.head_seam & ~lo_done_q[prev];
  assign carry_write  = ~discard & finish_partial & upper_to_carry;
  assign tail_resolve = ~discard & last_beat & entry.tail_seam & hi_done_q[tag];
  assign tail_park    = ~discard & last_beat & entry.tail_seam & ~hi_done_q[tag];

  // --------------------------------------------------------------------------
  // Beat acceptance
  // --------------------------------------------------------------------------
  logic emit_free;
  logic fault_needed;
  logic beat_fire;

  assign fault_needed = beat_error & ~error_q[tag] & ~stop[entry_ctx];
  assign beat_take    = emit_free & (~fault_needed | fault_ready);
  assign carry_update = beat_fire & carry_write;
  assign seam_update  = beat_fire & head_park;
  assign carry_new    = word_data[last_word];
  assign seam_new     = word_data[first_word];
  assign beat_fire    = beat_valid & beat_take;

  // Lookup registers
  assign in_tag       = in_beat.id[TagIndexW-1:0];
  assign in_prev      = tag_q[in_tag].prev_tag[TagIndexW-1:0];
  assign in_take      = ~beat_valid | beat_fire;
  assign lookup_load  = in_valid & in_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid <= 1'b0;
    end else if (in_take) begin
      beat_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_load) begin
      beat         <= in_beat;
      entry        <= tag_q[in_tag];
      carry_tag_q  <= (carry_update && (tag == in_tag)) ? carry_new : carry_q[in_tag];
      carry_prev_q <= (carry_update && (tag == in_prev)) ? carry_new : carry_q[in_prev];
      seam_tag_q   <= (seam_update && (prev == in_tag)) ? seam_new : seam_q[in_tag];
    end
  end

  // --------------------------------------------------------------------------
  // Tag state updates
  // --------------------------------------------------------------------------
  logic [TagIndexW-1:0] free_tag;
  logic                 free_any;
  logic [  RD_TAGS-1:0] free_ready;

  always_comb begin
    for (int t = 0; t < int'(RD_TAGS); t++) begin
      free_ready[t] = tag_valid_q[t] & beats_done_q[t] &
                      (~seam_pending_q[t] | stop[tag_q[t].ctx[CtxIndexW-1:0]]);
    end
  end

  always_comb begin
    free_tag = '0;
    for (int t = int'(RD_TAGS) - 1; t >= 0; t--) begin
      if (free_ready[t]) begin
        free_tag = TagIndexW'(t);
      end
    end
  end

  assign free_any = |free_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_valid_q    <= '0;
      beats_done_q   <= '0;
      error_q        <= '0;
      seam_pending_q <= '0;
      lo_done_q      <= '0;
      hi_done_q      <= '0;
    end else begin
      if (free_any) begin
        tag_valid_q[free_tag] <= 1'b0;
      end
      if (beat_fire) begin
        if (last_beat) begin
          beats_done_q[tag] <= 1'b1;
        end
        if (beat_error) begin
          error_q[tag] <= 1'b1;
        end
        if (head_resolve) begin
          seam_pending_q[prev] <= 1'b0;
        end
        if (head_park) begin
          hi_done_q[prev] <= 1'b1;
        end
        if (tail_resolve) begin
          seam_pending_q[tag] <= 1'b0;
        end
        if (tail_park) begin
          lo_done_q[tag] <= 1'b1;
        end
      end
      if (alloc_valid) begin
        tag_valid_q[alloc_tag]    <= 1'b1;
        beats_done_q[alloc_tag]   <= 1'b0;
        error_q[alloc_tag]        <= 1'b0;
        seam_pending_q[alloc_tag] <= alloc_entry.tail_seam;
        lo_done_q[alloc_tag]      <= 1'b0;
        hi_done_q[alloc_tag]      <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int t = 0; t < int'(RD_TAGS); t++) begin
        beat_count_q[t] <= '0;
      end
    end else begin
      if (beat_fire) begin
        beat_count_q[tag] <= beat_index + BeatCountW'(1);
      end
      if (alloc_valid) begin
        beat_count_q[alloc_tag] <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_valid) begin
      tag_q[alloc_tag] <= alloc_entry;
    end
  end

  // Carry and seam words
  always_ff @(posedge clk) begin
    if (carry_update) begin
      carry_q[tag] <= carry_new;
    end
    if (seam_update) begin
      seam_q[prev] <= seam_new;
    end
  end

  // --------------------------------------------------------------------------
  // Bus error report
  // --------------------------------------------------------------------------
  // The report register of scn_dma takes the record in the cycle of the beat
  assign fault_pending  = beat_valid & fault_needed;
  assign fault_valid    = fault_pending & emit_free;
  assign fault.ctx      = entry.ctx;
  assign fault.cause    = (beat.resp == AxiRespDecErr) ? FAULT_DECERR : FAULT_SLVERR;
  assign fault.unit     = UNIT_DMA;
  // A fetch burst holds one descriptor per beat and never wraps the ring
  assign fault.desc_idx = entry.fetch ? entry.desc_idx + RingIdxW'(beat_index) : entry.desc_idx;
  assign fault.addr     = entry.mem_addr;

  // --------------------------------------------------------------------------
  // Fetch responses and byte counts
  // --------------------------------------------------------------------------
  logic fetch_valid_q;
  logic read_bytes_valid_q;
  logic low_done_valid_q;

  // A low-class read leaves the cap with its last beat, also when its tag
  // stays behind for a tail seam, because the next burst of the row may
  // itself wait for a low-class slot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_valid_q      <= 1'b0;
      read_bytes_valid_q <= 1'b0;
      low_done_valid_q   <= 1'b0;
    end else begin
      fetch_valid_q      <= beat_fire & entry.fetch & ~stop[entry_ctx];
      read_bytes_valid_q <= beat_fire;
      low_done_valid_q   <= beat_fire & last_beat & entry.low_class;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_fire) begin
      dma_cmd_fetch.ctx   <= entry.ctx;
      dma_cmd_fetch.last  <= last_beat & entry.fetch_last;
      dma_cmd_fetch.error <= beat_error | error_q[tag];
      dma_cmd_fetch.data  <= beat.data;
      read_bytes_ctx      <= entry.ctx;
      read_bytes          <= ByteCountW'(hi_byte - lo_byte);
    end
  end

  // --------------------------------------------------------------------------
  // Word emission
  // --------------------------------------------------------------------------
  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic emit_valid_q;
  /* verilator lint_on UNUSEDSIGNAL */

  scn_dma_rd_emit #(
      .NUM_CTX(NUM_CTX)
  ) u_emit (
      .clk                  (clk),
      .rst_n                (rst_n),
      .beat_fire            (beat_fire),
      .word_write           (word_write),
      .word_data            (word_data_packed),
      .beat_word_addr       (beat_spad[SpadAddrW-1:4]),
      .beat_ctx             (entry.ctx),
      .beat_high_prio       (entry.high_prio),
      .beat_job             (entry.job),
      .emit_free            (emit_free),
      .emit_valid           (emit_valid_q),
      .dma_spad_wr_req_valid(dma_spad_wr_req_valid),
      .dma_spad_wr_req      (dma_spad_wr_req),
      .spad_dma_wr_req_ready(spad_dma_wr_req_ready),
      .job_words_busy       (job_words_busy)
  );

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  always_comb begin
    ctx_busy = '0;
    for (int t = 0; t < int'(RD_TAGS); t++) begin
      if (tag_valid_q[t]) begin
        ctx_busy[tag_q[t].ctx[CtxIndexW-1:0]] = 1'b1;
      end
    end
    for (int j = 0; j < int'(NUM_JOBS); j++) begin
      if (job_words_busy[j]) begin
        ctx_busy[j/JobsPerCtx] = 1'b1;
      end
    end
  end

  assign tag_valid           = tag_valid_q;
  assign free_valid          = free_any;
  assign free.ctx            = tag_q[free_tag].ctx;
  assign free.low_class      = tag_q[free_tag].low_class;
  assign free.fetch          = tag_q[free_tag].fetch;
  assign free.job            = tag_q[free_tag].job;
  assign dma_cmd_fetch_valid = fetch_valid_q;
  assign read_bytes_valid    = read_bytes_valid_q;
  assign low_done_valid      = low_done_valid_q;
  assign error_valid         = beat_fire & beat_error & ~entry.fetch;
  assign error_job           = entry.job;

endmodule
