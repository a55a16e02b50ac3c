// ============================================================================
// scn_vec_attn_load.sv
// Attention row entries and their scratch reads
// ============================================================================

module scn_vec_attn_load
  import scn_pkg::*;
#(
    parameter int unsigned LANES    = VecLanes,
    parameter int unsigned RD_LANES = VecRdLanes
) (
    input logic clk,
    input logic rst_n,

    // Attention rows from the array
    input  logic         arr_load_row_valid,
    output logic         load_arr_row_ready,
    input  scn_acc_row_t arr_load_row,

    // Entries, read in place by the serializer
    input  logic                                                   load_pop,
    output logic                                                   load_head,
    output logic         [1:0]                                     load_complete,
    output scn_acc_row_t [1:0]                                     load_row,
    output logic         [1:0][    RD_LANES-1:0][SpadWordBits-1:0] load_output,
    output logic         [1:0][SpadWordBits-1:0]                   load_values,

    // Scratchpad read lanes
    output logic          [RD_LANES-1:0]                   load_spad_req_valid,
    output scn_spad_req_t [RD_LANES-1:0]                   load_spad_req,
    input  logic          [RD_LANES-1:0]                   spad_load_req_ready,
    input  logic          [RD_LANES-1:0][SpadWordBits-1:0] spad_load_rdata,

    output logic [NumCtx-1:0] load_vec_busy
);

  localparam int unsigned Entries = 2;
  localparam int unsigned Words = RD_LANES + 1;
  localparam int unsigned ValueWord = RD_LANES;
  localparam int unsigned ValueLane = 0;
  localparam logic [SpadWordAddrW-1:0] ValuesOffset = SpadWordAddrW'(12'h600 >> 4);
  localparam logic [SpadWordBits-1:0] FirstValues = {32'd0, 32'd0, 32'd0, 32'hFF80_0000};

  if (LANES * Fp32W != RD_LANES * SpadWordBits) begin : g_lane_check
    $error("scn_vec_attn_load: one FP32 row must take one word per read lane");
  end

  typedef struct packed {
    logic valid;
    logic entry;
    logic values;
  } return_t;

  // ----------------------------------------------------------------------------
  // Entries
  // ----------------------------------------------------------------------------

  logic                                          head_q;
  logic                                          tail_q;
  logic         [Entries-1:0]                    used_q;
  logic         [Entries-1:0][        Words-1:0] have_q;
  logic         [Entries-1:0][        Words-1:0] issued_q;
  scn_acc_row_t [Entries-1:0]                    row_q;
  logic         [Entries-1:0][SpadWordAddrW-1:0] output_word_q;
  logic         [Entries-1:0][SpadWordAddrW-1:0] values_word_q;
  logic                                          take;
  logic                                          row_kept;
  logic                                          need_output;
  logic                                          need_values;
  logic         [  Words-1:0]                    need;

  // An entry can be refilled in the cycle its row leaves, which keeps rows
  // eight cycles apart when the reads return without a wait
  assign load_arr_row_ready = !used_q[tail_q] || (load_pop && head_q == tail_q);
  assign take = arr_load_row_valid && load_arr_row_ready;

  // Rows past m_valid are not written back, so nothing is read for them. The
  // first key tile starts from -Inf, +0.0 and a zero output block.
  assign row_kept = {1'b0, arr_load_row.row} < arr_load_row.info.m_valid;
  assign need_output = row_kept && !arr_load_row.info.attn.first_key
                    && arr_load_row.info.attn.op != EPI_ATTN_S;
  assign need_values = row_kept
                    && !(arr_load_row.info.attn.first_key && arr_load_row.info.attn.op == EPI_ATTN_S);
  assign need = {need_values, {RD_LANES{need_output}}};

  logic [RD_LANES-1:0] grant;
  logic [RD_LANES-1:0] grant_entry;
  logic [RD_LANES-1:0] grant_values;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q   <= 1'b0;
      tail_q   <= 1'b0;
      issued_q <= '0;
    end else begin
      if (load_pop) begin
        head_q <= !head_q;
      end
      if (take) begin
        tail_q           <= !tail_q;
        issued_q[tail_q] <= ~need;
      end
      for (int lane = 0; lane < RD_LANES; lane++) begin
        if (grant[lane]) begin
          if (grant_values[lane]) begin
            issued_q[grant_entry[lane]][ValueWord] <= 1'b1;
          end else begin
            issued_q[grant_entry[lane]][lane] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      row_q[tail_q] <= arr_load_row;
      output_word_q[tail_q] <= arr_load_row.info.attn.o_addr[SpadAddrW-1:4]
                             + SpadWordAddrW'(arr_load_row.row * arr_load_row.info.attn.o_pitch16);
      values_word_q[tail_q] <= arr_load_row.info.attn.scratch_addr[SpadAddrW-1:4] + ValuesOffset
                             + SpadWordAddrW'(arr_load_row.row);
    end
  end

  // ----------------------------------------------------------------------------
  // Requests
  // ----------------------------------------------------------------------------

  // Each lane serves the head entry first. Lane 0 reads the row values
  // before its output word. A request that is presented stays presented
  // until its grant, because an entry leaves only once all its data is in.
  logic [RD_LANES-1:0] req_entry;
  logic [RD_LANES-1:0] req_values;

  always_comb begin
    for (int lane = 0; lane < RD_LANES; lane++) begin
      logic head_values;
      logic other_values;
      logic head_wants;
      logic other_wants;
      head_values = lane == ValueLane && used_q[head_q] && !issued_q[head_q][ValueWord];
      other_values = lane == ValueLane && used_q[!head_q] && !issued_q[!head_q][ValueWord];
      head_wants = used_q[head_q] && (!issued_q[head_q][lane] || head_values);
      other_wants = used_q[!head_q] && (!issued_q[!head_q][lane] || other_values);
      req_entry[lane] = head_wants ? head_q : !head_q;
      req_values[lane] = head_wants ? head_values : other_values;
      load_spad_req_valid[lane] = head_wants || other_wants;
      load_spad_req[lane].ctx = row_q[req_entry[lane]].info.ctx;
      load_spad_req[lane].high_prio = row_q[req_entry[lane]].info.high_prio;
      load_spad_req[lane].write = 1'b0;
      load_spad_req[lane].wdata = '0;
      load_spad_req[lane].word_addr = req_values[lane] ? values_word_q[req_entry[lane]]
                                                       : output_word_q[req_entry[lane]]
                                                         + SpadWordAddrW'(lane);
    end
  end

  assign grant        = load_spad_req_valid & spad_load_req_ready;
  assign grant_entry  = req_entry;
  assign grant_values = req_values;

  // ----------------------------------------------------------------------------
  // Returns
  // ----------------------------------------------------------------------------

  return_t [RD_LANES-1:0][SpadRdLatency-1:0]                   return_q;
  logic    [ Entries-1:0][     RD_LANES-1:0][SpadWordBits-1:0] output_q;
  logic    [ Entries-1:0][ SpadWordBits-1:0]                   values_q;
  return_t [RD_LANES-1:0]                                      return_last;
  // Read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic    [RD_LANES-1:0]                                      return_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int lane = 0; lane < RD_LANES; lane++) begin
      return_last[lane]  = return_q[lane][SpadRdLatency-1];
      return_valid[lane] = return_last[lane].valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      return_q <= '0;
    end else begin
      for (int lane = 0; lane < RD_LANES; lane++) begin
        return_q[lane][0].valid  <= grant[lane];
        return_q[lane][0].entry  <= grant_entry[lane];
        return_q[lane][0].values <= grant_values[lane];
        for (int stage = 1; stage < SpadRdLatency; stage++) begin
          return_q[lane][stage] <= return_q[lane][stage-1];
        end
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Entry state
  // ----------------------------------------------------------------------------

  // The completion and busy flags leave this module from flops, so they are
  // formed from the state of the next cycle
  logic [Entries-1:0]            used_next;
  logic [Entries-1:0][Words-1:0] have_next;
  logic [ NumCtx-1:0]            busy_next;
  logic [Entries-1:0]            complete_q;
  logic [ NumCtx-1:0]            busy_q;

  always_comb begin
    used_next = used_q;
    have_next = have_q;
    if (load_pop) begin
      used_next[head_q] = 1'b0;
    end
    if (take) begin
      used_next[tail_q] = 1'b1;
      have_next[tail_q] = ~need;
    end
    for (int lane = 0; lane < RD_LANES; lane++) begin
      if (return_last[lane].valid) begin
        if (return_last[lane].values) begin
          have_next[return_last[lane].entry][ValueWord] = 1'b1;
        end else begin
          have_next[return_last[lane].entry][lane] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    busy_next = '0;
    for (int entry = 0; entry < Entries; entry++) begin
      if (used_next[entry]) begin
        if (take && tail_q == 1'(entry)) begin
          busy_next[arr_load_row.info.ctx] = 1'b1;
        end else begin
          busy_next[row_q[entry].info.ctx] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_q     <= '0;
      have_q     <= '0;
      complete_q <= '0;
      busy_q     <= '0;
    end else begin
      used_q <= used_next;
      have_q <= have_next;
      busy_q <= busy_next;
      for (int entry = 0; entry < Entries; entry++) begin
        complete_q[entry] <= used_next[entry] && have_next[entry] == '1;
      end
    end
  end

  // Read data arrives exactly SpadRdLatency cycles after the grant. Words
  // that are not read keep the start values of the first key tile.
  always_ff @(posedge clk) begin
    if (take) begin
      output_q[tail_q] <= '0;
      values_q[tail_q] <= FirstValues;
    end
    for (int lane = 0; lane < RD_LANES; lane++) begin
      if (return_last[lane].valid) begin
        if (return_last[lane].values) begin
          values_q[return_last[lane].entry] <= spad_load_rdata[lane];
        end else begin
          output_q[return_last[lane].entry][lane] <= spad_load_rdata[lane];
        end
      end
    end
  end

  assign load_head     = head_q;
  assign load_complete = complete_q;
  assign load_row      = row_q;
  assign load_output   = output_q;
  assign load_values   = values_q;
  assign load_vec_busy = busy_q;

endmodule
