// ============================================================================
// scn_stg_walkers.sv
// Stager operand walkers, scale gather and credits
// ============================================================================

module scn_stg_walkers
  import scn_pkg::*;
  import scn_stg_pkg::*;
#(
    parameter  int unsigned Rows    = ArrayRows,
    parameter  int unsigned Cols    = ArrayCols,
    localparam int unsigned RowIdxW = $clog2(Rows),
    localparam int unsigned GroupW  = (Rows > 8) ? $clog2(Rows / 8) : 1,
    localparam int unsigned Lanes   = StgRdLanes - 2
) (
    input logic clk,
    input logic rst_n,

    // Slots
    input logic                              accept,
    // Only the CONV flag of the accepted command is read here
    /* verilator lint_off UNUSEDSIGNAL */
    input scn_tile_cmd_t                     cmd_stg_tile,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                              pend_ptr_q,
    input logic                              dead_valid,
    input logic                              dead_tag,
    input scn_tile_cmd_t      [StgSlots-1:0] slot_cmd_q,
    input scn_stg_slot_info_t [StgSlots-1:0] slot_info_q,

    // Scratchpad read lanes
    output logic          [Lanes-1:0]                   stg_spad_req_valid,
    output scn_spad_req_t [Lanes-1:0]                   stg_spad_req,
    input  logic          [Lanes-1:0]                   spad_stg_req_ready,
    // Only the A scale lane returns data to the gather
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic          [Lanes-1:0][SpadWordBits-1:0] spad_stg_rdata,
    /* verilator lint_on UNUSEDSIGNAL */

    // Requests to the read return
    output logic [Lanes-1:0]                   req_valid,
    output logic [Lanes-1:0]                   req_pad,
    output logic [Lanes-1:0]                   req_tag,
    output logic [Lanes-1:0][   StgCountW-1:0] req_inner,
    output logic                               gather_return_read,
    output logic                               gather_write,
    output logic                               gather_write_tag,
    output logic [      1:0][SpadWordBits-1:0] gather_write_word,
    output logic                               gather_inflight,

    // Word buffer credits. A reservation is registered here and reaches the
    // buffer a cycle later, so while one is on its way the walker asks for
    // room for two words.
    input  logic [Rows-1:0] a_room,
    input  logic [Cols-1:0] b_room,
    input  logic [     3:0] kn_room,
    input  logic [     1:0] sa_room,
    input  logic [     1:0] sb_room,
    input  logic [Rows-1:0] a_room_two,
    input  logic [Cols-1:0] b_room_two,
    input  logic [     3:0] kn_room_two,
    input  logic [     1:0] sa_room_two,
    input  logic [     1:0] sb_room_two,
    output logic [Rows-1:0] a_reserve,
    output logic [Cols-1:0] b_reserve,
    output logic [     3:0] kn_reserve,
    output logic [     1:0] sa_reserve,
    output logic [     1:0] sb_reserve
);

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------

  localparam int unsigned Slots = StgSlots;
  localparam int unsigned OperandLanes = Lanes;
  localparam int unsigned ALanes = 4;
  localparam int unsigned BLanes = 4;
  localparam int unsigned ScaleALane = ALanes + BLanes;
  localparam int unsigned ScaleBLane = ScaleALane + 1;
  localparam int unsigned CountW = StgCountW;

  typedef scn_stg_slot_info_t slot_info_t;

  typedef struct packed {
    logic [SpadAddrW-1:0] base;
    logic [CountW-1:0]    inner_count;
    logic [SpadAddrW-1:0] inner_stride;
    logic [CountW-1:0]    outer_count;
    logic [SpadAddrW-1:0] outer_stride;
  } walk_cfg_t;

  // --------------------------------------------------------------------------
  // Operand walkers
  // --------------------------------------------------------------------------

  // Lanes 0-3 read A rows j, j + 4, ... Lanes 4-7 read B columns the same
  // way, or for a K x N operand the K rows that feed FIFO j. Lanes 8 and 9
  // read the A and B scale runs.
  logic          [OperandLanes-1:0]                    walk_todo_q;
  logic                                                walk_todo_slot_q;
  logic          [OperandLanes-1:0]                    walk_busy;
  logic          [OperandLanes-1:0]                    walk_tag;
  logic          [OperandLanes-1:0][       CountW-1:0] walk_inner;
  logic          [OperandLanes-1:0]                    walk_room;
  logic          [OperandLanes-1:0]                    walk_start;
  logic          [OperandLanes-1:0]                    load_valid;
  logic          [OperandLanes-1:0][       CountW-1:0] load_inner;
  logic          [OperandLanes-1:0][SpadWordAddrW-1:0] req_word_addr;
  walk_cfg_t     [OperandLanes-1:0]                    walk_cfg;
  logic                                                gather_start;
  logic                                                gather_free;
  logic                                                gather_drained;
  logic          [OperandLanes-1:0]                    walk_free;
  logic          [OperandLanes-1:0]                    lane_started;
  /* verilator lint_off UNUSEDSIGNAL */
  scn_tile_cmd_t                                       todo_cmd;
  slot_info_t                                          todo_info;
  /* verilator lint_on UNUSEDSIGNAL */

  // A cancelled tile is purged while dead_valid holds. No tile enters the
  // slot before the purge ends, so the level stops its walks as well as a
  // pulse would.
  logic                                                todo_dead;

  assign todo_cmd  = slot_cmd_q[walk_todo_slot_q];
  assign todo_info = slot_info_q[walk_todo_slot_q];
  assign todo_dead = dead_valid && (dead_tag == walk_todo_slot_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_todo_q      <= '0;
      walk_todo_slot_q <= 1'b0;
    end else if (accept) begin
      walk_todo_q      <= '1;
      walk_todo_slot_q <= pend_ptr_q;
    end else if (todo_dead) begin
      walk_todo_q <= '0;
    end else begin
      walk_todo_q <= walk_todo_q & ~lane_started;
    end
  end

  function automatic logic [SpadAddrW-1:0] pitch_times(input logic [1:0] count,
                                                       input logic [SpadAddrW-1:0] pitch,
                                                       input logic [SpadAddrW-1:0] pitch3);
    unique case (count)
      2'd0:    return '0;
      2'd1:    return pitch;
      2'd2:    return {pitch[SpadAddrW-2:0], 1'b0};
      default: return pitch3;
    endcase
  endfunction

  function automatic logic [CountW-1:0] lane_share(input logic [5:0] valid_count,
                                                   input logic [1:0] lane);
    if (valid_count > 6'(lane)) begin
      return CountW'(6'(valid_count - 6'(lane) + 6'd3) >> 2);
    end
    return '0;
  endfunction

  logic [CountW:0] kn_count_even;
  logic [CountW:0] kn_count_odd;

  assign kn_count_even = (CountW + 1)'(todo_cmd.k_len) + (CountW + 1)'(1);
  assign kn_count_odd  = (CountW + 1)'(todo_cmd.k_len);

  always_comb begin
    for (int j = 0; j < ALanes; j++) begin
      walk_cfg[j].base = todo_cmd.a_addr +
          pitch_times(2'(j), todo_info.a_pitch, todo_info.a_pitch3);
      walk_cfg[j].inner_count = lane_share(todo_cmd.blk.m_valid, 2'(j));
      walk_cfg[j].inner_stride = {todo_info.a_pitch[SpadAddrW-3:0], 2'b00};
      walk_cfg[j].outer_count = CountW'(todo_info.row_words);
      walk_cfg[j].outer_stride = SpadAddrW'(SpadWordB);
    end
    for (int j = 0; j < BLanes; j++) begin
      if (!todo_cmd.b_kn) begin
        walk_cfg[ALanes+j].base = todo_cmd.b_addr +
            pitch_times(2'(j), todo_info.b_pitch, todo_info.b_pitch3);
        walk_cfg[ALanes+j].inner_count = lane_share(todo_cmd.blk.n_valid, 2'(j));
        walk_cfg[ALanes+j].inner_stride = {todo_info.b_pitch[SpadAddrW-3:0], 2'b00};
        walk_cfg[ALanes+j].outer_count = CountW'(todo_info.row_words);
        walk_cfg[ALanes+j].outer_stride = SpadAddrW'(SpadWordB);
      end else if (todo_cmd.b_fmt == ELEM_E2M1) begin
        walk_cfg[ALanes+j].base = todo_cmd.b_addr +
            pitch_times(2'(j), todo_info.b_pitch, todo_info.b_pitch3);
        walk_cfg[ALanes+j].inner_count  = (todo_cmd.k_len > TileKW'(j))
            ? CountW'((todo_cmd.k_len - TileKW'(j) + TileKW'(3)) >> 2) : '0;
        walk_cfg[ALanes+j].inner_stride = {todo_info.b_pitch[SpadAddrW-3:0], 2'b00};
        walk_cfg[ALanes+j].outer_count = CountW'(1);
        walk_cfg[ALanes+j].outer_stride = '0;
      end else begin
        // Byte elements: FIFO j takes half j % 2 of the K rows with k % 2 = j / 2
        walk_cfg[ALanes+j].base = todo_cmd.b_addr + pitch_times(
            2'(j / 2), todo_info.b_pitch, todo_info.b_pitch3) + SpadAddrW'(SpadWordB * (j % 2));
        walk_cfg[ALanes+j].inner_count  =
            ((j % 2 == 1) && (todo_cmd.blk.n_valid <= 6'd16)) ? '0
            : ((j / 2 == 0) ? CountW'(kn_count_even >> 1) : CountW'(kn_count_odd >> 1));
        walk_cfg[ALanes+j].inner_stride = {todo_info.b_pitch[SpadAddrW-2:0], 1'b0};
        walk_cfg[ALanes+j].outer_count = CountW'(1);
        walk_cfg[ALanes+j].outer_stride = '0;
      end
    end
    walk_cfg[ScaleALane].base         = todo_cmd.a_scale_addr;
    walk_cfg[ScaleALane].inner_count  = CountW'(2);
    walk_cfg[ScaleALane].inner_stride = SpadAddrW'(SpadWordB);
    walk_cfg[ScaleALane].outer_count  = CountW'(todo_info.scale_blocks);
    walk_cfg[ScaleALane].outer_stride = {todo_cmd.a_scale_pitch16, 4'd0};
    walk_cfg[ScaleBLane].base         = todo_cmd.b_scale_addr;
    walk_cfg[ScaleBLane].inner_count  = CountW'(2);
    walk_cfg[ScaleBLane].inner_stride = SpadAddrW'(SpadWordB);
    walk_cfg[ScaleBLane].outer_count  = CountW'(todo_info.scale_blocks);
    walk_cfg[ScaleBLane].outer_stride = {todo_cmd.b_scale_pitch16, 4'd0};
  end

  // Room of the buffer that the next word of each walker goes to
  logic [OperandLanes-1:0] walk_kn;

  for (genvar l = 0; l < OperandLanes; l++) begin : g_walk_kn
    assign walk_kn[l] = (l >= ALanes) && (l < ALanes + BLanes) && slot_cmd_q[walk_tag[l]].b_kn;
  end

  logic [Rows-1:0] a_room_free;
  logic [Cols-1:0] b_room_free;
  logic [     3:0] kn_room_free;
  logic [     1:0] sa_room_free;
  logic [     1:0] sb_room_free;

  assign a_room_free  = (a_reserve & a_room_two) | (~a_reserve & a_room);
  assign b_room_free  = (b_reserve & b_room_two) | (~b_reserve & b_room);
  assign kn_room_free = (kn_reserve & kn_room_two) | (~kn_reserve & kn_room);
  assign sa_room_free = (sa_reserve & sa_room_two) | (~sa_reserve & sa_room);
  assign sb_room_free = (sb_reserve & sb_room_two) | (~sb_reserve & sb_room);

  for (genvar j = 0; j < ALanes; j++) begin : g_a_room
    assign walk_room[j] = a_room_free[j+4*walk_inner[j][2:0]];
  end

  for (genvar j = 0; j < BLanes; j++) begin : g_b_room
    assign walk_room[ALanes+j] = walk_kn[ALanes+j] ? kn_room_free[j]
                                                   : b_room_free[j+4*walk_inner[ALanes+j][2:0]];
  end

  assign walk_room[ScaleALane] = sa_room_free[walk_inner[ScaleALane][0]];
  assign walk_room[ScaleBLane] = sb_room_free[walk_inner[ScaleBLane][0]];

  // --------------------------------------------------------------------------
  // Im2col setup
  // --------------------------------------------------------------------------

  // A CONV tile needs the window origin of each row before its A and scale
  // walks start. The table is built from the slot as soon as it is written.
  logic                                              conv_build_slot;
  logic              [       Slots-1:0]              conv_ready;
  scn_stg_conv_cfg_t [       Slots-1:0]              conv_cfg;
  // Only the A lanes read window rows
  /* verilator lint_off UNUSEDSIGNAL */
  logic              [OperandLanes-1:0]              walk_tag_next;
  logic              [OperandLanes-1:0][ CountW-1:0] walk_inner_next;
  /* verilator lint_on UNUSEDSIGNAL */
  logic              [      ALanes-1:0]              conv_walk_slot;
  logic              [      ALanes-1:0][RowIdxW-1:0] conv_walk_row;
  scn_stg_conv_row_t [      ALanes-1:0]              conv_walk_entry;
  logic              [      GroupW-1:0]              gather_group;
  scn_stg_conv_row_t [             7:0]              gather_entry;
  logic                                              gather_tag;
  logic                                              todo_conv_ok;
  logic                                              todo_gather;
  logic                                              gather_table_slot;

  scn_stg_conv_rows #(
      .Rows (Rows),
      .Ports(ALanes)
  ) u_conv_rows (
      .clk         (clk),
      .rst_n       (rst_n),
      .start_valid (accept && cmd_stg_tile.conv),
      .start_slot  (pend_ptr_q),
      .start_cmd   (slot_cmd_q[conv_build_slot]),
      .build_slot  (conv_build_slot),
      .table_ready (conv_ready),
      .table_cfg   (conv_cfg),
      .walk_slot   (conv_walk_slot),
      .walk_row    (conv_walk_row),
      .walk_entry  (conv_walk_entry),
      .gather_slot (gather_table_slot),
      .gather_group(gather_group),
      .gather_entry(gather_entry)
  );

  // An idle gather reads the rows of the tile that it may start next
  assign gather_table_slot = gather_free ? walk_todo_slot_q : gather_tag;
  assign todo_conv_ok = !todo_cmd.conv || conv_ready[walk_todo_slot_q];
  assign todo_gather = todo_cmd.conv && (todo_cmd.scale_mode != SCALE_NONE);

  for (genvar j = 0; j < ALanes; j++) begin : g_conv_port
    assign conv_walk_slot[j] = walk_tag_next[j];
    assign conv_walk_row[j]  = RowIdxW'(j) + RowIdxW'(4 * walk_inner_next[j][2:0]);
  end

  // --------------------------------------------------------------------------
  // Walkers
  // --------------------------------------------------------------------------


  for (genvar l = 0; l < OperandLanes; l++) begin : g_walker
    localparam bit ConvLane = (l < ALanes);
    localparam bit GatherLane = (l == ScaleALane);

    scn_stg_conv_cfg_t start_conv_cfg;
    scn_stg_conv_cfg_t walk_conv_cfg;
    scn_stg_conv_row_t walk_conv_row;

    // A walker must not start on a tile that is being purged.
    // The A scale lane of a CONV tile belongs to the scale gather, and the
    // two never have requests queued at once.
    if (GatherLane) begin : g_gather_lane
      assign walk_start[l] = walk_todo_q[l] && walk_free[l] && !todo_gather && gather_drained
                             && !todo_dead;
      assign lane_started[l] = walk_start[l] || gather_start;
    end else begin : g_plain_lane
      assign walk_start[l] = walk_todo_q[l] && walk_free[l] && (!ConvLane || todo_conv_ok)
                             && !todo_dead;
      assign lane_started[l] = walk_start[l];
    end

    if (ConvLane) begin : g_conv
      assign start_conv_cfg = conv_cfg[walk_todo_slot_q];
      assign walk_conv_cfg  = conv_cfg[walk_tag[l]];
      assign walk_conv_row  = conv_walk_entry[l];
    end else begin : g_no_conv
      assign start_conv_cfg = '0;
      assign walk_conv_cfg  = '0;
      assign walk_conv_row  = '0;
    end

    scn_stg_walker #(
        .CountW(CountW)
    ) u_walker (
        .clk               (clk),
        .rst_n             (rst_n),
        .start_valid       (walk_start[l]),
        .start_tag         (walk_todo_slot_q),
        .start_conv        (ConvLane && todo_cmd.conv),
        .start_base        (walk_cfg[l].base),
        .start_inner_count (walk_cfg[l].inner_count),
        .start_inner_stride(walk_cfg[l].inner_stride),
        .start_outer_count (walk_cfg[l].outer_count),
        .start_outer_stride(walk_cfg[l].outer_stride),
        .start_conv_cfg    (start_conv_cfg),
        .abort_valid       (dead_valid),
        .abort_tag         (dead_tag),
        .walk_busy         (walk_busy[l]),
        .walk_free         (walk_free[l]),
        .walk_tag          (walk_tag[l]),
        .walk_inner        (walk_inner[l]),
        .walk_tag_next     (walk_tag_next[l]),
        .walk_inner_next   (walk_inner_next[l]),
        .walk_room         (walk_room[l]),
        .conv_cfg          (walk_conv_cfg),
        .conv_row          (walk_conv_row),
        .load_valid        (load_valid[l]),
        .load_inner        (load_inner[l]),
        .req_valid         (req_valid[l]),
        .req_pad           (req_pad[l]),
        .req_word_addr     (req_word_addr[l]),
        .req_tag           (req_tag[l]),
        .req_inner         (req_inner[l]),
        .req_ready         (spad_stg_req_ready[l])
    );

    if (!GatherLane) begin : g_lane_req
      always_comb begin
        stg_spad_req[l]           = '0;
        stg_spad_req[l].ctx       = slot_cmd_q[req_tag[l]].ctx;
        stg_spad_req[l].high_prio = slot_cmd_q[req_tag[l]].high_prio;
        stg_spad_req[l].word_addr = req_word_addr[l];
      end

      assign stg_spad_req_valid[l] = req_valid[l];
    end
  end

  // --------------------------------------------------------------------------
  // A scale gather of CONV tiles
  // --------------------------------------------------------------------------

  logic                     gather_req_valid;
  logic [SpadWordAddrW-1:0] gather_req_word_addr;
  logic                     gather_req_tag;
  logic                     gather_reserve;
  logic [              1:0] gather_room;
  logic                     lane_tag;

  assign gather_start = walk_todo_q[ScaleALane] && todo_gather && todo_conv_ok && gather_free
                        && !walk_busy[ScaleALane] && !req_valid[ScaleALane] && !todo_dead;

  scn_stg_scale_gather #(
      .Rows(Rows)
  ) u_gather (
      .clk            (clk),
      .rst_n          (rst_n),
      .start_valid    (gather_start),
      .start_tag      (walk_todo_slot_q),
      .start_rows     (todo_cmd.blk.m_valid),
      .start_blocks   (todo_info.scale_blocks),
      .start_base     (todo_cmd.a_scale_addr),
      .start_cfg      (conv_cfg[walk_todo_slot_q]),
      .abort_valid    (dead_valid),
      .abort_tag      (dead_tag),
      .gather_free    (gather_free),
      .gather_drained (gather_drained),
      .gather_inflight(gather_inflight),
      .gather_tag     (gather_tag),
      .cfg            (conv_cfg[gather_tag]),
      .table_group    (gather_group),
      .table_entry    (gather_entry),
      .room           (gather_room),
      .reserve        (gather_reserve),
      .req_valid      (gather_req_valid),
      .req_word_addr  (gather_req_word_addr),
      .req_tag        (gather_req_tag),
      .req_ready      (spad_stg_req_ready[ScaleALane]),
      .rdata          (spad_stg_rdata[ScaleALane]),
      .return_read    (gather_return_read),
      .write_valid    (gather_write),
      .write_tag      (gather_write_tag),
      .write_word     (gather_write_word)
  );

  assign lane_tag = gather_req_valid ? gather_req_tag : req_tag[ScaleALane];

  always_comb begin
    stg_spad_req[ScaleALane] = '0;
    stg_spad_req[ScaleALane].ctx = slot_cmd_q[lane_tag].ctx;
    stg_spad_req[ScaleALane].high_prio = slot_cmd_q[lane_tag].high_prio;
    stg_spad_req[ScaleALane].word_addr = gather_req_valid ? gather_req_word_addr
                                                          : req_word_addr[ScaleALane];
  end

  assign stg_spad_req_valid[ScaleALane] = req_valid[ScaleALane] || gather_req_valid;

  // --------------------------------------------------------------------------
  // Credit reservations
  // --------------------------------------------------------------------------

  // Reservations leave from registers, so no path runs from the buffer room
  // through the walkers back into the buffers within a cycle
  logic [Rows-1:0] a_reserve_q;
  logic [Cols-1:0] b_reserve_q;
  logic [     3:0] kn_reserve_q;
  logic [     1:0] sa_reserve_q;
  logic [     1:0] sb_reserve_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_reserve_q  <= '0;
      b_reserve_q  <= '0;
      kn_reserve_q <= '0;
      sa_reserve_q <= '0;
      sb_reserve_q <= '0;
    end else begin
      for (int r = 0; r < Rows; r++) begin
        a_reserve_q[r] <= load_valid[r%4] && (load_inner[r%4][2:0] == 3'(r / 4));
      end
      for (int n = 0; n < Cols; n++) begin
        b_reserve_q[n] <= load_valid[ALanes+n%4] && !walk_kn[ALanes+n%4]
                          && (load_inner[ALanes+n%4][2:0] == 3'(n / 4));
      end
      for (int q = 0; q < BLanes; q++) begin
        kn_reserve_q[q] <= load_valid[ALanes+q] && walk_kn[ALanes+q];
      end
      for (int h = 0; h < 2; h++) begin
        sa_reserve_q[h] <= load_valid[ScaleALane] && (load_inner[ScaleALane][0] == 1'(h));
        sb_reserve_q[h] <= load_valid[ScaleBLane] && (load_inner[ScaleBLane][0] == 1'(h));
      end
    end
  end

  assign a_reserve   = a_reserve_q;
  assign b_reserve   = b_reserve_q;
  assign kn_reserve  = kn_reserve_q;
  assign sa_reserve  = sa_reserve_q | {2{gather_reserve}};
  assign sb_reserve  = sb_reserve_q;

  // The gather reserves both halves at once
  assign gather_room = sa_room_free;

endmodule
