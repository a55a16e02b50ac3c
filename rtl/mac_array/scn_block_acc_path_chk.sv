// ============================================================================
// scn_block_acc_path_chk.sv
// Assertions for scn_block_acc_path
// ============================================================================

module scn_block_acc_path_chk #(
    parameter int unsigned GROUP = 8,
    parameter int unsigned ID_W  = 3
) (
    input logic             clk,
    input logic             rst_n,
    input logic [GROUP-1:0] bacc_path_span_valid,
    input logic [GROUP-1:0] bacc_path_tag_valid,
    input logic             norm_valid,
    input logic [ ID_W-1:0] norm_id,
    input logic [GROUP-1:0] path_bacc_acc_valid,
    input logic [GROUP-1:0] path_bacc_exchange
);

  // Cycles from the accumulator read in the add's first stage to the write
  localparam int unsigned LoopLatency = 5;
  // Cycles from a boundary at the path input to its exchange
  localparam int unsigned TagLatency = 10;

  // ----------------------------------------------------------------------------
  // One PE per slot
  // ----------------------------------------------------------------------------

  a_one_span_per_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(bacc_path_span_valid))
  else $error("%m: spans of two PEs in one cycle (%b)", bacc_path_span_valid);

  a_one_boundary_per_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(bacc_path_tag_valid))
  else $error("%m: boundaries of two PEs in one cycle (%b)", bacc_path_tag_valid);

  a_one_update_per_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(path_bacc_acc_valid))
  else $error("%m: two accumulator updates in one cycle");

  a_update_outside_exchange :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(|(path_bacc_acc_valid & path_bacc_exchange)))
  else $error("%m: update and exchange of one PE in one cycle");

  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {bacc_path_span_valid, bacc_path_tag_valid, path_bacc_acc_valid, path_bacc_exchange}
  ))
  else $error("%m: span path control unknown");

  // ----------------------------------------------------------------------------
  // Accumulator loop of each PE
  // ----------------------------------------------------------------------------

  // A PE's accumulator is read only when no update of that PE is in flight,
  // and a boundary enters only when the PE has no exchange in flight.
  logic [LoopLatency-1:0][GROUP-1:0] read_q;
  logic [ TagLatency-1:0][GROUP-1:0] tag_q;
  logic [      GROUP-1:0]            read_now;
  logic [      GROUP-1:0]            reads_in_flight;
  logic [      GROUP-1:0]            tags_in_flight;

  always_comb begin
    read_now        = '0;
    reads_in_flight = '0;
    tags_in_flight  = '0;
    if (norm_valid) begin
      read_now[norm_id] = 1'b1;
    end
    for (int stage = 0; stage < LoopLatency; stage++) begin
      reads_in_flight = reads_in_flight | read_q[stage];
    end
    for (int stage = 0; stage < TagLatency; stage++) begin
      tags_in_flight = tags_in_flight | tag_q[stage];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q <= '0;
      tag_q  <= '0;
    end else begin
      read_q <= {read_q[LoopLatency-2:0], read_now};
      tag_q  <= {tag_q[TagLatency-2:0], bacc_path_tag_valid};
    end
  end

  a_read_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) !(|(read_now & reads_in_flight)))
  else $error("%m: accumulator read while its update is in flight (%b)", read_now);

  a_write_matches_read :
  assert property (@(posedge clk) disable iff (!rst_n) path_bacc_acc_valid == read_q[LoopLatency-1])
  else $error("%m: update does not return to the PE that was read");

  a_exchange_matches_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) path_bacc_exchange == tag_q[TagLatency-1])
  else $error("%m: exchange does not return to the PE of its boundary");

  a_one_exchange_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) !(|(bacc_path_tag_valid & tags_in_flight)))
  else $error("%m: second boundary of a PE before its exchange");

  // ----------------------------------------------------------------------------
  // Cover
  // ----------------------------------------------------------------------------

  c_spans_in_adjacent_slots :
  cover property (@(posedge clk) disable iff (!rst_n)
      (|bacc_path_span_valid) ##1 (|bacc_path_span_valid));

  c_span_beside_boundary :
  cover property (@(posedge clk) disable iff (!rst_n)
      (|bacc_path_span_valid) && (|bacc_path_tag_valid));

endmodule

bind scn_block_acc_path scn_block_acc_path_chk #(
    .GROUP(GROUP),
    .ID_W (IdW)
) u_scn_block_acc_path_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .bacc_path_span_valid(bacc_path_span_valid),
    .bacc_path_tag_valid (bacc_path_tag_valid),
    .norm_valid          (norm_valid),
    .norm_id             (norm_id),
    .path_bacc_acc_valid (path_bacc_acc_valid),
    .path_bacc_exchange  (path_bacc_exchange)
);
