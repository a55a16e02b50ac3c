// ============================================================================
// scn_stg_wave.sv
// Operand word buffers and unskewed wavefront assembly
// ============================================================================

module scn_stg_wave
  import scn_pkg::*;
#(
    parameter  int unsigned Rows       = ArrayRows,
    parameter  int unsigned Cols       = ArrayCols,
    parameter  int unsigned RowDepth   = 3,
    parameter  int unsigned KnDepth    = 8,
    parameter  int unsigned ScaleDepth = 3,
    localparam int unsigned KnFifos    = 4,
    localparam int unsigned ScaleBufs  = 2,
    localparam int unsigned CycleW     = TileKW,
    localparam int unsigned SigW       = 52,
    localparam int unsigned ExpW       = 11
) (
    input logic clk,
    input logic rst_n,

    // Buffer fill
    input  logic [     Rows-1:0]                   a_reserve,
    input  logic [     Rows-1:0]                   a_write,
    input  logic [     Rows-1:0]                   a_write_tag,
    input  logic [     Rows-1:0][SpadWordBits-1:0] a_write_word,
    output logic [     Rows-1:0]                   a_room,
    input  logic [     Cols-1:0]                   b_reserve,
    input  logic [     Cols-1:0]                   b_write,
    input  logic [     Cols-1:0]                   b_write_tag,
    input  logic [     Cols-1:0][SpadWordBits-1:0] b_write_word,
    output logic [     Cols-1:0]                   b_room,
    input  logic [  KnFifos-1:0]                   kn_reserve,
    input  logic [  KnFifos-1:0]                   kn_write,
    input  logic [  KnFifos-1:0]                   kn_write_tag,
    input  logic [  KnFifos-1:0][SpadWordBits-1:0] kn_write_word,
    output logic [  KnFifos-1:0]                   kn_room,
    input  logic [ScaleBufs-1:0]                   sa_reserve,
    input  logic [ScaleBufs-1:0]                   sa_write,
    input  logic [ScaleBufs-1:0]                   sa_write_tag,
    input  logic [ScaleBufs-1:0][SpadWordBits-1:0] sa_write_word,
    output logic [ScaleBufs-1:0]                   sa_room,
    input  logic [ScaleBufs-1:0]                   sb_reserve,
    input  logic [ScaleBufs-1:0]                   sb_write,
    input  logic [ScaleBufs-1:0]                   sb_write_tag,
    input  logic [ScaleBufs-1:0][SpadWordBits-1:0] sb_write_word,
    output logic [ScaleBufs-1:0]                   sb_room,
    input  logic                                   dead_valid,
    input  logic                                   dead_tag,
    output logic                                   dead_held,

    // Current tile position
    input  logic                         cur_slot,
    input  logic            [CycleW-1:0] cur_cycle,
    input  scn_elem_fmt_e                cur_a_fmt,
    input  scn_elem_fmt_e                cur_b_fmt,
    input  scn_scale_mode_e              cur_scale_mode,
    input  logic                         cur_b_kn,
    input  logic            [TileKW-1:0] cur_k_len,
    input  logic            [       5:0] cur_m_valid,
    input  logic            [       5:0] cur_n_valid,
    input  logic            [       5:0] cur_row_words,
    input  logic            [       5:0] cur_scale_blocks,
    output logic                         cur_data_ready,

    // Combined B scale of the current tile
    input logic [    15:0][SigW-1:0] table_multiple,
    input logic [ExpW-1:0]           table_exp,
    input logic                      table_sign,
    input logic                      table_nan,
    input logic                      table_inf,

    // Wavefront
    input  logic                   emit_valid,
    input  logic                   emit_boundary,
    input  logic                   emit_restore,
    input  logic                   flush_valid,
    output scn_a_lane_t [Rows-1:0] wave_a,
    output scn_b_lane_t [Cols-1:0] wave_b
);

  // --------------------------------------------------------------------------
  // Position decode
  // --------------------------------------------------------------------------

  logic              fp4;
  logic [       5:0] word_index;
  logic              word_last;
  logic              word_live;
  logic              span_start;
  logic              half_start;
  logic              block_start;
  logic [CycleW-1:0] block_index;
  logic              block_live;
  logic [       3:0] element_live;
  logic [CycleW+1:0] element_base;
  logic              kn_high_live;
  logic [       1:0] kn_pair;

  assign fp4 = (cur_a_fmt == ELEM_E2M1);
  assign word_index = fp4 ? 6'(cur_cycle >> 3) : 6'(cur_cycle >> 4);
  assign word_last = fp4 ? (cur_cycle[2:0] == 3'd7) : (cur_cycle[3:0] == 4'd15);
  assign word_live = (word_index < cur_row_words);
  assign span_start = fp4 ? (cur_cycle[2:0] == 3'd0) : (cur_cycle[4:0] == 5'd0);
  assign half_start   = (cur_scale_mode == SCALE_E4M3_16)
                        && (fp4 ? (cur_cycle[1:0] == 2'd0) : (cur_cycle[3:0] == 4'd0));
  assign block_start  = (cur_scale_mode == SCALE_E4M3_16) ? half_start
                        : ((cur_scale_mode == SCALE_E8M0_32) && span_start);
  assign block_index  = (cur_scale_mode == SCALE_E4M3_16)
                        ? (fp4 ? (cur_cycle >> 2) : (cur_cycle >> 4))
                        : (fp4 ? (cur_cycle >> 3) : (cur_cycle >> 5));
  assign block_live = block_start && (block_index < CycleW'(cur_scale_blocks));
  assign element_base = fp4 ? {cur_cycle, 2'b00} : {2'b00, cur_cycle};
  assign kn_high_live = (cur_n_valid > 6'd16);
  assign kn_pair = {cur_cycle[0], 1'b0};

  for (genvar j = 0; j < 4; j++) begin : g_element_live
    assign element_live[j] = ((element_base + (CycleW + 2)'(j)) < (CycleW + 2)'(cur_k_len))
                             && (fp4 || (j == 0));
  end

  // --------------------------------------------------------------------------
  // Buffers
  // --------------------------------------------------------------------------

  logic [     Rows-1:0]                   a_head_valid;
  logic [     Rows-1:0]                   a_head_tag;
  logic [     Rows-1:0][SpadWordBits-1:0] a_head_word;
  logic [     Rows-1:0]                   a_pop;
  logic [     Rows-1:0]                   a_dead_held;
  logic [     Cols-1:0]                   b_head_valid;
  logic [     Cols-1:0]                   b_head_tag;
  logic [     Cols-1:0][SpadWordBits-1:0] b_head_word;
  logic [     Cols-1:0]                   b_pop;
  logic [     Cols-1:0]                   b_dead_held;
  logic [  KnFifos-1:0]                   kn_head_valid;
  logic [  KnFifos-1:0]                   kn_head_tag;
  logic [  KnFifos-1:0][SpadWordBits-1:0] kn_head_word;
  logic [  KnFifos-1:0]                   kn_pop;
  logic [  KnFifos-1:0]                   kn_dead_held;
  logic [ScaleBufs-1:0]                   sa_head_valid;
  logic [ScaleBufs-1:0]                   sa_head_tag;
  logic [ScaleBufs-1:0][SpadWordBits-1:0] sa_head_word;
  logic [ScaleBufs-1:0]                   sa_dead_held;
  logic [ScaleBufs-1:0]                   sb_head_valid;
  logic [ScaleBufs-1:0]                   sb_head_tag;
  logic [ScaleBufs-1:0][SpadWordBits-1:0] sb_head_word;
  logic [ScaleBufs-1:0]                   sb_dead_held;
  logic                                   scale_pop;

  for (genvar r = 0; r < Rows; r++) begin : g_a_buf
    scn_stg_wordbuf #(
        .DEPTH(RowDepth)
    ) u_buf (
        .clk        (clk),
        .rst_n      (rst_n),
        .reserve    (a_reserve[r]),
        .write_valid(a_write[r]),
        .write_tag  (a_write_tag[r]),
        .write_word (a_write_word[r]),
        .pop        (a_pop[r]),
        .dead_valid (dead_valid),
        .dead_tag   (dead_tag),
        .room       (a_room[r]),
        .head_valid (a_head_valid[r]),
        .head_tag   (a_head_tag[r]),
        .head_word  (a_head_word[r]),
        .dead_held  (a_dead_held[r])
    );
  end

  for (genvar n = 0; n < Cols; n++) begin : g_b_buf
    scn_stg_wordbuf #(
        .DEPTH(RowDepth)
    ) u_buf (
        .clk        (clk),
        .rst_n      (rst_n),
        .reserve    (b_reserve[n]),
        .write_valid(b_write[n]),
        .write_tag  (b_write_tag[n]),
        .write_word (b_write_word[n]),
        .pop        (b_pop[n]),
        .dead_valid (dead_valid),
        .dead_tag   (dead_tag),
        .room       (b_room[n]),
        .head_valid (b_head_valid[n]),
        .head_tag   (b_head_tag[n]),
        .head_word  (b_head_word[n]),
        .dead_held  (b_dead_held[n])
    );
  end

  for (genvar q = 0; q < KnFifos; q++) begin : g_kn_buf
    scn_stg_wordbuf #(
        .DEPTH(KnDepth)
    ) u_buf (
        .clk        (clk),
        .rst_n      (rst_n),
        .reserve    (kn_reserve[q]),
        .write_valid(kn_write[q]),
        .write_tag  (kn_write_tag[q]),
        .write_word (kn_write_word[q]),
        .pop        (kn_pop[q]),
        .dead_valid (dead_valid),
        .dead_tag   (dead_tag),
        .room       (kn_room[q]),
        .head_valid (kn_head_valid[q]),
        .head_tag   (kn_head_tag[q]),
        .head_word  (kn_head_word[q]),
        .dead_held  (kn_dead_held[q])
    );
  end

  for (genvar h = 0; h < ScaleBufs; h++) begin : g_scale_buf
    scn_stg_wordbuf #(
        .DEPTH(ScaleDepth)
    ) u_a_buf (
        .clk        (clk),
        .rst_n      (rst_n),
        .reserve    (sa_reserve[h]),
        .write_valid(sa_write[h]),
        .write_tag  (sa_write_tag[h]),
        .write_word (sa_write_word[h]),
        .pop        (scale_pop),
        .dead_valid (dead_valid),
        .dead_tag   (dead_tag),
        .room       (sa_room[h]),
        .head_valid (sa_head_valid[h]),
        .head_tag   (sa_head_tag[h]),
        .head_word  (sa_head_word[h]),
        .dead_held  (sa_dead_held[h])
    );

    scn_stg_wordbuf #(
        .DEPTH(ScaleDepth)
    ) u_b_buf (
        .clk        (clk),
        .rst_n      (rst_n),
        .reserve    (sb_reserve[h]),
        .write_valid(sb_write[h]),
        .write_tag  (sb_write_tag[h]),
        .write_word (sb_write_word[h]),
        .pop        (scale_pop),
        .dead_valid (dead_valid),
        .dead_tag   (dead_tag),
        .room       (sb_room[h]),
        .head_valid (sb_head_valid[h]),
        .head_tag   (sb_head_tag[h]),
        .head_word  (sb_head_word[h]),
        .dead_held  (sb_dead_held[h])
    );
  end

  assign dead_held = |{a_dead_held, b_dead_held, kn_dead_held, sa_dead_held, sb_dead_held};

  // --------------------------------------------------------------------------
  // Readiness
  // --------------------------------------------------------------------------

  logic [   Rows-1:0] row_live;
  logic [   Cols-1:0] col_live;
  logic [   Rows-1:0] a_needed;
  logic [   Cols-1:0] b_needed;
  logic [KnFifos-1:0] kn_needed;
  logic               scale_needed;
  logic               a_ready;
  logic               b_ready;
  logic               kn_ready;
  logic               scale_ready;
  logic               emit;

  for (genvar r = 0; r < Rows; r++) begin : g_a_need
    assign row_live[r] = (6'(r) < cur_m_valid);
    assign a_needed[r] = row_live[r] && word_live;
    assign a_pop[r]    = emit && a_needed[r] && word_last;
  end

  for (genvar n = 0; n < Cols; n++) begin : g_b_need
    assign col_live[n] = (6'(n) < cur_n_valid);
    assign b_needed[n] = !cur_b_kn && col_live[n] && word_live;
    assign b_pop[n]    = emit && b_needed[n] && word_last;
  end

  for (genvar q = 0; q < KnFifos; q++) begin : g_kn_need
    if (q % 2 == 0) begin : g_low
      assign kn_needed[q] = cur_b_kn && (fp4 ? element_live[q]
                                        : (element_live[0] && (kn_pair == 2'(q))));
    end else begin : g_high
      assign kn_needed[q] = cur_b_kn && (fp4 ? element_live[q]
                                        : (element_live[0] && kn_high_live
                                           && (kn_pair == 2'(q - 1))));
    end
    assign kn_pop[q] = emit && kn_needed[q];
  end

  assign scale_needed = block_live;
  assign scale_pop    = emit && scale_needed;

  always_comb begin
    a_ready = 1'b1;
    for (int r = 0; r < Rows; r++) begin
      a_ready &= !a_needed[r] || (a_head_valid[r] && (a_head_tag[r] == cur_slot));
    end
    b_ready = 1'b1;
    for (int n = 0; n < Cols; n++) begin
      b_ready &= !b_needed[n] || (b_head_valid[n] && (b_head_tag[n] == cur_slot));
    end
    kn_ready = 1'b1;
    for (int q = 0; q < KnFifos; q++) begin
      kn_ready &= !kn_needed[q] || (kn_head_valid[q] && (kn_head_tag[q] == cur_slot));
    end
    scale_ready = !scale_needed;
    if (scale_needed) begin
      scale_ready = (&sa_head_valid) && (&sb_head_valid)
                    && (sa_head_tag == {ScaleBufs{cur_slot}})
                    && (sb_head_tag == {ScaleBufs{cur_slot}});
    end
  end

  assign cur_data_ready = a_ready && b_ready && kn_ready && scale_ready;
  assign emit           = emit_valid;

  // --------------------------------------------------------------------------
  // Element extraction
  // --------------------------------------------------------------------------

  function automatic logic [15:0] pick_elements(input logic [SpadWordBits-1:0] word,
                                                input logic fp4_mode, input logic [3:0] cycle,
                                                input logic [3:0] live);
    logic [15:0] raw;
    logic [15:0] result;
    if (fp4_mode) begin
      raw = word[16*cycle[2:0]+:16];
    end else begin
      raw = {8'd0, word[8*cycle[3:0]+:8]};
    end
    for (int j = 0; j < 4; j++) begin
      result[4*j+:4] = live[j] ? raw[4*j+:4] : 4'd0;
    end
    if (!fp4_mode) begin
      result[7:4] = live[0] ? raw[7:4] : 4'd0;
    end
    return result;
  endfunction

  logic [Rows-1:0][15:0] a_element;
  logic [Cols-1:0][15:0] b_element;

  for (genvar r = 0; r < Rows; r++) begin : g_a_pick
    assign a_element[r] = a_needed[r] ? pick_elements(
        a_head_word[r], fp4, cur_cycle[3:0], element_live
    ) : 16'd0;
  end

  for (genvar n = 0; n < Cols; n++) begin : g_b_pick
    logic [15:0] kn_element;
    logic [ 7:0] kn_byte;

    assign kn_byte = (n < 16) ? kn_head_word[kn_pair][8*(n%16)+:8]
                              : kn_head_word[kn_pair+2'd1][8*(n%16)+:8];

    always_comb begin
      kn_element = '0;
      if (fp4) begin
        for (int j = 0; j < 4; j++) begin
          kn_element[4*j+:4] = element_live[j] ? kn_head_word[j][4*n+:4] : 4'd0;
        end
      end else begin
        kn_element[7:0] = element_live[0] ? kn_byte : 8'd0;
      end
    end

    always_comb begin
      b_element[n] = '0;
      if (col_live[n]) begin
        if (cur_b_kn) begin
          b_element[n] = kn_element;
        end else if (word_live) begin
          b_element[n] = pick_elements(b_head_word[n], fp4, cur_cycle[3:0], element_live);
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Block scales
  // --------------------------------------------------------------------------

  // A scale holds for its whole block. Rows and columns past the valid range
  // take scale zero so that a stored NaN code cannot reach a padding lane.
  logic                 scale_none;
  logic [Rows-1:0][7:0] a_scale_q;
  logic [Cols-1:0][7:0] b_scale_q;
  logic [Rows-1:0][7:0] a_scale;
  logic [Cols-1:0][7:0] b_scale;

  assign scale_none = (cur_scale_mode == SCALE_NONE);

  for (genvar r = 0; r < Rows; r++) begin : g_a_scale
    logic [7:0] fetched;

    assign fetched    = (block_live && row_live[r]) ? sa_head_word[r/16][8*(r%16)+:8] : 8'd0;
    assign a_scale[r] = block_start ? fetched : (scale_none ? 8'd0 : a_scale_q[r]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        a_scale_q[r] <= '0;
      end else if (emit && block_start) begin
        a_scale_q[r] <= fetched;
      end
    end
  end

  for (genvar n = 0; n < Cols; n++) begin : g_b_scale
    logic [7:0] fetched;

    assign fetched    = (block_live && col_live[n]) ? sb_head_word[n/16][8*(n%16)+:8] : 8'd0;
    assign b_scale[n] = block_start ? fetched : (scale_none ? 8'd0 : b_scale_q[n]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        b_scale_q[n] <= '0;
      end else if (emit && block_start) begin
        b_scale_q[n] <= fetched;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Wavefront register
  // --------------------------------------------------------------------------

  // Combined B scale, value = (-1)^sign * sig * 2^(exp - 310). An infinite
  // tensor product is sent as exp all ones with the raw B significand.
  localparam logic [ExpW-1:0] ExpInf = '1;

  scn_a_lane_t [Rows-1:0] wave_a_q;
  scn_b_lane_t [Cols-1:0] wave_b_q;

  for (genvar r = 0; r < Rows; r++) begin : g_wave_a
    scn_a_lane_t lane;

    always_comb begin
      lane = '0;
      if (emit) begin
        lane.valid      = 1'b1;
        lane.span_start = span_start;
        lane.half_start = half_start;
        lane.boundary   = emit_boundary;
        lane.restore    = emit_restore;
        lane.fmt        = cur_a_fmt;
        lane.scale_mode = cur_scale_mode;
        lane.data       = a_element[r];
        lane.scale      = a_scale[r];
      end else if (flush_valid) begin
        lane.boundary = 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wave_a_q[r] <= '0;
      end else begin
        wave_a_q[r] <= lane;
      end
    end
  end

  for (genvar n = 0; n < Cols; n++) begin : g_wave_b
    scn_b_lane_t lane;
    logic [3:0] significand;
    logic [3:0] exponent;

    assign exponent    = b_scale[n][6:3];
    assign significand = {exponent != 4'd0, b_scale[n][2:0]};

    always_comb begin
      lane = '0;
      if (emit) begin
        lane.valid      = 1'b1;
        lane.span_start = span_start;
        lane.half_start = half_start;
        lane.boundary   = emit_boundary;
        lane.fmt        = cur_b_fmt;
        lane.scale_mode = cur_scale_mode;
        lane.data       = b_element[n];
        lane.scale      = b_scale[n];
        if (cur_scale_mode == SCALE_E4M3_16) begin
          lane.scale_nan  = table_nan || (b_scale[n][6:0] == 7'h7F);
          lane.scale_sign = table_sign ^ b_scale[n][7];
          if (table_inf) begin
            lane.scale_exp = ExpInf;
            lane.scale_sig = SigW'(significand);
          end else begin
            lane.scale_exp = table_exp + ExpW'((exponent == 4'd0) ? 4'd1 : exponent);
            lane.scale_sig = table_multiple[significand];
          end
        end
      end else if (flush_valid) begin
        lane.boundary = 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wave_b_q[n] <= '0;
      end else begin
        wave_b_q[n] <= lane;
      end
    end
  end

  assign wave_a = wave_a_q;
  assign wave_b = wave_b_q;

endmodule
