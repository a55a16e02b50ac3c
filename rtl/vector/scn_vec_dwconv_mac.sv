// ============================================================================
// scn_vec_dwconv_mac.sv
// Depthwise convolution products and row sums
// ============================================================================

module scn_vec_dwconv_mac
  import scn_pkg::*;
  import scn_vec_dwconv_pkg::*;
#(
    parameter int unsigned LANES    = VecLanes,
    parameter int unsigned RD_LANES = VecRdLanes
) (
    input logic clk,
    input logic rst_n,

    // Tile start
    input logic       job_mac_start,
    input logic [5:0] job_mac_m_valid,

    // Oldest item, then the words of the popped item and its pixel in FP32
    input  logic                                          read_mac_head_valid,
    output logic                                          mac_read_head_pop,
    /* verilator lint_off UNUSEDSIGNAL */
    input  scn_dw_item_t                                  read_mac_head,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [RD_LANES-1:0][SpadWordBits-1:0] read_mac_pop_words,
    input  logic         [   LANES-1:0][       Fp32W-1:0] job_mac_pixel,

    // Output rows in tile order
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [      5:0]            job_mac_out_row,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                        mac_job_row_valid,
    input  logic                        job_mac_row_take,
    output logic [LANES-1:0][Fp32W-1:0] mac_job_row_data,

    output logic mac_job_busy
);

  localparam int unsigned MulStages = 7;
  localparam int unsigned AddStages = 5;
  localparam int unsigned AddStage = 1 + MulStages;
  localparam int unsigned ReadStage = AddStage - 1;
  localparam int unsigned SumStage = AddStage + AddStages;
  localparam int unsigned WordLanes = SpadWordBits / Fp32W;
  localparam int unsigned RowBits = LANES * Fp32W;
  localparam int unsigned SumParts = 2;
  localparam int unsigned PartWords = DwBanks * DwGroupRows / SumParts;
  localparam int unsigned PartAddrW = $clog2(PartWords);
  localparam logic [Fp32W-1:0] FpMinusZero = 32'h8000_0000;

  if (LANES * Fp32W != RD_LANES * SpadWordBits) begin : g_lane_check
    $error("scn_vec_dwconv_mac: one kernel position must take one word per read lane");
  end

  typedef struct packed {
    logic                   first_tap;
    logic                   last_tap;
    logic                   bank;
    logic [DwGroupRowW-1:0] row;
  } meta_t;

  // Sum RAM word of a row: the group bank and the row without its parity
  function automatic logic [PartAddrW-1:0] part_addr(input logic bank,
                                                     input logic [DwGroupRowW-2:0] row_pair);
    return {bank, row_pair};
  endfunction

  // ----------------------------------------------------------------------------
  // Item pop
  // ----------------------------------------------------------------------------

  // The first pixel of a group waits until the rows of its bank have left,
  // because its sum overwrites them
  logic [DwBanks-1:0] bank_busy_q;
  logic               group_start;
  logic               pixel_pop;
  logic               weight_pop;

  assign group_start = !read_mac_head.weight && read_mac_head.first_tap && read_mac_head.row == '0;
  assign mac_read_head_pop = read_mac_head_valid
                          && !(group_start && bank_busy_q[read_mac_head.bank]);
  assign pixel_pop = mac_read_head_pop && !read_mac_head.weight;
  assign weight_pop = mac_read_head_pop && read_mac_head.weight;

  // The words of a popped item arrive from the queue banks a cycle later
  logic  pixel_pop_q;
  logic  weight_pop_q;
  logic  padded_pop_q;
  meta_t meta_pop_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pixel_pop_q  <= 1'b0;
      weight_pop_q <= 1'b0;
    end else begin
      pixel_pop_q  <= pixel_pop;
      weight_pop_q <= weight_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (pixel_pop) begin
      padded_pop_q         <= read_mac_head.padded;
      meta_pop_q.first_tap <= read_mac_head.first_tap;
      meta_pop_q.last_tap  <= read_mac_head.last_tap;
      meta_pop_q.bank      <= read_mac_head.bank;
      meta_pop_q.row       <= read_mac_head.row;
    end
  end

  logic [LANES-1:0][Fp32W-1:0] weight_q;
  logic [LANES-1:0][Fp32W-1:0] pixel_s1;
  logic [LANES-1:0][Fp32W-1:0] weight_s1;

  always_ff @(posedge clk) begin
    if (weight_pop_q) begin
      for (int lane = 0; lane < LANES; lane++) begin
        weight_q[lane] <= read_mac_pop_words[lane/WordLanes][Fp32W*(lane%WordLanes)+:Fp32W];
      end
    end
  end

  // A padded position enters as +0.0, so an infinite weight still gives NaN
  always_ff @(posedge clk) begin
    if (pixel_pop_q) begin
      pixel_s1  <= padded_pop_q ? '0 : job_mac_pixel;
      weight_s1 <= weight_q;
    end
  end

  // ----------------------------------------------------------------------------
  // Stage tags
  // ----------------------------------------------------------------------------

  logic  [SumStage:1] valid_q;
  meta_t [SumStage:1] meta_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[SumStage-1:1], pixel_pop_q};
    end
  end

  always_ff @(posedge clk) begin
    meta_q[1] <= meta_pop_q;
    for (int stage = 2; stage <= SumStage; stage++) begin
      meta_q[stage] <= meta_q[stage-1];
    end
  end

  // ----------------------------------------------------------------------------
  // Sum RAMs
  // ----------------------------------------------------------------------------

  // Rows of both group banks sit in two single-port RAMs, even rows in part
  // 0 and odd rows in part 1. Addend reads and sum writes each step through
  // the rows in order, so they alternate parts. A sum that meets the addend
  // read of its part waits one cycle in the held row, where the next read
  // and the next sum go to the other part. Output reads take a part that
  // neither uses.
  logic                                  addend_read;
  logic                                  sum_write;
  logic                                  sum_blocked;
  logic                                  held_valid_q;
  logic                                  held_bank_q;
  logic [DwGroupRowW-1:0]                held_row_q;
  logic [    RowBits-1:0]                held_sum_q;
  logic [   SumParts-1:0][  RowBits-1:0] part_rdata;
  logic [   SumParts-1:0]                part_read;
  logic [   SumParts-1:0]                part_held;
  logic [   SumParts-1:0]                part_sum;
  logic [   SumParts-1:0]                part_free;
  logic [   SumParts-1:0]                part_out;
  logic [   SumParts-1:0][PartAddrW-1:0] part_address;
  logic [      LANES-1:0][    Fp32W-1:0] product_s8;
  logic [      LANES-1:0][    Fp32W-1:0] addend_s8;
  logic [      LANES-1:0][    Fp32W-1:0] sum_s13;
  logic [    RowBits-1:0]                addend_row;
  logic [  PartAddrW-1:0]                read_addr;
  logic [  PartAddrW-1:0]                held_addr;
  logic [  PartAddrW-1:0]                sum_addr;

  // Output read state, defined with the output rows below
  logic                                  out_fetch;
  logic                                  out_fetch_part;
  logic [  PartAddrW-1:0]                out_fetch_addr;

  assign addend_read = valid_q[ReadStage] && !meta_q[ReadStage].first_tap;
  assign sum_write = valid_q[SumStage];
  assign sum_blocked = sum_write
                    && (addend_read && meta_q[ReadStage].row[0] == meta_q[SumStage].row[0]
                        || held_valid_q && held_row_q[0] == meta_q[SumStage].row[0]);

  assign read_addr = part_addr(meta_q[ReadStage].bank, meta_q[ReadStage].row[DwGroupRowW-1:1]);
  assign held_addr = part_addr(held_bank_q, held_row_q[DwGroupRowW-1:1]);
  assign sum_addr = part_addr(meta_q[SumStage].bank, meta_q[SumStage].row[DwGroupRowW-1:1]);

  for (genvar part = 0; part < SumParts; part++) begin : g_part
    assign part_read[part] = addend_read && meta_q[ReadStage].row[0] == 1'(part);
    assign part_held[part] = held_valid_q && held_row_q[0] == 1'(part);
    assign part_sum[part] = sum_write && !sum_blocked && meta_q[SumStage].row[0] == 1'(part);
    assign part_free[part] = !part_read[part] && !part_held[part] && !part_sum[part];
    assign part_out[part] = out_fetch && out_fetch_part == 1'(part);
    assign part_address[part] = part_read[part] ? read_addr
                              : part_held[part] ? held_addr
                              : part_sum[part] ? sum_addr : out_fetch_addr;

    scn_sram_sp #(
        .WORDS(PartWords),
        .WIDTH(RowBits)
    ) u_sums (
        .clk  (clk),
        .rst_n(rst_n),
        .ce   (part_read[part] || part_held[part] || part_sum[part] || part_out[part]),
        .we   (part_held[part] || part_sum[part]),
        .addr (part_address[part]),
        .wdata(part_held[part] ? held_sum_q : sum_s13),
        .rdata(part_rdata[part])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_valid_q <= 1'b0;
    end else begin
      held_valid_q <= sum_blocked;
    end
  end

  always_ff @(posedge clk) begin
    if (sum_blocked) begin
      held_bank_q <= meta_q[SumStage].bank;
      held_row_q  <= meta_q[SumStage].row;
      held_sum_q  <= sum_s13;
    end
  end

  // ----------------------------------------------------------------------------
  // Lanes
  // ----------------------------------------------------------------------------

  // A sum is read for the next kernel position at least nine items after it
  // was written, which covers the five add stages, the held row and the
  // read cycle
  assign addend_row = part_rdata[meta_q[AddStage].row[0]];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    // The first kernel position adds -0.0, which leaves every product as it is
    assign addend_s8[lane] = meta_q[AddStage].first_tap ? FpMinusZero
                           : addend_row[Fp32W*lane+:Fp32W];

    scn_vec_fmul u_fmul (
        .clk           (clk),
        .rst_n         (rst_n),
        .fmul_enable   (1'b1),
        .fmul_a_s0     (pixel_s1[lane]),
        .fmul_b_s0     (weight_s1[lane]),
        .fmul_result_s7(product_s8[lane])
    );

    scn_vec_fadd u_fadd (
        .clk           (clk),
        .rst_n         (rst_n),
        .fadd_enable   (1'b1),
        .fadd_a_s0     (product_s8[lane]),
        .fadd_b_s0     (addend_s8[lane]),
        .fadd_result_s5(sum_s13[lane])
    );
  end

  // ----------------------------------------------------------------------------
  // Output rows
  // ----------------------------------------------------------------------------

  // Rows leave in tile order through one slot per part. A final sum whose
  // row is the next to leave and whose slot is free goes straight into the
  // slot, so a group that is taken at once never reads its RAM rows back.
  // Otherwise the row is read from its RAM when the part is free. Rows of
  // groups past m_valid were never summed and leave as zero.
  logic [   DwGroupW-1:0]                  last_group_q;
  logic [    DwBanks-1:0][DwGroupRows-1:0] final_q;
  logic [            5:0]                  fetch_row_q;
  logic [   DwGroupW-1:0]                  fetch_group;
  logic [DwGroupRowW-1:0]                  fetch_index;
  logic                                    fetch_live;
  logic                                    fetch_slot_free;
  logic                                    fetch_q;
  logic                                    fetch_part_q;
  logic                                    capture;
  logic [   SumParts-1:0]                  slot_valid_q;
  logic [   SumParts-1:0][    RowBits-1:0] slot_row_q;
  logic [   DwGroupW-1:0]                  out_group;
  logic [DwGroupRowW-1:0]                  out_index;
  logic                                    out_live;
  logic                                    out_bank;

  always_ff @(posedge clk) begin
    if (job_mac_start) begin
      last_group_q <= DwGroupW'((job_mac_m_valid - 6'd1) >> DwGroupRowW);
    end
  end

  assign fetch_group = fetch_row_q[DwGroupRowW+:DwGroupW];
  assign fetch_index = fetch_row_q[DwGroupRowW-1:0];
  assign fetch_live = !fetch_row_q[5] && fetch_group <= last_group_q;
  assign fetch_slot_free = !slot_valid_q[fetch_index[0]]
                        && !(fetch_q && fetch_part_q == fetch_index[0]);
  assign capture = fetch_live && fetch_slot_free && sum_write && meta_q[SumStage].last_tap
                && meta_q[SumStage].bank == fetch_group[0] && meta_q[SumStage].row == fetch_index;
  assign out_fetch_part = fetch_index[0];
  assign out_fetch_addr = part_addr(fetch_group[0], fetch_index[DwGroupRowW-1:1]);
  assign out_fetch = fetch_live && fetch_slot_free && final_q[fetch_group[0]][fetch_index]
                  && part_free[out_fetch_part];

  assign out_group = job_mac_out_row[DwGroupRowW+:DwGroupW];
  assign out_index = job_mac_out_row[DwGroupRowW-1:0];
  assign out_bank = out_group[0];
  assign out_live = out_group <= last_group_q;
  assign mac_job_row_valid = !out_live || slot_valid_q[out_index[0]];
  assign mac_job_row_data = out_live ? slot_row_q[out_index[0]] : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_row_q  <= '0;
      fetch_q      <= 1'b0;
      slot_valid_q <= '0;
    end else begin
      if (job_mac_start) begin
        fetch_row_q <= '0;
      end else if (out_fetch || capture) begin
        fetch_row_q <= fetch_row_q + 6'd1;
      end
      fetch_q <= out_fetch;
      if (fetch_q) begin
        slot_valid_q[fetch_part_q] <= 1'b1;
      end
      if (capture) begin
        slot_valid_q[fetch_index[0]] <= 1'b1;
      end
      if (job_mac_row_take && out_live) begin
        slot_valid_q[out_index[0]] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (out_fetch) begin
      fetch_part_q <= out_fetch_part;
    end
    if (fetch_q) begin
      slot_row_q[fetch_part_q] <= part_rdata[fetch_part_q];
    end
    if (capture) begin
      slot_row_q[fetch_index[0]] <= sum_s13;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      final_q     <= '0;
      bank_busy_q <= '0;
    end else begin
      if (sum_write && meta_q[SumStage].last_tap && !capture) begin
        final_q[meta_q[SumStage].bank][meta_q[SumStage].row] <= 1'b1;
      end
      if (out_fetch) begin
        final_q[fetch_group[0]][fetch_index] <= 1'b0;
      end
      if (pixel_pop && group_start) begin
        bank_busy_q[read_mac_head.bank] <= 1'b1;
      end
      if (job_mac_row_take && out_live && out_index == DwGroupRowW'(DwGroupRows - 1)) begin
        bank_busy_q[out_bank] <= 1'b0;
      end
    end
  end

  assign mac_job_busy = pixel_pop_q || weight_pop_q || valid_q != '0 || held_valid_q
                     || bank_busy_q != '0;

endmodule
