// ============================================================================
// tb_mac_array.sv
// Matrix array test with skewed blocks, flush and restore
// ============================================================================

module tb_mac_array #(
    parameter int unsigned ROWS   = 4,
    parameter int unsigned COLS   = 16,
    parameter int unsigned BLOCKS = 200
);
  import scn_pkg::*;

  // ----------------------------------------------------------------------------
  // Settings
  // ----------------------------------------------------------------------------

  localparam int unsigned MaxCycles = 4_000_000;
  localparam int unsigned SkewDepth = (ROWS > COLS) ? ROWS : COLS;
  localparam int unsigned MaxBeats = 64;
  localparam int unsigned E2m1PerBeat = 4;
  localparam int unsigned SpanBeats = 8;
  localparam int unsigned Phases = 8;
  localparam int unsigned Fp8SpanBeats = 32;

  typedef enum int {
    BLOCK_INT8,
    BLOCK_E2M1,
    BLOCK_FP8,
    BLOCK_HALF
  } block_kind_e;

  // Exact E2M1 sums are kept in exact_units of 2^-4, which every span with a
  // combined scale exponent in [-2, 2] fills with integers.
  localparam int signed UnitExp = -4;

  typedef struct {
    logic                  valid;
    logic                  boundary;
    logic                  restore;
    logic                  span_start;
    logic                  half_start;
    scn_elem_fmt_e         fmt;
    scn_elem_fmt_e         b_fmt;
    scn_scale_mode_e       mode;
    logic [ROWS-1:0][15:0] a_data;
    logic [ROWS-1:0][7:0]  a_scale;
    logic [COLS-1:0][15:0] b_data;
    logic [COLS-1:0][7:0]  b_scale;
  } wave_t;

  typedef struct {
    scn_blk_info_t info;
    logic [4:0]    row;
    logic [31:0]   data[COLS];
  } row_t;

  // ----------------------------------------------------------------------------
  // DUT
  // ----------------------------------------------------------------------------

  logic                                   clk;
  logic                                   rst_n;
  scn_a_lane_t   [  ROWS-1:0]             stg_arr_a;
  scn_b_lane_t   [  COLS-1:0]             stg_arr_b;
  logic                                   stg_arr_blk_valid;
  scn_blk_info_t                          stg_arr_blk;
  logic                                   arr_stg_chain_ready;
  logic                                   stg_arr_restore_valid;
  logic          [  COLS-1:0][ Fp32W-1:0] stg_arr_restore_row;
  logic                                   arr_stg_restore_ready;
  logic                                   arr_vec_row_valid;
  logic                                   arr_vec_row_ready;
  scn_acc_row_t                           arr_vec_row;
  logic                                   arr_quant_save_valid;
  logic                                   arr_quant_save_ready;
  scn_acc_row_t                           arr_quant_save;
  logic          [NumCtx-1:0]             arr_fault_busy;
  logic          [NumCtx-1:0][EpochW-1:0] fault_all_epoch;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  scn_mac_array #(
      .ROWS(ROWS),
      .COLS(COLS)
  ) dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .stg_arr_a            (stg_arr_a),
      .stg_arr_b            (stg_arr_b),
      .stg_arr_blk_valid    (stg_arr_blk_valid),
      .stg_arr_blk          (stg_arr_blk),
      .arr_stg_chain_ready  (arr_stg_chain_ready),
      .stg_arr_restore_valid(stg_arr_restore_valid),
      .stg_arr_restore_row  (stg_arr_restore_row),
      .arr_stg_restore_ready(arr_stg_restore_ready),
      .arr_vec_row_valid    (arr_vec_row_valid),
      .arr_vec_row_ready    (arr_vec_row_ready),
      .arr_vec_row          (arr_vec_row),
      .arr_quant_save_valid (arr_quant_save_valid),
      .arr_quant_save_ready (arr_quant_save_ready),
      .arr_quant_save       (arr_quant_save),
      .arr_fault_busy       (arr_fault_busy),
      .fault_all_epoch      (fault_all_epoch)
  );

  // ----------------------------------------------------------------------------
  // Failure and watchdog
  // ----------------------------------------------------------------------------

  int unsigned cycles;
  int unsigned rows_checked;
  int unsigned blocks_checked;
  int unsigned restores_done;
  int unsigned ready_percent;
  int unsigned resets_done;

  task automatic fail(input string reason);
    $display("TEST mac_array FAIL: %s", reason);
    $fatal(1, reason);
  endtask

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > MaxCycles) begin
      fail("watchdog expired");
    end
  end

  // ----------------------------------------------------------------------------
  // Reference arithmetic
  // ----------------------------------------------------------------------------

  // Exact binary32 bits of value * 2^UnitExp for magnitudes below 2^24
  function automatic logic [31:0] units_to_f32(input longint value);
    longint        magnitude;
    int            top;
    logic   [31:0] bits;
    if (value == 0) begin
      return 32'h0;
    end
    magnitude = (value < 0) ? -value : value;
    top = 0;
    for (int bit_index = 0; bit_index < 63; bit_index++) begin
      if (magnitude[bit_index]) begin
        top = bit_index;
      end
    end
    if (top > 23) begin
      return 32'hDEAD_BEEF;
    end
    bits[31]    = (value < 0);
    bits[30:23] = 8'(top + UnitExp + 127);
    bits[22:0]  = 23'((magnitude << (23 - top)) & 64'h7F_FFFF);
    return bits;
  endfunction

  function automatic int e2m1_half_units(input logic [3:0] code);
    int magnitude;
    case (code[2:0])
      3'd0: magnitude = 0;
      3'd1: magnitude = 1;
      3'd2: magnitude = 2;
      3'd3: magnitude = 3;
      3'd4: magnitude = 4;
      3'd5: magnitude = 6;
      3'd6: magnitude = 8;
      default: magnitude = 12;
    endcase
    return code[3] ? -magnitude : magnitude;
  endfunction

  // FP8 element in units of its least significant bit (2^-9 or 2^-16)
  function automatic longint fp8_units(input logic [7:0] code, input scn_elem_fmt_e fmt);
    int     exponent;
    longint magnitude;
    if (fmt == ELEM_E5M2) begin
      exponent = int'(code[6:2]);
      magnitude = (exponent == 0) ? longint'(code[1:0]) : longint'({1'b1, code[1:0]}) << (exponent - 1);
    end else begin
      exponent = int'(code[6:3]);
      magnitude = (exponent == 0) ? longint'(code[2:0]) : longint'({1'b1, code[2:0]}) << (exponent - 1);
    end
    return code[7] ? -magnitude : magnitude;
  endfunction

  function automatic int fp8_lsb(input scn_elem_fmt_e fmt);
    return (fmt == ELEM_E5M2) ? -16 : -9;
  endfunction

  // FP8 code with an exponent field of at most three
  function automatic logic [7:0] small_fp8(input scn_elem_fmt_e fmt);
    logic [7:0] code;
    code = 8'($urandom());
    if (fmt == ELEM_E5M2) begin
      code[6:2] = 5'($urandom_range(0, 3));
    end else begin
      code[6:3] = 4'($urandom_range(0, 3));
    end
    return code;
  endfunction

  // E4M3 scale with exponent 9 or 10 and a random sign
  function automatic logic [7:0] small_e4m3_scale();
    return {1'($urandom()), 4'($urandom_range(9, 10)), 3'($urandom())};
  endfunction

  // E2M1 nibbles of magnitude at most 1.5
  function automatic logic [15:0] small_e2m1();
    logic [15:0] data;
    data = 16'($urandom());
    for (int pair = 0; pair < E2m1PerBeat; pair++) begin
      data[4*pair+2] = 1'b0;
    end
    return data;
  endfunction

  function automatic wave_t blank_wave();
    wave_t wave;
    wave.valid      = 1'b0;
    wave.boundary   = 1'b0;
    wave.restore    = 1'b0;
    wave.span_start = 1'b0;
    wave.half_start = 1'b0;
    wave.fmt        = ELEM_INT8;
    wave.b_fmt      = ELEM_INT8;
    wave.mode       = SCALE_NONE;
    wave.a_data     = '0;
    wave.a_scale    = '0;
    wave.b_data     = '0;
    wave.b_scale    = '0;
    return wave;
  endfunction

  // ----------------------------------------------------------------------------
  // Block generation
  // ----------------------------------------------------------------------------

  // A block holds its beats un-skewed, its restore values and its expected
  // accumulators.
  class block_c;
    wave_t                waves       [   $];
    block_kind_e          kind;
    logic                 restore;
    logic          [31:0] restore_bits[ROWS] [COLS];
    logic          [31:0] final_bits  [ROWS] [COLS];
    scn_blk_info_t        info;
  endclass

  // Scales are chosen so that every span value is an integer in units of
  // 2^UnitExp and every sum stays below 2^24 units, where FP32 is exact.
  function automatic block_c make_block(input int unsigned index, input logic restore,
                                        input logic minimum);
    block_c        block;
    longint        exact_units [ROWS][COLS];
    int unsigned   spans;
    int unsigned   beats;
    int unsigned   span_beats;
    int            a_base;
    int            b_base;
    int            scale_range;
    scn_elem_fmt_e a_fmt;
    scn_elem_fmt_e b_fmt;
    wave_t         wave;

    block               = new();
    block.kind          = block_kind_e'($urandom_range(0, 3));
    block.restore       = restore;
    block.info          = '0;
    block.info.ctx      = CtxW'($urandom_range(0, NumCtx - 1));
    block.info.epoch    = EpochW'($urandom());
    block.info.save     = ($urandom_range(0, 3) == 0);
    block.info.int_acc  = (block.kind == BLOCK_INT8);
    block.info.job_id   = JobIdW'(index);
    block.info.m_valid  = 6'($urandom_range(1, 32));
    block.info.n_valid  = 6'($urandom_range(1, 32));
    block.info.out_addr = SpadAddrW'($urandom());

    a_fmt               = ELEM_E2M1;
    b_fmt               = ELEM_E2M1;
    a_base              = 126;
    b_base              = 126;
    scale_range         = 2;
    span_beats          = SpanBeats;
    unique case (block.kind)
      BLOCK_INT8: begin
        a_fmt = ELEM_INT8;
        b_fmt = ELEM_INT8;
      end
      BLOCK_FP8: begin
        a_fmt       = ($urandom_range(0, 1) == 0) ? ELEM_E4M3 : ELEM_E5M2;
        b_fmt       = ($urandom_range(0, 1) == 0) ? ELEM_E4M3 : ELEM_E5M2;
        span_beats  = Fp8SpanBeats;
        // a_scale + b_scale - 254 = -(lsb_a + lsb_b) + UnitExp + k, k in 0..2
        a_base      = (254 - fp8_lsb(a_fmt) - fp8_lsb(b_fmt) + UnitExp) / 2;
        b_base      = 254 - fp8_lsb(a_fmt) - fp8_lsb(b_fmt) + UnitExp - a_base;
        scale_range = 1;
      end
      default: ;
    endcase

    if (block.kind == BLOCK_INT8) begin
      beats = minimum ? 1 : $urandom_range(1, MaxBeats);
      spans = 0;
    end else begin
      spans = minimum ? 1 : $urandom_range(1, MaxBeats / span_beats);
      beats = spans * span_beats;
    end

    for (int row = 0; row < ROWS; row++) begin
      for (int col = 0; col < COLS; col++) begin
        exact_units[row][col] = 0;
        if (!restore) begin
          block.restore_bits[row][col] = 32'h0;
        end else if (block.kind == BLOCK_INT8) begin
          block.restore_bits[row][col] = $urandom();
        end else begin
          exact_units[row][col] = longint'($urandom_range(0, 4000)) - 2000;
          block.restore_bits[row][col] = units_to_f32(exact_units[row][col]);
        end
      end
    end

    for (int beat = 0; beat < beats; beat++) begin
      wave = blank_wave();
      wave.valid = 1'b1;
      wave.boundary = (beat == 0);
      wave.restore = (beat == 0) && restore;
      wave.fmt = a_fmt;
      wave.b_fmt = b_fmt;
      wave.mode       = (block.kind == BLOCK_INT8) ? SCALE_NONE :
          (block.kind == BLOCK_HALF) ? SCALE_E4M3_16 : SCALE_E8M0_32;
      wave.span_start = (block.kind == BLOCK_INT8) ? (beat % 32 == 0) : (beat % span_beats == 0);
      wave.half_start = (block.kind == BLOCK_HALF) && (beat % (SpanBeats / 2) == 0);
      for (int row = 0; row < ROWS; row++) begin
        unique case (block.kind)
          BLOCK_INT8: wave.a_data[row] = 16'($urandom_range(0, 255));
          BLOCK_FP8:  wave.a_data[row] = 16'(small_fp8(a_fmt));
          BLOCK_HALF: wave.a_data[row] = small_e2m1();
          default:    wave.a_data[row] = 16'($urandom());
        endcase
        if (block.kind == BLOCK_HALF && wave.half_start) begin
          wave.a_scale[row] = small_e4m3_scale();
        end else if (block.kind != BLOCK_INT8 && wave.span_start) begin
          wave.a_scale[row] = 8'(a_base + int'($urandom_range(0, scale_range)));
        end
      end
      for (int col = 0; col < COLS; col++) begin
        unique case (block.kind)
          BLOCK_INT8: wave.b_data[col] = 16'($urandom_range(0, 255));
          BLOCK_FP8:  wave.b_data[col] = 16'(small_fp8(b_fmt));
          BLOCK_HALF: wave.b_data[col] = small_e2m1();
          default:    wave.b_data[col] = 16'($urandom());
        endcase
        if (block.kind == BLOCK_HALF && wave.half_start) begin
          wave.b_scale[col] = small_e4m3_scale();
        end else if (block.kind != BLOCK_INT8 && wave.span_start) begin
          wave.b_scale[col] = 8'(b_base + int'($urandom_range(0, scale_range)));
        end
      end
      block.waves.push_back(wave);
    end

    // Expected accumulators
    for (int row = 0; row < ROWS; row++) begin
      for (int col = 0; col < COLS; col++) begin
        if (block.kind == BLOCK_INT8) begin
          logic [31:0] total;
          total = block.restore_bits[row][col];
          foreach (block.waves[beat]) begin
            total += 32'($signed(block.waves[beat].a_data[row][7:0]) *
                         $signed(block.waves[beat].b_data[col][7:0]));
          end
          block.final_bits[row][col] = total;
        end else if (block.kind == BLOCK_FP8) begin
          for (int span = 0; span < int'(spans); span++) begin
            longint span_sum;
            int     shift;
            span_sum = 0;
            for (int beat = span * Fp8SpanBeats; beat < (span + 1) * Fp8SpanBeats; beat++) begin
              span_sum += fp8_units(block.waves[beat].a_data[row][7:0], a_fmt) *
                  fp8_units(block.waves[beat].b_data[col][7:0], b_fmt);
            end
            shift = int'(block.waves[span*Fp8SpanBeats].a_scale[row]) +
                int'(block.waves[span*Fp8SpanBeats].b_scale[col]) - 254 + fp8_lsb(a_fmt) +
                fp8_lsb(b_fmt) - UnitExp;
            exact_units[row][col] += span_sum <<< shift;
          end
          block.final_bits[row][col] = units_to_f32(exact_units[row][col]);
        end else if (block.kind == BLOCK_HALF) begin
          for (int half = 0; half < 2 * int'(spans); half++) begin
            longint       half_sum;
            logic   [7:0] a_code;
            logic   [7:0] b_code;
            longint       scale_product;
            int           first;
            first    = half * SpanBeats / 2;
            a_code   = block.waves[first].a_scale[row];
            b_code   = block.waves[first].b_scale[col];
            half_sum = 0;
            for (int beat = first; beat < first + int'(SpanBeats / 2); beat++) begin
              for (int pair = 0; pair < E2m1PerBeat; pair++) begin
                half_sum += e2m1_half_units(block.waves[beat].a_data[row][4*pair+:4]) *
                    e2m1_half_units(block.waves[beat].b_data[col][4*pair+:4]);
              end
            end
            // Units of 2^-2 times two E4M3 significands times 2^(ea + eb - 20)
            scale_product = longint'({1'b1, a_code[2:0]}) * longint'({1'b1, b_code[2:0]});
            if (a_code[7] ^ b_code[7]) begin
              scale_product = -scale_product;
            end
            exact_units[row][col] += (half_sum * scale_product) <<<
                (int'(a_code[6:3]) + int'(b_code[6:3]) - 18);
          end
          block.final_bits[row][col] = units_to_f32(exact_units[row][col]);
        end else begin
          for (int span = 0; span < int'(spans); span++) begin
            longint span_sum;
            int     exponent;
            span_sum = 0;
            for (int beat = span * SpanBeats; beat < (span + 1) * SpanBeats; beat++) begin
              for (int pair = 0; pair < E2m1PerBeat; pair++) begin
                span_sum += e2m1_half_units(block.waves[beat].a_data[row][4*pair+:4]) *
                    e2m1_half_units(block.waves[beat].b_data[col][4*pair+:4]);
              end
            end
            exponent = int'(block.waves[span*SpanBeats].a_scale[row]) +
                       int'(block.waves[span*SpanBeats].b_scale[col]) - 254;
            // A span sum is in exact_units of 2^-2, so it moves by exponent + 2
            exact_units[row][col] += span_sum <<< (exponent + 2);
          end
          block.final_bits[row][col] = units_to_f32(exact_units[row][col]);
        end
      end
    end
    return block;
  endfunction

  // ----------------------------------------------------------------------------
  // Skewed operand drive
  // ----------------------------------------------------------------------------

  wave_t history[SkewDepth];
  wave_t idle_wave;

  task automatic drive_wave(input wave_t wave);
    for (int depth = SkewDepth - 1; depth > 0; depth--) begin
      history[depth] = history[depth-1];
    end
    history[0] = wave;
    for (int row = 0; row < ROWS; row++) begin
      stg_arr_a[row]            = '0;
      stg_arr_a[row].valid      = history[row].valid;
      stg_arr_a[row].boundary   = history[row].boundary;
      stg_arr_a[row].restore    = history[row].restore;
      stg_arr_a[row].span_start = history[row].span_start;
      stg_arr_a[row].half_start = history[row].half_start;
      stg_arr_a[row].fmt        = history[row].fmt;
      stg_arr_a[row].scale_mode = history[row].mode;
      stg_arr_a[row].data       = history[row].a_data[row];
      stg_arr_a[row].scale      = history[row].a_scale[row];
    end
    for (int col = 0; col < COLS; col++) begin
      stg_arr_b[col]            = '0;
      stg_arr_b[col].valid      = history[col].valid;
      stg_arr_b[col].boundary   = history[col].boundary;
      stg_arr_b[col].span_start = history[col].span_start;
      stg_arr_b[col].half_start = history[col].half_start;
      stg_arr_b[col].fmt        = history[col].b_fmt;
      stg_arr_b[col].scale_mode = history[col].mode;
      stg_arr_b[col].data       = history[col].b_data[col];
      stg_arr_b[col].scale      = history[col].b_scale[col];
      // Combined B scale with both tensor scales 1.0, as the stager forms it
      if (history[col].mode == SCALE_E4M3_16 && history[col].half_start) begin
        logic [7:0] code;
        code                      = history[col].b_scale[col];
        stg_arr_b[col].scale_sign = code[7];
        stg_arr_b[col].scale_nan  = (code[6:0] == 7'h7F);
        stg_arr_b[col].scale_exp  = 11'(254 + ((code[6:3] == 4'd0) ? 1 : int'(code[6:3])));
        stg_arr_b[col].scale_sig  = 52'({code[6:3] != 4'd0, code[2:0]}) << 46;
      end
    end
  endtask

  // ----------------------------------------------------------------------------
  // Scoreboard
  // ----------------------------------------------------------------------------

  row_t expected[$];

  task automatic expect_block(input block_c block);
    row_t entry;
    for (int row = ROWS - 1; row >= 0; row--) begin
      entry.info = block.info;
      entry.row  = 5'(row);
      for (int col = 0; col < COLS; col++) begin
        entry.data[col] = block.final_bits[row][col];
      end
      expected.push_back(entry);
    end
  endtask

  task automatic check_row(input scn_acc_row_t actual, input logic save_path);
    row_t entry;
    if (expected.size() == 0) begin
      fail("row drained without a block");
    end
    entry = expected.pop_front();
    if (actual.info !== entry.info) begin
      fail($sformatf("row %0d of job %0d: block description differs", entry.row, entry.info.job_id
           ));
    end
    if (save_path !== entry.info.save) begin
      fail("row on the wrong output");
    end
    if (actual.row !== entry.row || actual.last_row !== (entry.row == 0)) begin
      fail($sformatf("row index %0d last %0b, expected %0d", actual.row, actual.last_row, entry.row
           ));
    end
    for (int col = 0; col < ArrayCols; col++) begin
      logic [31:0] want;
      want = (col < COLS) ? entry.data[col] : 32'h0;
      if (actual.data[col] !== want) begin
        fail($sformatf(
             "job %0d row %0d col %0d: %08h, expected %08h",
             entry.info.job_id,
             entry.row,
             col,
             actual.data[col],
             want
             ));
      end
    end
    rows_checked++;
    if (entry.row == 0) begin
      blocks_checked++;
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      if (arr_vec_row_valid && arr_vec_row_ready) begin
        check_row(arr_vec_row, 1'b0);
      end
      if (arr_quant_save_valid && arr_quant_save_ready) begin
        check_row(arr_quant_save, 1'b1);
      end
    end
  end

  // Output backpressure
  always @(posedge clk) begin
    #1;
    arr_vec_row_ready    = ($urandom_range(0, 99) < ready_percent);
    arr_quant_save_ready = ($urandom_range(0, 99) < ready_percent);
  end

  // ----------------------------------------------------------------------------
  // Restore feeder
  // ----------------------------------------------------------------------------

  // Rows go out in descending array row order, because the first row that
  // enters the chain travels to the bottom.
  logic [31:0] restore_rows[$][COLS];
  int unsigned restore_left;

  function automatic void drive_restore();
    stg_arr_restore_valid = rst_n && (restore_rows.size() != 0);
    for (int col = 0; col < COLS; col++) begin
      stg_arr_restore_row[col] = (restore_rows.size() != 0) ? restore_rows[0][col] : 32'hX;
    end
  endfunction

  always @(posedge clk) begin
    logic consumed;
    consumed = rst_n && stg_arr_restore_valid && arr_stg_restore_ready;
    #1;
    if (!rst_n) begin
      restore_rows.delete();
    end else if (consumed) begin
      void'(restore_rows.pop_front());
    end
    drive_restore();
  end

  task automatic queue_restore(input block_c block);
    logic [31:0] row_data[COLS];
    for (int row = ROWS - 1; row >= 0; row--) begin
      for (int col = 0; col < COLS; col++) begin
        row_data[col] = block.restore_bits[row][col];
      end
      restore_rows.push_back(row_data);
    end
    restores_done++;
    drive_restore();
  endtask

  // ----------------------------------------------------------------------------
  // Stager sequence
  // ----------------------------------------------------------------------------

  int unsigned reset_at;
  logic        aborted;
  block_c      pending;

  task automatic step(input wave_t wave);
    if (aborted) begin
      return;
    end
    drive_wave(wave);
    @(posedge clk);
    #1;
    if (reset_at != 0 && cycles >= reset_at) begin
      aborted = 1'b1;
      rst_n   = 1'b0;
      for (int depth = 0; depth < SkewDepth; depth++) begin
        history[depth] = idle_wave;
      end
      drive_wave(idle_wave);
      repeat ($urandom_range(2, 5)) @(posedge clk);
      #1;
      expected.delete();
      restore_rows.delete();
      drive_restore();
      resets_done++;
      rst_n = 1'b1;
    end
  endtask

  // A boundary waits for the chain, with bubbles in the meantime. It ends the
  // pending block, if there is one.
  task automatic send_boundary(input wave_t wave);
    while (!aborted && !arr_stg_chain_ready) begin
      step(idle_wave);
    end
    if (aborted) begin
      return;
    end
    stg_arr_blk_valid = (pending != null);
    stg_arr_blk       = (pending != null) ? pending.info : '0;
    if (pending != null) begin
      expect_block(pending);
    end
    step(wave);
    stg_arr_blk_valid = 1'b0;
    pending = null;
  endtask

  // Restore rows start only outside a running pass, so that all of them
  // land in one pass.
  task automatic load_restore(input block_c block, input logic own_pass);
    while (!aborted && (own_pass ? !arr_stg_chain_ready : arr_stg_restore_ready)) begin
      step(idle_wave);
    end
    if (aborted) begin
      return;
    end
    queue_restore(block);
    while (!aborted && restore_rows.size() != 0) begin
      step(idle_wave);
    end
  endtask

  // Phases past six send blocks of minimum K back to back, without bubbles
  task automatic run_phase(input int unsigned phase, input int unsigned blocks);
    wave_t  flush;
    block_c block;
    block_c next;
    logic   minimum;
    int     bubble_percent;

    aborted        = 1'b0;
    pending        = null;
    flush          = idle_wave;
    flush.boundary = 1'b1;

    // After a reset, the first block's restore pass starts in the first cycle
    minimum        = (phase > 6);
    bubble_percent = minimum ? 0 : 15;
    block          = make_block(phase * 1000, (phase % 2 == 0), minimum);
    if (block.restore) begin
      queue_restore(block);
      while (!aborted && restore_rows.size() != 0) begin
        step(idle_wave);
      end
    end

    for (int index = 0; index < int'(blocks) && !aborted; index++) begin
      send_boundary(block.waves[0]);
      for (int beat = 1; beat < block.waves.size() && !aborted; beat++) begin
        while (!aborted && $urandom_range(
            0, 99
        ) < bubble_percent) begin
          step(idle_wave);
        end
        step(block.waves[beat]);
      end
      pending = block;

      // Flush when no next tile is committed
      if ($urandom_range(0, 5) == 0 || index == int'(blocks) - 1) begin
        send_boundary(flush);
      end

      next = make_block(phase * 1000 + index + 1, ($urandom_range(0, 3) == 0), minimum);
      if (next.restore && index != int'(blocks) - 1) begin
        load_restore(next, ($urandom_range(0, 1) == 0));
      end
      block = next;
    end
  endtask

  // ----------------------------------------------------------------------------
  // Main sequence
  // ----------------------------------------------------------------------------

  initial begin
    cycles                = 0;
    rows_checked          = 0;
    blocks_checked        = 0;
    restores_done         = 0;
    resets_done           = 0;
    ready_percent         = 70;
    reset_at              = 0;
    rst_n                 = 1'b0;
    idle_wave             = blank_wave();
    stg_arr_blk_valid     = 1'b0;
    stg_arr_blk           = '0;
    stg_arr_restore_valid = 1'b0;
    pending               = null;
    fault_all_epoch       = '0;
    arr_vec_row_ready     = 1'b0;
    arr_quant_save_ready  = 1'b0;
    for (int depth = 0; depth < SkewDepth; depth++) begin
      history[depth] = idle_wave;
    end
    drive_wave(idle_wave);
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;

    for (int phase = 1; phase <= Phases; phase++) begin
      ready_percent = (phase % 3 == 0) ? 100 : 30 + 20 * (phase % 3);
      // Odd phases end in a reset in the middle of traffic
      reset_at = (phase % 2 == 1 && phase != Phases) ?
          cycles + $urandom_range(50, 50 + 40 * BLOCKS / Phases) : 0;
      run_phase(phase, BLOCKS / Phases);
      reset_at = 0;
      if (!aborted) begin
        repeat (ROWS * 40 + 400) begin
          step(idle_wave);
        end
        if (expected.size() != 0) begin
          fail($sformatf("phase %0d: %0d rows never drained", phase, expected.size()));
        end
        if (arr_fault_busy != '0) begin
          fail("busy flags set with the array empty");
        end
      end
    end

    if (resets_done == 0) begin
      fail("no reset landed in traffic");
    end
    if (blocks_checked < BLOCKS / 4) begin
      fail($sformatf("only %0d blocks checked", blocks_checked));
    end
    $display("checked %0d blocks, %0d rows, %0d restores, %0d resets", blocks_checked,
             rows_checked, restores_done, resets_done);
    $display("TEST mac_array PASS");
    $finish;
  end

endmodule
