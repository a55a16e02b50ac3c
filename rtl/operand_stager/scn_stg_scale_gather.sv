// ============================================================================
// scn_stg_scale_gather.sv
// Per-row input scale gather of CONV tiles
// ============================================================================

module scn_stg_scale_gather
  import scn_pkg::*;
  import scn_stg_pkg::*;
#(
    parameter  int unsigned Rows      = ArrayRows,
    localparam int unsigned GroupRows = 8,
    localparam int unsigned Groups    = Rows / GroupRows,
    localparam int unsigned GroupW    = (Groups > 1) ? $clog2(Groups) : 1,
    localparam int unsigned IndexW    = $clog2(GroupRows),
    localparam int unsigned Halves    = 2
) (
    input logic clk,
    input logic rst_n,

    // Tile start and abort
    input  logic                              start_valid,
    input  logic                              start_tag,
    input  logic              [          5:0] start_rows,
    input  logic              [          5:0] start_blocks,
    input  logic              [SpadAddrW-1:0] start_base,
    /* verilator lint_off UNUSEDSIGNAL */
    input  scn_stg_conv_cfg_t                 start_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                              abort_valid,
    input  logic                              abort_tag,
    output logic                              gather_free,
    output logic                              gather_drained,
    output logic                              gather_inflight,
    output logic                              gather_tag,

    // Walk geometry of the gather's own tile, and its row origins. The table
    // registers the group, so the group of the next cycle is given.
    /* verilator lint_off UNUSEDSIGNAL */
    input  scn_stg_conv_cfg_t                 cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic              [   GroupW-1:0] table_group,
    input  scn_stg_conv_row_t [GroupRows-1:0] table_entry,

    // Scale buffer credits, both halves at once. The room given already
    // counts the reservation that is registered here.
    input  logic [Halves-1:0] room,
    output logic              reserve,

    // Scratchpad lane
    output logic                     req_valid,
    output logic [SpadWordAddrW-1:0] req_word_addr,
    output logic                     req_tag,
    input  logic                     req_ready,
    input  logic [ SpadWordBits-1:0] rdata,
    output logic                     return_read,

    // Assembled scale words of one block
    output logic                                write_valid,
    output logic                                write_tag,
    output logic [Halves-1:0][SpadWordBits-1:0] write_word
);

  typedef struct packed {
    logic                                    tag;
    logic [GroupW-1:0]                       group;
    logic                                    first;
    logic                                    last;
    logic                                    tile_first;
    logic [7:0]                              unit;
    logic [GroupRows-1:0]                    live;
    logic [GroupRows-1:0]                    pad;
    logic [GroupRows-1:0][SpadWordAddrW-1:0] word;
    logic [GroupRows-1:0][3:0]               offset;
  } group_t;

  typedef struct packed {
    logic                      tag;
    logic [GroupW-1:0]         group;
    logic                      last;
    logic                      read;
    logic [SpadWordAddrW-1:0]  word;
    logic [7:0]                unit;
    logic [GroupRows-1:0]      mask;
    logic [GroupRows-1:0]      pad;
    logic [GroupRows-1:0][3:0] offset;
  } run_t;

  // --------------------------------------------------------------------------
  // Group generator
  // --------------------------------------------------------------------------

  // One group of eight rows per cycle. After the last group of a block the
  // kernel position steps to the next scale block: the next channel block
  // of the pixel, then the next kernel column, then the next kernel row.
  typedef enum logic [1:0] {
    GenIdle,
    GenRun,
    GenClose
  } gen_state_e;

  gen_state_e                 gen_state_q;
  logic                       tag_q;
  logic       [          5:0] rows_q;
  logic       [          5:0] blocks_left_q;
  logic       [   GroupW-1:0] group_q;
  logic       [   GroupW-1:0] last_group;
  logic                       tile_first_q;
  logic       [SpadAddrW-1:0] base_q;
  logic       [     DimW-1:0] c_block_q;
  logic       [          7:0] kx_q;
  logic       [  KernelW-1:0] dy_q;
  logic       [  KernelW-1:0] dx_q;
  logic       [SpadAddrW-1:0] pix_row_q;
  logic       [SpadAddrW-1:0] pix_ofs_q;
  logic       [ Pitch16W-1:0] plane_q;
  logic                       gen_push;
  logic                       gen_ready;
  logic                       gen_abort;
  logic                       gen_block_end;
  logic                       gen_done;
  logic                       start;
  group_t                     gen_group;

  assign last_group = GroupW'((rows_q - 6'd1) >> IndexW);
  assign gen_abort = abort_valid && (gen_state_q == GenRun) && (abort_tag == tag_q);
  assign gen_push = ((gen_state_q == GenRun) && !gen_abort) || (gen_state_q == GenClose);
  assign gen_block_end = (group_q == last_group);
  assign gen_done      = gen_push && gen_ready && (gen_state_q == GenRun) && gen_block_end
                         && (blocks_left_q == 6'd1);
  assign start = start_valid && gather_free && (start_blocks != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_state_q <= GenIdle;
    end else begin
      unique case (gen_state_q)
        GenIdle:  if (start) gen_state_q <= GenRun;
        GenRun: begin
          if (gen_abort) begin
            // A block with groups already sent is closed with an empty group,
            // so that its reserved credits are returned
            gen_state_q <= (group_q != '0) ? GenClose : GenIdle;
          end else if (gen_done) begin
            gen_state_q <= GenIdle;
          end
        end
        GenClose: if (gen_ready) gen_state_q <= GenIdle;
        default:  gen_state_q <= GenIdle;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_q         <= 1'b0;
      rows_q        <= '0;
      blocks_left_q <= '0;
      group_q       <= '0;
      tile_first_q  <= 1'b0;
      base_q        <= '0;
      c_block_q     <= '0;
      kx_q          <= '0;
      dy_q          <= '0;
      dx_q          <= '0;
      pix_row_q     <= '0;
      pix_ofs_q     <= '0;
      plane_q       <= '0;
    end else if (start) begin
      tag_q         <= start_tag;
      rows_q        <= start_rows;
      blocks_left_q <= start_blocks;
      group_q       <= '0;
      tile_first_q  <= 1'b1;
      base_q        <= start_base;
      c_block_q     <= start_cfg.c_block_first;
      kx_q          <= start_cfg.kx_first;
      dy_q          <= start_cfg.dy_first;
      dx_q          <= start_cfg.dx_first;
      pix_row_q     <= start_cfg.pix_row_first;
      pix_ofs_q     <= start_cfg.pix_row_first + SpadAddrW'(start_cfg.dx_first);
      plane_q       <= start_cfg.plane_first16;
    end else if (gen_abort) begin
      group_q <= '0;
    end else if (gen_push && gen_ready && (gen_state_q == GenRun)) begin
      tile_first_q <= 1'b0;
      if (!gen_block_end) begin
        group_q <= group_q + GroupW'(1);
      end else begin
        group_q       <= '0;
        blocks_left_q <= blocks_left_q - 6'd1;
        if (c_block_q != cfg.ch_blocks - DimW'(1)) begin
          c_block_q <= c_block_q + DimW'(1);
          plane_q   <= plane_q + cfg.plane_pitch16;
        end else if (kx_q != cfg.kw - 8'd1) begin
          c_block_q <= '0;
          plane_q   <= '0;
          kx_q      <= kx_q + 8'd1;
          dx_q      <= dx_q + KernelW'(cfg.dilation_w);
          pix_ofs_q <= pix_ofs_q + SpadAddrW'(cfg.dilation_w);
        end else begin
          c_block_q <= '0;
          plane_q   <= '0;
          kx_q      <= '0;
          dx_q      <= '0;
          dy_q      <= dy_q + KernelW'(cfg.dilation_h);
          pix_row_q <= pix_row_q + cfg.dh_iw;
          pix_ofs_q <= pix_row_q + cfg.dh_iw;
        end
      end
    end
  end

  // Scale of row r: base + plane + (iy0 + dy) x IW + (ix0 + dx)
  logic [SpadAddrW-1:0] block_addr;

  assign block_addr = base_q + {plane_q, 4'd0} + pix_ofs_q;

  // The group of the next cycle. An abort is left out, because the groups
  // of an aborted tile are not read, and the group is zero whenever the
  // generator is idle.
  always_comb begin
    table_group = '0;
    if (gen_state_q == GenRun) begin
      table_group = group_q;
      if (gen_ready) begin
        table_group = gen_block_end ? '0 : group_q + GroupW'(1);
      end
    end
  end

  logic [GroupRows-1:0][SpadAddrW-1:0] row_addr;

  for (genvar i = 0; i < GroupRows; i++) begin : g_row_addr
    assign row_addr[i] = block_addr + table_entry[i].pix;
  end

  always_comb begin
    gen_group            = '0;
    gen_group.tag        = tag_q;
    gen_group.group      = group_q;
    gen_group.first      = (group_q == '0);
    gen_group.last       = gen_block_end || (gen_state_q == GenClose);
    gen_group.tile_first = tile_first_q;
    gen_group.unit       = cfg.unit_scale;
    if (gen_state_q == GenRun) begin
      for (int i = 0; i < GroupRows; i++) begin
        gen_group.live[i] = (6'(GroupRows * group_q + i) < rows_q);
        gen_group.pad[i] =
            !conv_inside(table_entry[i].iy, table_entry[i].ix, dy_q, dx_q, cfg.ih, cfg.iw);
        gen_group.word[i] = row_addr[i][SpadAddrW-1:4];
        gen_group.offset[i] = row_addr[i][3:0];
      end
    end else begin
      gen_group.first = 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Run split
  // --------------------------------------------------------------------------

  // A run is the rows of a group, from the first one not yet served, whose
  // scales sit in one word. Padded rows join any run, and a run whose word
  // was the last one read takes it again without a read.
  group_t                     head;
  logic                       head_valid;
  logic                       head_take;
  logic   [         IndexW:0] index_q;
  logic                       last_word_valid_q;
  logic   [SpadWordAddrW-1:0] last_word_q;
  logic   [    GroupRows-1:0] candidate;
  logic   [    GroupRows-1:0] real_row;
  logic                       any_real;
  logic   [SpadWordAddrW-1:0] run_word;
  logic   [         IndexW:0] run_stop;
  logic   [    GroupRows-1:0] run_mask;
  logic                       run_read;
  logic                       run_fire;
  logic                       run_space;
  logic                       run_room;
  logic                       word_known;
  run_t                       run;

  // The group queue is only ever read at its head
  /* verilator lint_off UNUSEDSIGNAL */
  logic   [              1:0] group_count;
  logic                       group_almost_full;
  /* verilator lint_on UNUSEDSIGNAL */

  scn_fifo #(
      .WIDTH($bits(group_t)),
      .DEPTH(2)
  ) u_groups (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (gen_push),
      .in_ready   (gen_ready),
      .in_data    (gen_group),
      .out_valid  (head_valid),
      .out_ready  (head_take),
      .out_data   (head),
      .count      (group_count),
      .almost_full(group_almost_full)
  );

  always_comb begin
    candidate = '0;
    for (int i = 0; i < GroupRows; i++) begin
      candidate[i] = head.live[i] && ((IndexW + 1)'(i) >= index_q);
    end
    real_row = candidate & ~head.pad;
    any_real = (real_row != '0);
    run_word = '0;
    for (int i = GroupRows - 1; i >= 0; i--) begin
      if (real_row[i]) run_word = head.word[i];
    end
    run_stop = (IndexW + 1)'(GroupRows);
    for (int i = GroupRows - 1; i >= 0; i--) begin
      if (real_row[i] && (head.word[i] != run_word)) run_stop = (IndexW + 1)'(i);
    end
    run_mask = '0;
    for (int i = 0; i < GroupRows; i++) begin
      run_mask[i] = candidate[i] && ((IndexW + 1)'(i) < run_stop);
    end
  end

  assign word_known = last_word_valid_q && !(head.tile_first && (index_q == '0) && head.first);
  assign run_read   = any_real && !(word_known && (last_word_q == run_word));
  assign run_room   = !(head.first && (index_q == '0)) || (&room);
  assign run_fire   = head_valid && run_space && run_room;
  assign head_take  = run_fire && (run_stop == (IndexW + 1)'(GroupRows));

  logic reserve_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserve_q <= 1'b0;
    end else begin
      reserve_q <= run_fire && head.first && (index_q == '0);
    end
  end

  assign reserve = reserve_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      index_q <= '0;
    end else if (run_fire) begin
      index_q <= head_take ? '0 : run_stop;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_word_valid_q <= 1'b0;
      last_word_q       <= '0;
    end else if (run_fire && any_real) begin
      last_word_valid_q <= 1'b1;
      last_word_q       <= run_word;
    end else if (run_fire && head.tile_first && head.first && (index_q == '0)) begin
      last_word_valid_q <= 1'b0;
    end
  end

  always_comb begin
    run        = '0;
    run.tag    = head.tag;
    run.group  = head.group;
    run.last   = head.last && head_take;
    run.read   = run_read;
    run.word   = run_word;
    run.unit   = head.unit;
    run.mask   = run_mask;
    run.pad    = head.pad;
    run.offset = head.offset;
  end

  // --------------------------------------------------------------------------
  // Lane request
  // --------------------------------------------------------------------------

  // A run without a read leaves at once and returns after the read latency,
  // in order with the reads.
  run_t issue;
  logic issue_valid;
  logic issue_go;

  scn_skid #(
      .WIDTH($bits(run_t))
  ) u_issue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (run_fire),
      .in_ready (run_space),
      .in_data  (run),
      .out_valid(issue_valid),
      .out_ready(req_ready || !issue.read),
      .out_data (issue)
  );

  assign issue_go      = issue_valid && (req_ready || !issue.read);
  assign req_valid     = issue_valid && issue.read;
  assign req_word_addr = issue.word;
  assign req_tag       = issue.tag;

  // --------------------------------------------------------------------------
  // Return and assembly
  // --------------------------------------------------------------------------

  run_t [SpadRdLatency-1:0] delay_q;
  logic [SpadRdLatency-1:0] delay_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay_valid_q <= '0;
    end else begin
      delay_valid_q <= {delay_valid_q[SpadRdLatency-2:0], issue_go};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay_q <= '0;
    end else begin
      delay_q <= {delay_q[SpadRdLatency-2:0], issue};
    end
  end

  run_t                         done;
  logic                         done_valid;
  logic [SpadWordBits-1:0]      held_word_q;
  logic [SpadWordBits-1:0]      done_word;
  logic [        Rows-1:0][7:0] assembly_q;
  logic [        Rows-1:0][7:0] assembly;

  assign done        = delay_q[SpadRdLatency-1];
  assign done_valid  = delay_valid_q[SpadRdLatency-1];
  assign return_read = done_valid && done.read;
  assign done_word   = done.read ? rdata : held_word_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_word_q <= '0;
    end else if (return_read) begin
      held_word_q <= rdata;
    end
  end

  always_comb begin
    assembly = assembly_q;
    for (int i = 0; i < GroupRows; i++) begin
      if (done_valid && done.mask[i]) begin
        assembly[GroupRows*done.group+i] = done.pad[i] ? done.unit : done_word[8*done.offset[i]+:8];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      assembly_q <= '0;
    end else if (done_valid) begin
      assembly_q <= done.last ? '0 : assembly;
    end
  end

  // The assembled block leaves from a register, so read data never crosses
  // this module in the cycle it arrives
  logic                                write_valid_q;
  logic                                write_tag_q;
  logic [Halves-1:0][SpadWordBits-1:0] write_word_q;
  logic [Halves-1:0][SpadWordBits-1:0] write_word_d;

  // Half h of the scale run holds rows 16h to 16h + 15
  for (genvar h = 0; h < Halves; h++) begin : g_half
    for (genvar b = 0; b < SpadWordB; b++) begin : g_byte
      if (SpadWordB * h + b < Rows) begin : g_row
        assign write_word_d[h][8*b+:8] = assembly[SpadWordB*h+b];
      end else begin : g_none
        assign write_word_d[h][8*b+:8] = 8'd0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q <= 1'b0;
      write_tag_q   <= 1'b0;
    end else begin
      write_valid_q <= done_valid && done.last;
      write_tag_q   <= done.tag;
    end
  end

  always_ff @(posedge clk) begin
    if (done_valid && done.last) begin
      write_word_q <= write_word_d;
    end
  end

  assign write_valid     = write_valid_q;
  assign write_tag       = write_tag_q;
  assign write_word      = write_word_q;

  // --------------------------------------------------------------------------
  // Status
  // --------------------------------------------------------------------------

  // A tile starts only on an idle generator, so the start never waits on a
  // path through this module
  assign gather_free     = (gen_state_q == GenIdle);
  assign gather_drained  = (gen_state_q == GenIdle) && !head_valid && !issue_valid;
  assign gather_inflight = !gather_drained || (delay_valid_q != '0) || write_valid_q;
  assign gather_tag      = tag_q;

endmodule
