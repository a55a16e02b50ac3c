// ============================================================================
// scn_dma_wr_chk.sv
// Store path slot, order and buffer assertions
// ============================================================================

module scn_dma_wr_chk
  import scn_pkg::*;
  import scn_dma_pkg::*;
#(
    parameter  int unsigned NUM_CTX   = NumCtx,
    parameter  int unsigned WR_TAGS   = NumWriteTags,
    localparam int unsigned CtxIndexW = (NUM_CTX > 1) ? $clog2(NUM_CTX) : 1
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 issue_valid,
    input logic [CtxIndexW-1:0] issue_ctx,
    input logic                 issue_low,
    input logic [WriteTagW-1:0] issue_tag,
    input logic                 slot_free,
    input logic                 any_high,
    input logic [          4:0] lp_write_tags,
    input logic [          4:0] low_open_q,
    input logic [  WrSlots-1:0] slot_low,
    input logic [  NUM_CTX-1:0] stop,
    input logic [  NUM_CTX-1:0] token_negative,
    input logic [  NUM_CTX-1:0] token_unlimited,
    input logic [  WrSlots-1:0] slot_valid_q,
    input logic [  WrSlots-1:0] slot_filled_q,
    input logic [  WrSlots-1:0] slot_aw_q,
    input logic [  WrSlots-1:0] slot_aw_accepted_q,
    input logic [CtxIndexW-1:0] slot_ctx          [WrSlots],
    input logic [  WrSlotW-1:0] fill_slot_index,
    input logic [  WrSlotW-1:0] w_slot_index,
    input logic [  WrSlotW-1:0] aw_slot_index,
    input logic [  WrSlotW-1:0] drop_slot_index,
    input logic [    WrSlotW:0] alloc_pos_q,
    input logic [    WrSlotW:0] req_pos_q,
    input logic [    WrSlotW:0] fill_pos_q,
    input logic [    WrSlotW:0] w_push_pos_q,
    input logic [    WrSlotW:0] w_pop_pos_q,
    input logic                 fill_step,
    input logic                 w_read,
    input logic                 w_read_last,
    input logic                 aw_issue,
    input logic                 aw_drop,
    input logic                 aw_free,
    input logic [          1:0] aw_open_q,
    input logic [  WR_TAGS-1:0] wtag_valid_q,
    input logic                 b_valid,
    input logic                 b_event,
    input logic [WriteTagW-1:0] b_tag,
    input logic                 w_inflight_q,
    input logic                 w_fifo_in_ready
);

  localparam int unsigned LimitedWaitMax = 2;
  localparam int unsigned LowWaitMax = 2;
  localparam int unsigned LowLimitedWaitMax = 1;

  // --------------------------------------------------------------------------
  // Reference orders
  // --------------------------------------------------------------------------
  // Allocation age is taken from the rise of each slot valid, and address
  // order from each address issue, apart from the age and W order logic of
  // the store path. A slot is freed for at least one cycle before it is
  // taken again, so every allocation shows as a rise.
  logic [WrSlots-1:0] valid_prev_q;
  logic [WrSlots-1:0] alloc_rise;
  logic [WrSlots-1:0] alloc_older_q[WrSlots];
  logic [WrSlots-1:0] alloc_older  [WrSlots];
  logic [WrSlots-1:0] aw_before_q  [WrSlots];

  assign alloc_rise = slot_valid_q & ~valid_prev_q;

  always_comb begin
    for (int s = 0; s < int'(WrSlots); s++) begin
      for (int t = 0; t < int'(WrSlots); t++) begin
        alloc_older[s][t] = alloc_rise[t] ? (s != t) : (~alloc_rise[s] & alloc_older_q[s][t]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_prev_q <= '0;
      for (int s = 0; s < int'(WrSlots); s++) begin
        alloc_older_q[s] <= '0;
        aw_before_q[s]   <= '0;
      end
    end else begin
      valid_prev_q  <= slot_valid_q;
      alloc_older_q <= alloc_older;
      if (aw_issue) begin
        for (int s = 0; s < int'(WrSlots); s++) begin
          if (WrSlotW'(s) == aw_slot_index) begin
            aw_before_q[s] <= '0;
          end else begin
            aw_before_q[s][aw_slot_index] <= 1'b1;
          end
        end
      end
    end
  end

  // Token hold of each context: a limited context with a negative bucket,
  // or one that issued a write address in either of the last two cycles
  logic [        1:0]                recent_valid_q;
  logic [        1:0][CtxIndexW-1:0] recent_ctx_q;
  logic [NUM_CTX-1:0]                held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recent_valid_q <= '0;
      recent_ctx_q   <= '0;
    end else begin
      recent_valid_q <= {recent_valid_q[0], aw_issue};
      recent_ctx_q   <= {recent_ctx_q[0], slot_ctx[aw_slot_index]};
    end
  end

  always_comb begin
    for (int c = 0; c < int'(NUM_CTX); c++) begin
      held[c] = ~token_unlimited[c] &
                (token_negative[c] | (recent_valid_q[0] & (recent_ctx_q[0] == CtxIndexW'(c))) |
                 (recent_valid_q[1] & (recent_ctx_q[1] == CtxIndexW'(c))));
    end
  end

  // Low-priority writes from their address to their response, with the
  // class of each tag taken at issue
  logic [WR_TAGS-1:0] tag_low_q;
  logic [        4:0] low_open_ref_q;
  logic               low_up;
  logic               low_down;
  logic               low_room;

  assign low_up   = aw_issue & slot_low[aw_slot_index];
  assign low_down = b_event & tag_low_q[b_tag];
  assign low_room = !any_high || (low_open_ref_q < lp_write_tags);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_low_q      <= '0;
      low_open_ref_q <= '0;
    end else begin
      if (issue_valid) begin
        tag_low_q[issue_tag] <= issue_low;
      end
      low_open_ref_q <= low_open_ref_q + 5'(low_up) - 5'(low_down);
    end
  end

  // --------------------------------------------------------------------------
  // Slot views
  // --------------------------------------------------------------------------
  logic        [WrSlots-1:0] waiting;
  logic        [WrSlots-1:0] sendable;
  logic        [WrSlots-1:0] limited_wait;
  logic        [WrSlots-1:0] low_wait;
  logic        [WrSlots-1:0] low_capped;
  logic        [WrSlots-1:0] older_same_ctx;
  logic        [WrSlots-1:0] sent_before;
  logic        [WrSlots-1:0] older_sendable;
  int unsigned               limited_count;
  int unsigned               low_count;
  int unsigned               low_limited_count;

  always_comb begin
    limited_count     = 0;
    low_count         = 0;
    low_limited_count = 0;
    for (int s = 0; s < int'(WrSlots); s++) begin
      waiting[s] = slot_valid_q[s] & slot_filled_q[s] & ~slot_aw_q[s];
      sendable[s] = waiting[s] & ~stop[slot_ctx[s]] & ~held[slot_ctx[s]] &
                    (~slot_low[s] | low_room);
      limited_wait[s] = slot_valid_q[s] & ~slot_aw_q[s] & ~token_unlimited[slot_ctx[s]];
      low_wait[s] = slot_valid_q[s] & ~slot_aw_q[s] & slot_low[s];
      low_capped[s] = waiting[s] & slot_low[s] & ~stop[slot_ctx[s]] & ~held[slot_ctx[s]] &
                      ~low_room;
      limited_count = limited_count + 32'(limited_wait[s]);
      low_count = low_count + 32'(low_wait[s]);
      low_limited_count = low_limited_count + 32'(low_wait[s] & limited_wait[s]);
    end
    for (int s = 0; s < int'(WrSlots); s++) begin
      older_same_ctx[s] = waiting[s] & (slot_ctx[s] == slot_ctx[aw_slot_index]) &
                          (slot_low[s] == slot_low[aw_slot_index]) & alloc_older[s][aw_slot_index];
      sent_before[s] = slot_valid_q[s] & slot_aw_q[s] & aw_before_q[s][w_slot_index];
      older_sendable[s] = sendable[s] & alloc_older[s][aw_slot_index];
    end
  end

  // --------------------------------------------------------------------------
  // Admission
  // --------------------------------------------------------------------------
  a_issue_slot :
  assert property (@(posedge clk) disable iff (!rst_n) issue_valid |-> slot_free);

  a_issue_limited :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_valid && !token_unlimited[issue_ctx] |->
      limited_count <= LimitedWaitMax)
  else $error("%m: limited store took a buffer beside %0d limited stores", limited_count);

  // Slots without an address per context, and whether one of them belonged
  // to a limited context with a negative bucket in the cycle before
  int unsigned ctx_unsent_count[NUM_CTX];
  logic        any_two;
  logic        any_held;
  logic        any_held_q;

  always_comb begin
    any_two  = 1'b0;
    any_held = 1'b0;
    for (int c = 0; c < int'(NUM_CTX); c++) begin
      ctx_unsent_count[c] = 0;
    end
    for (int s = 0; s < int'(WrSlots); s++) begin
      if (slot_valid_q[s] && !slot_aw_q[s]) begin
        ctx_unsent_count[slot_ctx[s]]++;
        if (!token_unlimited[slot_ctx[s]] && token_negative[slot_ctx[s]]) any_held = 1'b1;
      end
    end
    for (int c = 0; c < int'(NUM_CTX); c++) begin
      if (ctx_unsent_count[c] > 1) any_two = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      any_held_q <= 1'b0;
    end else begin
      any_held_q <= any_held;
    end
  end

  a_issue_own :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_valid |-> ctx_unsent_count[issue_ctx] == 0 ||
                      (ctx_unsent_count[issue_ctx] == 1 && !any_two && !any_held_q))
  else
    $error(
        "%m: store took a buffer beside %0d of its context without an address",
        ctx_unsent_count[issue_ctx]
    );

  // A low-priority store leaves one slot to the high class, and a limited
  // one leaves a second
  a_issue_low :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_valid && issue_low |-> low_count <= LowWaitMax)
  else $error("%m: low-priority store took a buffer beside %0d such stores", low_count);

  a_issue_low_limited :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_valid && issue_low && !token_unlimited[issue_ctx] |->
      low_limited_count <= LowLimitedWaitMax);

  a_low_share :
  assert property (@(posedge clk) disable iff (!rst_n) low_count < WrSlots);

  a_order_ring :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((alloc_pos_q - fill_pos_q) <= (WrSlotW + 1)'(WrSlots)) &&
      ((req_pos_q - fill_pos_q) <= (alloc_pos_q - fill_pos_q)) &&
      ((w_push_pos_q - w_pop_pos_q) <= (WrSlotW + 1)'(WrSlots)));

  // --------------------------------------------------------------------------
  // Address order
  // --------------------------------------------------------------------------
  // An address is the oldest of its context and class, and a held context
  // holds up no other context
  a_aw_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_issue |-> waiting[aw_slot_index] && sendable[aw_slot_index]);

  a_aw_context_order :
  assert property (@(posedge clk) disable iff (!rst_n) aw_issue |-> older_same_ctx == '0)
  else $error("%m: write address passed an older store of its context");

  a_aw_oldest :
  assert property (@(posedge clk) disable iff (!rst_n) aw_issue |-> older_sendable == '0);

  a_aw_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sendable != '0) && aw_free && (aw_open_q <= 2'd1) |-> aw_issue)
  else $error("%m: write address held up while slot %b may send", sendable);

  a_aw_open :
  assert property (@(posedge clk) disable iff (!rst_n) aw_issue |-> aw_open_q <= 2'd1);

  // Low-priority writes at the write address stay below the limit of the
  // issue cycle while a high-priority context is enabled
  a_aw_low_cap :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_issue && slot_low[aw_slot_index] && any_high |-> low_open_ref_q < lp_write_tags)
  else $error("%m: low-priority write address beside %0d open", low_open_ref_q);

  a_low_open_count :
  assert property (@(posedge clk) disable iff (!rst_n) low_open_q == low_open_ref_q);

  a_drop :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_drop |-> waiting[drop_slot_index] && stop[slot_ctx[drop_slot_index]]);

  // --------------------------------------------------------------------------
  // Write data
  // --------------------------------------------------------------------------
  // Data leaves in address order, each burst after its address is accepted
  a_w_order :
  assert property (@(posedge clk) disable iff (!rst_n) w_read |-> sent_before == '0)
  else $error("%m: write data of slot %0d passed an earlier address", w_slot_index);

  a_drain_accepted :
  assert property (@(posedge clk) disable iff (!rst_n)
      w_read |-> slot_valid_q[w_slot_index] && slot_filled_q[w_slot_index] &&
      slot_aw_q[w_slot_index] && slot_aw_accepted_q[w_slot_index]);

  // Fill and drain never share a slot RAM in one cycle
  a_ram_port :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_step && w_read |-> fill_slot_index != w_slot_index);

  a_fill_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_step |-> slot_valid_q[fill_slot_index] && !slot_filled_q[fill_slot_index]);

  a_free_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_drop && w_read && w_read_last |-> drop_slot_index != w_slot_index);

  a_b_live :
  assert property (@(posedge clk) disable iff (!rst_n) b_valid |-> wtag_valid_q[b_tag]);

  a_w_room :
  assert property (@(posedge clk) disable iff (!rst_n) w_inflight_q |-> w_fifo_in_ready);

  // --------------------------------------------------------------------------
  // Cover
  // --------------------------------------------------------------------------
  c_two_open :
  cover property (@(posedge clk) disable iff (!rst_n) aw_issue && aw_open_q == 2'd1);

  c_low_passed :
  cover property (@(posedge clk) disable iff (!rst_n)
      aw_issue && !slot_low[aw_slot_index] && (low_capped != '0));

  c_low_at_cap :
  cover property (@(posedge clk) disable iff (!rst_n)
      any_high && (low_open_ref_q == lp_write_tags) && (lp_write_tags != '0));

  c_second_entry :
  cover property (@(posedge clk) disable iff (!rst_n)
      issue_valid && ctx_unsent_count[issue_ctx] == 1);

  // A slot that entered beside another of its context waits for tokens
  logic               second_issue_q;
  logic [WrSlots-1:0] second_q;
  logic [WrSlots-1:0] second_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second_issue_q <= 1'b0;
      second_q       <= '0;
    end else begin
      second_issue_q <= issue_valid && ctx_unsent_count[issue_ctx] == 1;
      for (int s = 0; s < int'(WrSlots); s++) begin
        if (alloc_rise[s]) second_q[s] <= second_issue_q;
      end
    end
  end

  always_comb begin
    for (int s = 0; s < int'(WrSlots); s++) begin
      second_held[s] = second_q[s] & slot_valid_q[s] & ~slot_aw_q[s] &
                       ~token_unlimited[slot_ctx[s]] & token_negative[slot_ctx[s]];
    end
  end

  c_second_held :
  cover property (@(posedge clk) disable iff (!rst_n) second_held != '0);

  c_limited_full :
  cover property (@(posedge clk) disable iff (!rst_n)
      slot_free && (limited_count > LimitedWaitMax));

endmodule

bind scn_dma_wr scn_dma_wr_chk #(
    .NUM_CTX(NUM_CTX),
    .WR_TAGS(WR_TAGS)
) u_scn_dma_wr_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .issue_valid       (issue_valid),
    .issue_ctx         (issue.ctx[CtxIndexW-1:0]),
    .issue_low         (issue.low_class),
    .issue_tag         (issue.tag),
    .slot_free         (slot_free),
    .any_high          (any_high),
    .lp_write_tags     (lp_write_tags),
    .low_open_q        (low_open_q),
    .slot_low          (slot_low),
    .stop              (stop),
    .token_negative    (token_negative),
    .token_unlimited   (token_unlimited),
    .slot_valid_q      (slot_valid_q),
    .slot_filled_q     (slot_filled_q),
    .slot_aw_q         (slot_aw_q),
    .slot_aw_accepted_q(slot_aw_accepted_q),
    .slot_ctx          (slot_ctx),
    .fill_slot_index   (fill_slot_index),
    .w_slot_index      (w_slot_index),
    .aw_slot_index     (aw_slot_index),
    .drop_slot_index   (drop_slot_index),
    .alloc_pos_q       (alloc_pos_q),
    .req_pos_q         (req_pos_q),
    .fill_pos_q        (fill_pos_q),
    .w_push_pos_q      (w_push_pos_q),
    .w_pop_pos_q       (w_pop_pos_q),
    .fill_step         (fill_step),
    .w_read            (w_read),
    .w_read_last       (w_read_last),
    .aw_issue          (aw_issue),
    .aw_drop           (aw_drop),
    .aw_free           (aw_free),
    .aw_open_q         (aw_open_q),
    .wtag_valid_q      (wtag_valid_q),
    .b_valid           (b_valid),
    .b_event           (b_event),
    .b_tag             (b_tag),
    .w_inflight_q      (w_inflight_q),
    .w_fifo_in_ready   (w_fifo_in_ready)
);
