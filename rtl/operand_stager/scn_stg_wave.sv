// ============================================================================
// scn_stg_wave.sv
// Operand word buffers and unskewed wavefront assembly
// ============================================================================

module scn_stg_wave
  import scn_pkg::*;
  import scn_stg_pkg::*;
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
    output logic [     Rows-1:0]                   a_room_two,
    input  logic [     Cols-1:0]                   b_reserve,
    input  logic [     Cols-1:0]                   b_write,
    input  logic [     Cols-1:0]                   b_write_tag,
    input  logic [     Cols-1:0][SpadWordBits-1:0] b_write_word,
    output logic [     Cols-1:0]                   b_room,
    output logic [     Cols-1:0]                   b_room_two,
    input  logic [  KnFifos-1:0]                   kn_reserve,
    input  logic [  KnFifos-1:0]                   kn_write,
    input  logic [  KnFifos-1:0]                   kn_write_tag,
    input  logic [  KnFifos-1:0][SpadWordBits-1:0] kn_write_word,
    output logic [  KnFifos-1:0]                   kn_room,
    output logic [  KnFifos-1:0]                   kn_room_two,
    input  logic [ScaleBufs-1:0]                   sa_reserve,
    input  logic [ScaleBufs-1:0]                   sa_write,
    input  logic [ScaleBufs-1:0]                   sa_write_tag,
    input  logic [ScaleBufs-1:0][SpadWordBits-1:0] sa_write_word,
    output logic [ScaleBufs-1:0]                   sa_room,
    output logic [ScaleBufs-1:0]                   sa_room_two,
    input  logic [ScaleBufs-1:0]                   sb_reserve,
    input  logic [ScaleBufs-1:0]                   sb_write,
    input  logic [ScaleBufs-1:0]                   sb_write_tag,
    input  logic [ScaleBufs-1:0][SpadWordBits-1:0] sb_write_word,
    output logic [ScaleBufs-1:0]                   sb_room,
    output logic [ScaleBufs-1:0]                   sb_room_two,
    input  logic                                   dead_valid,
    input  logic                                   dead_tag,
    output logic                                   dead_held,

    // Slots and the position that the slots decide on next
    input  scn_stg_wave_cfg_t [StgSlots-1:0] slot_cfg,
    input  logic                             str_active,
    input  logic                             str_slot,
    input  logic              [  CycleW-1:0] str_cycle,
    input  logic                             pend_ptr,
    output logic                             ready_hold,
    output logic                             ready_advance,

    // Combined B scale of the current tile
    input logic [    15:0][SigW-1:0] table_multiple,
    input logic [ExpW-1:0]           table_exp,
    input logic                      table_sign,
    input logic                      table_nan,
    input logic                      table_inf,

    // Wavefront decided in the cycle before
    input  logic                   wave_valid,
    input  logic                   wave_boundary,
    input  logic                   wave_restore,
    input  logic                   wave_flush,
    output scn_a_lane_t [Rows-1:0] wave_a,
    output scn_b_lane_t [Cols-1:0] wave_b
);

  // --------------------------------------------------------------------------
  // Buffers
  // --------------------------------------------------------------------------

  logic [     Rows-1:0][SpadWordBits-1:0] a_head_word;
  logic [     Rows-1:0]                   a_pop;
  logic [     Rows-1:0]                   a_dead_held;
  logic [     Cols-1:0][SpadWordBits-1:0] b_head_word;
  logic [     Cols-1:0]                   b_pop;
  logic [     Cols-1:0]                   b_dead_held;
  logic [  KnFifos-1:0][SpadWordBits-1:0] kn_head_word;
  logic [  KnFifos-1:0]                   kn_pop;
  logic [  KnFifos-1:0]                   kn_dead_held;
  logic [ScaleBufs-1:0][SpadWordBits-1:0] sa_head_word;
  logic [ScaleBufs-1:0]                   sa_dead_held;
  logic [ScaleBufs-1:0][SpadWordBits-1:0] sb_head_word;
  logic [ScaleBufs-1:0]                   sb_dead_held;
  // Head flags are checked by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [     Rows-1:0]                   a_head_valid;
  logic [     Rows-1:0]                   a_head_tag;
  logic [     Cols-1:0]                   b_head_valid;
  logic [     Cols-1:0]                   b_head_tag;
  logic [  KnFifos-1:0]                   kn_head_valid;
  logic [  KnFifos-1:0]                   kn_head_tag;
  logic [ScaleBufs-1:0]                   sa_head_valid;
  logic [ScaleBufs-1:0]                   sa_head_tag;
  logic [ScaleBufs-1:0]                   sb_head_valid;
  logic [ScaleBufs-1:0]                   sb_head_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                   scale_pop;
  logic [     Rows-1:0][             1:0] a_next_valid;
  logic [     Rows-1:0][             1:0] a_next_tag;
  logic [     Cols-1:0][             1:0] b_next_valid;
  logic [     Cols-1:0][             1:0] b_next_tag;
  logic [  KnFifos-1:0][             1:0] kn_next_valid;
  logic [  KnFifos-1:0][             1:0] kn_next_tag;
  logic [ScaleBufs-1:0][             1:0] sa_next_valid;
  logic [ScaleBufs-1:0][             1:0] sa_next_tag;
  logic [ScaleBufs-1:0][             1:0] sb_next_valid;
  logic [ScaleBufs-1:0][             1:0] sb_next_tag;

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
        .room_two   (a_room_two[r]),
        .next_valid (a_next_valid[r]),
        .next_tag   (a_next_tag[r]),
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
        .room_two   (b_room_two[n]),
        .next_valid (b_next_valid[n]),
        .next_tag   (b_next_tag[n]),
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
        .room_two   (kn_room_two[q]),
        .next_valid (kn_next_valid[q]),
        .next_tag   (kn_next_tag[q]),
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
        .room_two   (sa_room_two[h]),
        .next_valid (sa_next_valid[h]),
        .next_tag   (sa_next_tag[h]),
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
        .room_two   (sb_room_two[h]),
        .next_valid (sb_next_valid[h]),
        .next_tag   (sb_next_tag[h]),
        .head_valid (sb_head_valid[h]),
        .head_tag   (sb_head_tag[h]),
        .head_word  (sb_head_word[h]),
        .dead_held  (sb_dead_held[h])
    );
  end

  // A cancelled tile's word held now, or written in this cycle, is reported
  // from a register. The slots keep a purge for at least two cycles, so the
  // register never reports the cycle before the purge began.
  logic dead_write;
  logic dead_held_q;

  assign dead_write = dead_valid
                      && (|{a_write & ~(a_write_tag ^ {Rows{dead_tag}}),
                            b_write & ~(b_write_tag ^ {Cols{dead_tag}}),
                            kn_write & ~(kn_write_tag ^ {KnFifos{dead_tag}}),
                            sa_write & ~(sa_write_tag ^ {ScaleBufs{dead_tag}}),
                            sb_write & ~(sb_write_tag ^ {ScaleBufs{dead_tag}})});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dead_held_q <= 1'b0;
    end else begin
      dead_held_q <= dead_write
                     || (|{a_dead_held, b_dead_held, kn_dead_held, sa_dead_held, sb_dead_held});
    end
  end

  assign dead_held = dead_held_q;

  // --------------------------------------------------------------------------
  // Readiness one cycle ahead
  // --------------------------------------------------------------------------

  // The slots decide in cycle t + 1 on the position that they hold in t, or
  // on the one after it if they emit in t, and the wavefront that they decide
  // on is formed here in t + 2. Both answers are registered in t, from the
  // buffers as they stand after the pops and writes of t, and the advanced
  // position looks past the words that the held one pops. The positions are
  // decoded a cycle earlier still: the held position of t - 1 and the two
  // after it are registered in t - 1, and the emit of t - 1 picks two of them.
  typedef struct packed {
    logic              active;
    logic              slot;
    logic [CycleW-1:0] cycle;
    logic              pend;
  } walk_state_t;

  typedef struct packed {
    logic               slot;
    logic [3:0]         cycle;
    logic               fp4;
    logic               word_live;
    logic               word_last;
    logic               span_start;
    logic               half_start;
    logic               block_start;
    logic               block_live;
    logic [3:0]         element_live;
    logic [1:0]         kn_pair;
    logic [Rows-1:0]    row_live;
    logic [Cols-1:0]    col_live;
    logic [Rows-1:0]    a_needed;
    logic [Cols-1:0]    b_needed;
    logic [KnFifos-1:0] kn_needed;
  } decode_t;

  // The slot state after one emit, as the slots step it
  function automatic walk_state_t advance(input walk_state_t state,
                                          input logic [StgSlots-1:0][CycleW-1:0] last);
    walk_state_t result;
    result = state;
    if (state.active) begin
      result.cycle = state.cycle + CycleW'(1);
      if (state.cycle == last[state.slot]) begin
        result.active = 1'b0;
      end
    end else begin
      result.active = (last[state.pend] != '0);
      result.slot   = state.pend;
      result.cycle  = CycleW'(1);
      result.pend   = !state.pend;
    end
    return result;
  endfunction

  logic        [StgSlots-1:0][CycleW-1:0] last_cycle;
  walk_state_t [         2:0]             look_state;
  decode_t     [         2:0]             look_decode;
  decode_t     [         2:0]             decode_q;
  decode_t                                hold_decode;
  decode_t                                next_decode;

  for (genvar x = 0; x < StgSlots; x++) begin : g_last
    assign last_cycle[x] = slot_cfg[x].last_cycle;
  end

  assign look_state[0] = '{active: str_active, slot: str_slot, cycle: str_cycle, pend: pend_ptr};
  assign look_state[1] = advance(look_state[0], last_cycle);
  assign look_state[2] = advance(look_state[1], last_cycle);

  for (genvar v = 0; v < 3; v++) begin : g_look
    logic              slot;
    logic [CycleW-1:0] cycle;

    assign slot = look_state[v].active ? look_state[v].slot : look_state[v].pend;
    assign cycle = look_state[v].active ? look_state[v].cycle : '0;
    assign look_decode[v].slot = slot;
    assign look_decode[v].cycle = cycle[3:0];

    scn_stg_wave_need #(
        .Rows(Rows),
        .Cols(Cols)
    ) u_need (
        .cfg         (slot_cfg[slot]),
        .cycle       (cycle),
        .fp4         (look_decode[v].fp4),
        .word_live   (look_decode[v].word_live),
        .word_last   (look_decode[v].word_last),
        .span_start  (look_decode[v].span_start),
        .half_start  (look_decode[v].half_start),
        .block_start (look_decode[v].block_start),
        .block_live  (look_decode[v].block_live),
        .element_live(look_decode[v].element_live),
        .kn_pair     (look_decode[v].kn_pair),
        .row_live    (look_decode[v].row_live),
        .col_live    (look_decode[v].col_live),
        .a_needed    (look_decode[v].a_needed),
        .b_needed    (look_decode[v].b_needed),
        .kn_needed   (look_decode[v].kn_needed)
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decode_q <= '0;
    end else begin
      decode_q <= look_decode;
    end
  end

  assign hold_decode = wave_valid ? decode_q[1] : decode_q[0];
  assign next_decode = wave_valid ? decode_q[2] : decode_q[1];

  // Words that the held position pops come before the next position's words
  logic [   Rows-1:0] skip_a;
  logic [   Cols-1:0] skip_b;
  logic [KnFifos-1:0] skip_kn;
  logic               skip_scale;
  logic [        1:0] look_ready;

  assign skip_a     = hold_decode.word_last ? hold_decode.a_needed : '0;
  assign skip_b     = hold_decode.word_last ? hold_decode.b_needed : '0;
  assign skip_kn    = hold_decode.kn_needed;
  assign skip_scale = hold_decode.block_live;

  for (genvar v = 0; v < 2; v++) begin : g_ready
    // Readiness reads only the needs and the slot of a decode
    /* verilator lint_off UNUSEDSIGNAL */
    decode_t look;
    /* verilator lint_on UNUSEDSIGNAL */

    assign look = (v == 0) ? hold_decode : next_decode;

    always_comb begin
      look_ready[v] = 1'b1;
      for (int r = 0; r < Rows; r++) begin
        logic depth;
        depth = (v == 1) && skip_a[r];
        look_ready[v] &= !look.a_needed[r]
                         || (a_next_valid[r][depth] && (a_next_tag[r][depth] == look.slot));
      end
      for (int n = 0; n < Cols; n++) begin
        logic depth;
        depth = (v == 1) && skip_b[n];
        look_ready[v] &= !look.b_needed[n]
                         || (b_next_valid[n][depth] && (b_next_tag[n][depth] == look.slot));
      end
      for (int q = 0; q < KnFifos; q++) begin
        logic depth;
        depth = (v == 1) && skip_kn[q];
        look_ready[v] &= !look.kn_needed[q]
                         || (kn_next_valid[q][depth] && (kn_next_tag[q][depth] == look.slot));
      end
      for (int h = 0; h < ScaleBufs; h++) begin
        logic depth;
        depth = (v == 1) && skip_scale;
        look_ready[v] &= !look.block_live
                         || (sa_next_valid[h][depth] && (sa_next_tag[h][depth] == look.slot)
                             && sb_next_valid[h][depth] && (sb_next_tag[h][depth] == look.slot));
      end
    end
  end

  logic ready_hold_q;
  logic ready_advance_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_hold_q    <= 1'b0;
      ready_advance_q <= 1'b0;
    end else begin
      ready_hold_q    <= look_ready[0];
      ready_advance_q <= look_ready[1];
    end
  end

  assign ready_hold    = ready_hold_q;
  assign ready_advance = ready_advance_q;

  // --------------------------------------------------------------------------
  // Wavefront position
  // --------------------------------------------------------------------------

  // The slots emit in the next cycle at the position held now, so its decode
  // is registered here and the wavefront needs no decode of its own
  // Only the formats and the K by N flag of the slot fields are read
  /* verilator lint_off UNUSEDSIGNAL */
  scn_stg_wave_cfg_t wave_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  // The slot of the wavefront is read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  decode_t           wave_decode_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wave_cfg      <= '0;
      wave_decode_q <= '0;
    end else begin
      wave_cfg      <= slot_cfg[hold_decode.slot];
      wave_decode_q <= hold_decode;
    end
  end

  // --------------------------------------------------------------------------
  // Pops of the wavefront in this cycle
  // --------------------------------------------------------------------------

  logic emit;

  assign emit = wave_valid;

  for (genvar r = 0; r < Rows; r++) begin : g_a_pop
    assign a_pop[r] = emit && wave_decode_q.a_needed[r] && wave_decode_q.word_last;
  end

  for (genvar n = 0; n < Cols; n++) begin : g_b_pop
    assign b_pop[n] = emit && wave_decode_q.b_needed[n] && wave_decode_q.word_last;
  end

  for (genvar q = 0; q < KnFifos; q++) begin : g_kn_pop
    assign kn_pop[q] = emit && wave_decode_q.kn_needed[q];
  end

  assign scale_pop = emit && wave_decode_q.block_live;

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
    assign a_element[r] = wave_decode_q.a_needed[r] ? pick_elements(
        a_head_word[r], wave_decode_q.fp4, wave_decode_q.cycle, wave_decode_q.element_live
    ) : 16'd0;
  end

  for (genvar n = 0; n < Cols; n++) begin : g_b_pick
    logic [15:0] kn_element;
    logic [ 7:0] kn_byte;

    assign kn_byte = (n < 16) ? kn_head_word[wave_decode_q.kn_pair][8*(n%16)+:8]
                              : kn_head_word[wave_decode_q.kn_pair+2'd1][8*(n%16)+:8];

    always_comb begin
      kn_element = '0;
      if (wave_decode_q.fp4) begin
        for (int j = 0; j < 4; j++) begin
          kn_element[4*j+:4] = wave_decode_q.element_live[j] ? kn_head_word[j][4*n+:4] : 4'd0;
        end
      end else begin
        kn_element[7:0] = wave_decode_q.element_live[0] ? kn_byte : 8'd0;
      end
    end

    always_comb begin
      b_element[n] = '0;
      if (wave_decode_q.col_live[n]) begin
        if (wave_cfg.b_kn) begin
          b_element[n] = kn_element;
        end else if (wave_decode_q.word_live) begin
          b_element[n] = pick_elements(b_head_word[n], wave_decode_q.fp4, wave_decode_q.cycle,
                                       wave_decode_q.element_live);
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

  assign scale_none = (wave_cfg.scale_mode == SCALE_NONE);

  for (genvar r = 0; r < Rows; r++) begin : g_a_scale
    logic [7:0] fetched;

    assign fetched    = (wave_decode_q.block_live && wave_decode_q.row_live[r])
                        ? sa_head_word[r/16][8*(r%16)+:8] : 8'd0;
    assign a_scale[r] = wave_decode_q.block_start ? fetched : (scale_none ? 8'd0 : a_scale_q[r]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        a_scale_q[r] <= '0;
      end else if (emit && wave_decode_q.block_start) begin
        a_scale_q[r] <= fetched;
      end
    end
  end

  for (genvar n = 0; n < Cols; n++) begin : g_b_scale
    logic [7:0] fetched;

    assign fetched    = (wave_decode_q.block_live && wave_decode_q.col_live[n])
                        ? sb_head_word[n/16][8*(n%16)+:8] : 8'd0;
    assign b_scale[n] = wave_decode_q.block_start ? fetched : (scale_none ? 8'd0 : b_scale_q[n]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        b_scale_q[n] <= '0;
      end else if (emit && wave_decode_q.block_start) begin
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
        lane.span_start = wave_decode_q.span_start;
        lane.half_start = wave_decode_q.half_start;
        lane.boundary   = wave_boundary;
        lane.restore    = wave_restore;
        lane.fmt        = wave_cfg.a_fmt;
        lane.scale_mode = wave_cfg.scale_mode;
        lane.data       = a_element[r];
        lane.scale      = a_scale[r];
      end else if (wave_flush) begin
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
        lane.span_start = wave_decode_q.span_start;
        lane.half_start = wave_decode_q.half_start;
        lane.boundary   = wave_boundary;
        lane.fmt        = wave_cfg.b_fmt;
        lane.scale_mode = wave_cfg.scale_mode;
        lane.data       = b_element[n];
        lane.scale      = b_scale[n];
        if (wave_cfg.scale_mode == SCALE_E4M3_16) begin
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
      end else if (wave_flush) begin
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
