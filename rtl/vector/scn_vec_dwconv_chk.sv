// ============================================================================
// scn_vec_dwconv_chk.sv
// Depthwise convolution handshake and queue assertions
// ============================================================================

module scn_vec_dwconv_chk
  import scn_pkg::*;
  import scn_vec_dwconv_pkg::*;
#(
    parameter int unsigned RD_LANES = VecRdLanes,
    parameter int unsigned ENTRIES  = 8
) (
    input logic                                                 clk,
    input logic                                                 rst_n,
    input logic                                                 job_dw_start,
    input logic                                                 item_valid,
    input logic                                                 item_ready,
    input scn_dw_item_t                                         item,
    input logic                                                 head_valid,
    input logic                                                 head_pop,
    /* verilator lint_off UNUSEDSIGNAL */
    input scn_dw_item_t                                         head,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic          [     RD_LANES-1:0]                    req_valid,
    input scn_spad_req_t [     RD_LANES-1:0]                    req,
    input logic          [     RD_LANES-1:0]                    req_ready,
    input logic          [$clog2(ENTRIES):0]                    write_ptr,
    input logic          [$clog2(ENTRIES):0]                    head_ptr,
    input logic          [     RD_LANES-1:0][$clog2(ENTRIES):0] issue_ptr,
    input logic                                                 sum_valid,
    input logic                                                 sum_bank,
    input logic          [  DwGroupRowW-1:0]                    sum_row,
    input logic          [      DwBanks-1:0][  DwGroupRows-1:0] final_rows,
    input logic          [      DwBanks-1:0]                    bank_busy,
    input logic                                                 row_valid,
    input logic                                                 row_take,
    input logic          [     RD_LANES-1:0]                    lane_read,
    input logic          [     RD_LANES-1:0][              2:0] read_slot,
    input logic          [     RD_LANES-1:0]                    held_word_valid,
    input logic          [     RD_LANES-1:0][              2:0] held_word_slot,
    input logic                                                 addend_read,
    input logic                                                 addend_bank,
    input logic          [  DwGroupRowW-1:0]                    addend_row,
    input logic                                                 held_sum_valid,
    input logic          [  DwGroupRowW-1:0]                    held_sum_row,
    input logic                                                 out_fetch,
    input logic          [              5:0]                    fetch_row,
    input logic          [              5:0]                    out_row
);

  localparam int unsigned PtrW = $clog2(ENTRIES) + 1;

  // ----------------------------------------------------------------------------
  // Handshakes
  // ----------------------------------------------------------------------------

  a_item_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      item_valid && !item_ready && !job_dw_start |=> item_valid && $stable(
      item
  ))
  else $error("%m: DWCONV item changed before it was taken");

  for (genvar lane = 0; lane < RD_LANES; lane++) begin : g_lane
    a_req_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        req_valid[lane] && !req_ready[lane] |=> req_valid[lane] && $stable(
        req[lane]
    ))
    else $error("%m: DWCONV read on lane %0d withdrawn before its grant", lane);

    // A lane never runs ahead of the items written or falls behind the head
    a_issue_in_queue :
    assert property (@(posedge clk) disable iff (!rst_n)
        PtrW'(issue_ptr[lane] - head_ptr) <= PtrW'(write_ptr - head_ptr))
    else $error("%m: lane %0d issue pointer left the queue", lane);

    // A held landing is written in the next cycle, so no read meets its bank
    // and no read wants its word before then
    a_held_word_bank_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        lane_read[lane] && held_word_valid[lane] |-> read_slot[lane][0] != held_word_slot[lane][0])
    else $error("%m: lane %0d read met its held landing's bank", lane);
  end

  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) head_pop |-> head_valid)
  else $error("%m: DWCONV item popped before its words arrived");

  a_row_take_valid :
  assert property (@(posedge clk) disable iff (!rst_n) row_take |-> row_valid)
  else $error("%m: DWCONV row taken before it was summed");

  // ----------------------------------------------------------------------------
  // Queue and banks
  // ----------------------------------------------------------------------------

  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      PtrW'(write_ptr - head_ptr) <= PtrW'(ENTRIES))
  else $error("%m: DWCONV item queue overflowed");

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_dw_start |-> write_ptr == head_ptr && !item_valid && bank_busy == '0)
  else $error("%m: DWCONV tile started while the previous one was in flight");

  // A sum never lands on a finished row that has not left
  a_sum_free_row :
  assert property (@(posedge clk) disable iff (!rst_n) sum_valid |-> !final_rows[sum_bank][sum_row])
  else $error("%m: DWCONV sum overwrote row %0d of bank %0d before it left", sum_row, sum_bank);

  a_group_bank_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_pop && !head.weight && head.first_tap && head.row == '0 |-> !bank_busy[head.bank])
  else $error("%m: DWCONV group started on a busy bank");

  // Sum RAM ports
  a_held_sum_part_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      addend_read && held_sum_valid |-> addend_row[0] != held_sum_row[0])
  else $error("%m: DWCONV addend read met the held sum's RAM");

  a_addend_after_sum :
  assert property (@(posedge clk) disable iff (!rst_n)
      addend_read && sum_valid |-> addend_bank != sum_bank || addend_row != sum_row)
  else $error("%m: DWCONV addend of row %0d read in the cycle its sum lands", addend_row);

  a_fetch_order :
  assert property (@(posedge clk) disable iff (!rst_n) out_fetch |-> fetch_row <= out_row + 6'd1)
  else $error("%m: DWCONV output row %0d read ahead of its slot", fetch_row);

  a_sum_bank_busy :
  assert property (@(posedge clk) disable iff (!rst_n) sum_valid |-> bank_busy[sum_bank])
  else $error("%m: DWCONV sum for a bank that no group holds");

endmodule

bind scn_vec_dwconv scn_vec_dwconv_chk #(
    .RD_LANES(RD_LANES)
) u_scn_vec_dwconv_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .job_dw_start   (job_dw_start),
    .item_valid     (item_valid),
    .item_ready     (item_ready),
    .item           (item),
    .head_valid     (head_valid),
    .head_pop       (head_pop),
    .head           (head),
    .req_valid      (dw_spad_req_valid),
    .req            (dw_spad_req),
    .req_ready      (spad_dw_req_ready),
    .write_ptr      (u_read.write_ptr_q),
    .head_ptr       (u_read.head_ptr_q),
    .issue_ptr      (u_read.issue_ptr_q),
    .sum_valid      (u_mac.valid_q[13]),
    .sum_bank       (u_mac.meta_q[13].bank),
    .sum_row        (u_mac.meta_q[13].row),
    .final_rows     (u_mac.final_q),
    .bank_busy      (u_mac.bank_busy_q),
    .row_valid      (dw_job_row_valid),
    .row_take       (job_dw_row_take),
    .lane_read      (u_read.lane_read),
    .read_slot      (u_read.read_slot_q),
    .held_word_valid(u_read.held_valid_q),
    .held_word_slot (u_read.held_slot_q),
    .addend_read    (u_mac.addend_read),
    .addend_bank    (u_mac.meta_q[7].bank),
    .addend_row     (u_mac.meta_q[7].row),
    .held_sum_valid (u_mac.held_valid_q),
    .held_sum_row   (u_mac.held_row_q),
    .out_fetch      (u_mac.out_fetch),
    .fetch_row      (u_mac.fetch_row_q),
    .out_row        (job_dw_out_row)
);
