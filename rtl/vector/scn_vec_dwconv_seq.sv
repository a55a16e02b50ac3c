// ============================================================================
// scn_vec_dwconv_seq.sv
// Depthwise convolution read sequence and addresses
// ============================================================================

module scn_vec_dwconv_seq
  import scn_pkg::*;
  import scn_vec_dwconv_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Tile start. The command's output side and parameters are not read here.
    input logic         job_seq_start,
    /* verilator lint_off UNUSEDSIGNAL */
    input scn_vec_cmd_t job_seq_cmd,
    /* verilator lint_on UNUSEDSIGNAL */

    // Items to the reader
    output logic         seq_read_item_valid,
    input  logic         read_seq_item_ready,
    output scn_dw_item_t seq_read_item
);

  localparam int unsigned Stages = 3;

  typedef logic signed [DwCoordW-1:0] coord_t;

  typedef struct packed {
    logic                     weight;
    logic                     beyond;
    logic                     first_tap;
    logic                     last_tap;
    logic                     bank;
    logic [DwGroupRowW-1:0]   row;
    logic [SpadWordAddrW-1:0] word_addr;
  } item_head_t;

  // ----------------------------------------------------------------------------
  // Tile geometry
  // ----------------------------------------------------------------------------

  scn_conv_geom_t                     geom_q;
  logic           [SpadWordAddrW-1:0] in_word_q;
  logic           [    SpadAddrW-1:0] scale_base_q;
  logic           [SpadWordAddrW-1:0] w_word_q;
  logic           [SpadWordAddrW-1:0] tap_words_q;
  logic           [     DwGroupW-1:0] last_group_q;
  logic           [              5:0] m_valid_q;

  always_ff @(posedge clk) begin
    if (job_seq_start) begin
      geom_q       <= job_seq_cmd.geom;
      in_word_q    <= job_seq_cmd.in_addr[SpadAddrW-1:4];
      scale_base_q <= job_seq_cmd.in_scale_addr;
      w_word_q     <= job_seq_cmd.w_addr[SpadAddrW-1:4];
      // CP FP32 weights of one kernel position take CP / 4 words
      tap_words_q  <= SpadWordAddrW'(job_seq_cmd.channel_pitch >> 2);
      last_group_q <= DwGroupW'((job_seq_cmd.blk.m_valid - 6'd1) >> DwGroupRowW);
      m_valid_q    <= job_seq_cmd.blk.m_valid;
    end
  end

  // ----------------------------------------------------------------------------
  // Counters
  // ----------------------------------------------------------------------------

  // The first cycle after the start forms the window origin of tile row 0
  logic                       setup_q;
  logic                       run_q;
  logic                       weight_phase_q;
  logic   [     DwGroupW-1:0] group_q;
  logic   [  DwGroupRowW-1:0] row_q;
  logic   [              7:0] ky_q;
  logic   [              7:0] kx_q;
  coord_t                     tap_y_q;
  coord_t                     tap_x_q;
  logic   [SpadWordAddrW-1:0] tap_word_q;
  coord_t                     next_y_q;
  coord_t                     next_x_q;
  logic   [             15:0] next_ox_q;
  coord_t [  DwGroupRows-1:0] base_y_q;
  coord_t [  DwGroupRows-1:0] base_x_q;
  logic                       advance;
  logic                       emit;
  logic                       first_tap;
  logic                       last_kx;
  logic                       last_ky;
  logic                       last_item;
  logic                       ox_wrap;
  coord_t                     row_y;
  coord_t                     row_x;

  assign emit = run_q && advance;
  assign first_tap = ky_q == 8'd0 && kx_q == 8'd0;
  assign last_kx = kx_q == geom_q.kw - 8'd1;
  assign last_ky = ky_q == geom_q.kh - 8'd1;
  assign last_item = !weight_phase_q && row_q == DwGroupRowW'(DwGroupRows - 1) && last_kx && last_ky
                  && group_q == last_group_q;
  assign ox_wrap = next_ox_q + 16'd1 == geom_q.ow;
  assign row_y = first_tap ? next_y_q : base_y_q[row_q];
  assign row_x = first_tap ? next_x_q : base_x_q[row_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_q        <= 1'b0;
      run_q          <= 1'b0;
      weight_phase_q <= 1'b0;
      group_q        <= '0;
      row_q          <= '0;
      ky_q           <= '0;
      kx_q           <= '0;
    end else if (job_seq_start) begin
      setup_q        <= 1'b1;
      run_q          <= 1'b0;
      weight_phase_q <= 1'b1;
      group_q        <= '0;
      row_q          <= '0;
      ky_q           <= '0;
      kx_q           <= '0;
    end else if (setup_q) begin
      setup_q <= 1'b0;
      run_q   <= 1'b1;
    end else if (emit) begin
      if (last_item) begin
        run_q <= 1'b0;
      end
      if (weight_phase_q) begin
        weight_phase_q <= 1'b0;
      end else if (row_q != DwGroupRowW'(DwGroupRows - 1)) begin
        row_q <= row_q + DwGroupRowW'(1);
      end else begin
        row_q          <= '0;
        weight_phase_q <= 1'b1;
        if (!last_kx) begin
          kx_q <= kx_q + 8'd1;
        end else begin
          kx_q <= '0;
          if (!last_ky) begin
            ky_q <= ky_q + 8'd1;
          end else begin
            ky_q    <= '0;
            group_q <= group_q + DwGroupW'(1);
          end
        end
      end
    end
  end

  // Kernel offsets, stepped with the counters
  always_ff @(posedge clk) begin
    if (job_seq_start) begin
      tap_y_q    <= '0;
      tap_x_q    <= '0;
      tap_word_q <= job_seq_cmd.w_addr[SpadAddrW-1:4];
    end else if (emit && !weight_phase_q && row_q == DwGroupRowW'(DwGroupRows - 1)) begin
      if (!last_kx) begin
        tap_x_q    <= tap_x_q + coord_t'(geom_q.dilation_w);
        tap_word_q <= tap_word_q + tap_words_q;
      end else begin
        tap_x_q <= '0;
        if (!last_ky) begin
          tap_y_q    <= tap_y_q + coord_t'(geom_q.dilation_h);
          tap_word_q <= tap_word_q + tap_words_q;
        end else begin
          tap_y_q    <= '0;
          tap_word_q <= w_word_q;
        end
      end
    end
  end

  // Window origins. The first kernel position of a group walks the output
  // pixels in raster order and keeps each row's origin for the later ones.
  always_ff @(posedge clk) begin
    if (setup_q) begin
      next_y_q <= coord_t'(geom_q.oy_first) * coord_t'(geom_q.stride_h) - coord_t'(geom_q.pad_top);
      next_x_q <= coord_t'(geom_q.ox_first) * coord_t'(geom_q.stride_w) - coord_t'(geom_q.pad_left);
      next_ox_q <= geom_q.ox_first;
    end else if (emit && !weight_phase_q && first_tap) begin
      base_y_q[row_q] <= next_y_q;
      base_x_q[row_q] <= next_x_q;
      if (ox_wrap) begin
        next_ox_q <= '0;
        next_y_q  <= next_y_q + coord_t'(geom_q.stride_h);
        next_x_q  <= -coord_t'(geom_q.pad_left);
      end else begin
        next_ox_q <= next_ox_q + 16'd1;
        next_x_q  <= next_x_q + coord_t'(geom_q.stride_w);
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Stage 1: input position
  // ----------------------------------------------------------------------------

  logic       [Stages:1] valid_q;
  item_head_t            head_s1;
  coord_t                iy_s1;
  coord_t                ix_s1;
  logic       [     5:0] out_row;

  assign advance = !valid_q[Stages] || read_seq_item_ready;
  assign out_row = {1'b0, group_q, row_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (job_seq_start) begin
      valid_q <= '0;
    end else if (advance) begin
      valid_q <= {valid_q[Stages-1:1], run_q};
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      head_s1.weight    <= weight_phase_q;
      head_s1.beyond    <= out_row >= m_valid_q;
      head_s1.first_tap <= first_tap;
      head_s1.last_tap  <= last_kx && last_ky;
      head_s1.bank      <= group_q[0];
      head_s1.row       <= row_q;
      head_s1.word_addr <= tap_word_q;
      iy_s1             <= row_y + tap_y_q;
      ix_s1             <= row_x + tap_x_q;
    end
  end

  // ----------------------------------------------------------------------------
  // Stage 2: padding and products
  // ----------------------------------------------------------------------------

  // Addresses are formed modulo the address width, which is exact for every
  // position inside the image. A padded position is never read.
  item_head_t                     head_s2;
  logic                           outside_s2;
  logic       [SpadWordAddrW-1:0] row_words_s2;
  logic       [SpadWordAddrW-1:0] pixel_words_s2;
  logic       [    SpadAddrW-1:0] scale_row_s2;
  logic       [    SpadAddrW-1:0] scale_col_s2;

  always_ff @(posedge clk) begin
    if (advance) begin
      head_s2 <= head_s1;
      outside_s2     <= iy_s1 < 0 || iy_s1 >= coord_t'(geom_q.ih) || ix_s1 < 0
                     || ix_s1 >= coord_t'(geom_q.iw);
      row_words_s2 <= iy_s1[15:0] * geom_q.row_pitch16;
      pixel_words_s2 <= ix_s1[15:0] * geom_q.pixel_pitch16;
      scale_row_s2 <= SpadAddrW'(iy_s1[15:0]) * SpadAddrW'(geom_q.iw);
      scale_col_s2 <= ix_s1[SpadAddrW-1:0];
    end
  end

  // ----------------------------------------------------------------------------
  // Stage 3: addresses
  // ----------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (advance) begin
      seq_read_item.weight <= head_s2.weight;
      seq_read_item.padded <= !head_s2.weight && (head_s2.beyond || outside_s2);
      seq_read_item.first_tap <= head_s2.first_tap;
      seq_read_item.last_tap <= head_s2.last_tap;
      seq_read_item.bank <= head_s2.bank;
      seq_read_item.row <= head_s2.row;
      seq_read_item.word_addr  <= head_s2.weight ? head_s2.word_addr
                                                 : in_word_q + row_words_s2 + pixel_words_s2;
      seq_read_item.scale_addr <= scale_base_q + scale_row_s2 + scale_col_s2;
    end
  end

  assign seq_read_item_valid = valid_q[Stages];

endmodule
