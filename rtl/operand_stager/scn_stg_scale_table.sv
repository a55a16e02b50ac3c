// ============================================================================
// scn_stg_scale_table.sv
// Tensor scale product and its sixteen multiples
// ============================================================================

module scn_stg_scale_table #(
    parameter  int unsigned SigW   = 52,
    parameter  int unsigned ExpW   = 11,
    localparam int unsigned Slots  = 2,
    localparam int unsigned Multis = 16
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        start_valid,
    input  logic                        start_slot,
    input  logic [      31:0]           tensor_a,
    input  logic [      31:0]           tensor_b,
    output logic                        build_idle,
    output logic [ Slots-1:0]           table_ready,
    input  logic                        read_slot,
    output logic [Multis-1:0][SigW-1:0] read_multiple,
    output logic [  ExpW-1:0]           read_exp,
    output logic                        read_sign,
    output logic                        read_nan,
    output logic                        read_inf
);

  localparam int unsigned HalfW = 12;
  localparam int unsigned ProductW = 48;
  localparam int unsigned LowW = 26;
  localparam int unsigned HighW = SigW - LowW;

  typedef enum logic [2:0] {
    BuildIdle,
    BuildPartial,
    BuildMiddle,
    BuildLow,
    BuildHigh,
    BuildMultiples
  } build_state_e;

  typedef struct packed {
    logic            sign;
    logic            nan;
    logic infinite;
    logic [ExpW-1:0] exp;
  } product_info_t;

  // --------------------------------------------------------------------------
  // Operand decode
  // --------------------------------------------------------------------------

  logic [23:0] sig_a;
  logic [23:0] sig_b;
  logic [ 7:0] exp_a;
  logic [ 7:0] exp_b;
  logic        zero_a;
  logic        zero_b;
  logic        inf_a;
  logic        inf_b;
  logic        nan_a;
  logic        nan_b;

  assign exp_a  = (tensor_a[30:23] == 8'd0) ? 8'd1 : tensor_a[30:23];
  assign exp_b  = (tensor_b[30:23] == 8'd0) ? 8'd1 : tensor_b[30:23];
  assign sig_a  = {tensor_a[30:23] != 8'd0, tensor_a[22:0]};
  assign sig_b  = {tensor_b[30:23] != 8'd0, tensor_b[22:0]};
  assign zero_a = (tensor_a[30:0] == 31'd0);
  assign zero_b = (tensor_b[30:0] == 31'd0);
  assign inf_a  = (tensor_a[30:23] == 8'hFF) && (tensor_a[22:0] == 23'd0);
  assign inf_b  = (tensor_b[30:23] == 8'hFF) && (tensor_b[22:0] == 23'd0);
  assign nan_a  = (tensor_a[30:23] == 8'hFF) && (tensor_a[22:0] != 23'd0);
  assign nan_b  = (tensor_b[30:23] == 8'hFF) && (tensor_b[22:0] != 23'd0);

  // --------------------------------------------------------------------------
  // Build sequence
  // --------------------------------------------------------------------------

  build_state_e                 state_q;
  logic                         slot_q;
  logic          [   HalfW-1:0] a_low_q;
  logic          [   HalfW-1:0] a_high_q;
  logic          [   HalfW-1:0] b_low_q;
  logic          [   HalfW-1:0] b_high_q;
  logic          [ 2*HalfW-1:0] part_ll_q;
  logic          [ 2*HalfW-1:0] part_lh_q;
  logic          [ 2*HalfW-1:0] part_hl_q;
  logic          [ 2*HalfW-1:0] part_hh_q;
  logic          [   2*HalfW:0] middle_q;
  logic          [   2*HalfW:0] low_q;
  logic          [ProductW-1:0] product_q;
  logic          [    LowW-1:0] run_low_q;
  logic          [   HighW-1:0] run_high_q;
  logic          [         4:0] step_q;
  logic                         low_carry_q;
  product_info_t                info_pending_q;
  logic          [   HighW-1:0] high_sum;
  logic          [      LowW:0] low_sum;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= BuildIdle;
    end else begin
      unique case (state_q)
        BuildIdle:      if (start_valid) state_q <= BuildPartial;
        BuildPartial:   state_q <= BuildMiddle;
        BuildMiddle:    state_q <= BuildLow;
        BuildLow:       state_q <= BuildHigh;
        BuildHigh:      state_q <= BuildMultiples;
        BuildMultiples: if (step_q == 5'd16) state_q <= BuildIdle;
        default:        state_q <= BuildIdle;
      endcase
    end
  end

  // Operand capture and partial products
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q         <= 1'b0;
      a_low_q        <= '0;
      a_high_q       <= '0;
      b_low_q        <= '0;
      b_high_q       <= '0;
      info_pending_q <= '0;
    end else if (start_valid && (state_q == BuildIdle)) begin
      slot_q                  <= start_slot;
      a_low_q                 <= sig_a[HalfW-1:0];
      a_high_q                <= sig_a[2*HalfW-1:HalfW];
      b_low_q                 <= sig_b[HalfW-1:0];
      b_high_q                <= sig_b[2*HalfW-1:HalfW];
      info_pending_q.sign     <= tensor_a[31] ^ tensor_b[31];
      info_pending_q.nan      <= nan_a || nan_b || (inf_a && zero_b) || (inf_b && zero_a);
      info_pending_q.infinite <= inf_a || inf_b;
      info_pending_q.exp      <= ExpW'(exp_a) + ExpW'(exp_b);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      part_ll_q <= '0;
      part_lh_q <= '0;
      part_hl_q <= '0;
      part_hh_q <= '0;
    end else if (state_q == BuildPartial) begin
      part_ll_q <= a_low_q * b_low_q;
      part_lh_q <= a_low_q * b_high_q;
      part_hl_q <= a_high_q * b_low_q;
      part_hh_q <= a_high_q * b_high_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      middle_q <= '0;
    end else if (state_q == BuildMiddle) begin
      middle_q <= {1'b0, part_lh_q} + {1'b0, part_hl_q};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_q <= '0;
    end else if (state_q == BuildLow) begin
      low_q <= {1'b0, part_ll_q} + {1'b0, middle_q[HalfW-1:0], {HalfW{1'b0}}};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      product_q <= '0;
    end else if (state_q == BuildHigh) begin
      product_q[2*HalfW-1:0] <= low_q[2*HalfW-1:0];
      product_q[ProductW-1:2*HalfW] <= part_hh_q + 24'(middle_q[2*HalfW:HalfW])
                                       + 24'(low_q[2*HalfW]);
    end
  end

  // --------------------------------------------------------------------------
  // Multiples
  // --------------------------------------------------------------------------

  // Each multiple adds the product once more. The add is split in two halves
  // a cycle apart to keep each stage within one 32-bit add, so the high half
  // register trails the low half by one multiple.
  logic [SigW-1:0] product_wide;

  assign product_wide = SigW'(product_q);
  assign low_sum      = {1'b0, run_low_q} + {1'b0, product_wide[LowW-1:0]};
  assign high_sum     = run_high_q + product_wide[SigW-1:LowW] + HighW'(low_carry_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q      <= '0;
      run_low_q   <= '0;
      run_high_q  <= '0;
      low_carry_q <= 1'b0;
    end else if (state_q == BuildHigh) begin
      step_q      <= '0;
      run_low_q   <= '0;
      run_high_q  <= '0;
      low_carry_q <= 1'b0;
    end else if (state_q == BuildMultiples) begin
      step_q      <= step_q + 5'd1;
      run_low_q   <= low_sum[LowW-1:0];
      low_carry_q <= low_sum[LowW];
      if (step_q != 5'd0) begin
        run_high_q <= high_sum;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Tables
  // --------------------------------------------------------------------------

  logic          [Slots-1:0][Multis-1:0][ LowW-1:0] low_table_q;
  logic          [Slots-1:0][Multis-1:0][HighW-1:0] high_table_q;
  product_info_t [Slots-1:0]                        info_q;
  logic          [Slots-1:0]                        ready_q;

  // Step s writes the low half of multiple s and the high half of s - 1
  for (genvar x = 0; x < Slots; x++) begin : g_slot
    for (genvar m = 0; m < Multis; m++) begin : g_multiple
      always_ff @(posedge clk) begin
        if ((state_q == BuildMultiples) && (slot_q == 1'(x)) && (step_q == 5'(m))) begin
          low_table_q[x][m] <= run_low_q;
        end
        if ((state_q == BuildMultiples) && (slot_q == 1'(x)) && (step_q == 5'(m + 1))) begin
          high_table_q[x][m] <= run_high_q;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ready_q[x] <= 1'b0;
      end else if (start_valid && (start_slot == 1'(x))) begin
        ready_q[x] <= 1'b0;
      end else if ((state_q == BuildMultiples) && (step_q == 5'd16) && (slot_q == 1'(x))) begin
        ready_q[x] <= 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        info_q[x] <= '0;
      end else if ((state_q == BuildHigh) && (slot_q == 1'(x))) begin
        info_q[x] <= info_pending_q;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Read port
  // --------------------------------------------------------------------------

  for (genvar m = 0; m < Multis; m++) begin : g_read
    assign read_multiple[m] = {high_table_q[read_slot][m], low_table_q[read_slot][m]};
  end

  assign table_ready = ready_q;
  assign build_idle  = (state_q == BuildIdle);
  assign read_exp    = info_q[read_slot].exp;
  assign read_sign   = info_q[read_slot].sign;
  assign read_nan    = info_q[read_slot].nan;
  assign read_inf    = info_q[read_slot].infinite;

endmodule
