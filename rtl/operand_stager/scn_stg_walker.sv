// ============================================================================
// scn_stg_walker.sv
// Scratchpad address walker for one read lane
// ============================================================================

module scn_stg_walker
  import scn_pkg::*;
  import scn_stg_pkg::*;
#(
    parameter int unsigned CountW = 10
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  start_valid,
    input  logic                                  start_tag,
    input  logic                                  start_conv,
    input  logic              [    SpadAddrW-1:0] start_base,
    input  logic              [       CountW-1:0] start_inner_count,
    input  logic              [    SpadAddrW-1:0] start_inner_stride,
    input  logic              [       CountW-1:0] start_outer_count,
    input  logic              [    SpadAddrW-1:0] start_outer_stride,
    /* verilator lint_off UNUSEDSIGNAL */
    input  scn_stg_conv_cfg_t                     start_conv_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                  abort_valid,
    input  logic                                  abort_tag,
    output logic                                  walk_busy,
    output logic                                  walk_free,
    output logic                                  walk_tag,
    output logic              [       CountW-1:0] walk_inner,
    output logic                                  walk_tag_next,
    output logic              [       CountW-1:0] walk_inner_next,
    input  logic                                  walk_room,
    /* verilator lint_off UNUSEDSIGNAL */
    input  scn_stg_conv_cfg_t                     conv_cfg,
    input  scn_stg_conv_row_t                     conv_row,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                  load_valid,
    output logic              [       CountW-1:0] load_inner,
    output logic                                  req_valid,
    output logic                                  req_pad,
    output logic              [SpadWordAddrW-1:0] req_word_addr,
    output logic                                  req_tag,
    output logic              [       CountW-1:0] req_inner,
    input  logic                                  req_ready
);

  typedef struct packed {
    logic                     pad;
    logic [SpadWordAddrW-1:0] word_addr;
    logic                     tag;
    logic [CountW-1:0]        inner;
  } walk_req_t;

  // --------------------------------------------------------------------------
  // Walk position
  // --------------------------------------------------------------------------

  logic                 busy_q;
  logic                 tag_q;
  logic                 conv_q;
  logic [   CountW-1:0] inner_q;
  logic [   CountW-1:0] outer_q;
  logic [   CountW-1:0] inner_count_q;
  logic [   CountW-1:0] outer_count_q;
  logic [SpadAddrW-1:0] inner_stride_q;
  logic [SpadAddrW-1:0] outer_stride_q;
  logic [SpadAddrW-1:0] addr_q;
  logic [SpadAddrW-1:0] outer_base_q;
  logic [SpadAddrW-1:0] inner_next_addr;
  logic [SpadAddrW-1:0] outer_next_addr;
  logic                 inner_last;
  logic                 outer_last;
  logic                 space;
  logic                 load;
  logic                 abort_hit;
  logic                 start;
  logic                 finishing;

  assign abort_hit = abort_valid && busy_q && (abort_tag == tag_q);
  assign inner_last = (inner_q == inner_count_q - CountW'(1));
  assign outer_last = (outer_q == outer_count_q - CountW'(1));
  assign load = busy_q && !abort_hit && walk_room && space;
  assign inner_next_addr = addr_q + inner_stride_q;
  assign outer_next_addr = outer_base_q + outer_stride_q;

  // The next walk may start in the cycle of the last load, so tiles follow
  // each other on the lane without a gap.
  assign finishing = busy_q && walk_room && space && inner_last && outer_last;
  assign start = start_valid && (!busy_q || finishing || abort_hit)
                 && (start_inner_count != '0) && (start_outer_count != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
    end else if (start || abort_hit || (load && inner_last && outer_last)) begin
      busy_q <= start;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_q          <= 1'b0;
      conv_q         <= 1'b0;
      inner_count_q  <= '0;
      outer_count_q  <= '0;
      inner_stride_q <= '0;
      outer_stride_q <= '0;
    end else if (start) begin
      tag_q          <= start_tag;
      conv_q         <= start_conv;
      inner_count_q  <= start_inner_count;
      outer_count_q  <= start_outer_count;
      inner_stride_q <= start_inner_stride;
      outer_stride_q <= start_outer_stride;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inner_q      <= '0;
      outer_q      <= '0;
      addr_q       <= '0;
      outer_base_q <= '0;
    end else if (start) begin
      inner_q      <= '0;
      outer_q      <= '0;
      addr_q       <= start_base;
      outer_base_q <= start_base;
    end else if (load) begin
      if (inner_last) begin
        inner_q      <= '0;
        outer_q      <= outer_q + CountW'(1);
        addr_q       <= outer_next_addr;
        outer_base_q <= outer_next_addr;
      end else begin
        inner_q <= inner_q + CountW'(1);
        addr_q  <= inner_next_addr;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Kernel position of an im2col walk
  // --------------------------------------------------------------------------

  // The outer step moves one word along K: the next channel word of the
  // pixel, then the next kernel column, then the next kernel row.
  logic [    DimW-1:0] c_word_q;
  logic [         7:0] kx_q;
  logic [ KernelW-1:0] dy_q;
  logic [ KernelW-1:0] dx_q;
  logic [Pitch16W-1:0] kofs_row_q;
  logic [Pitch16W-1:0] kofs_col_q;
  logic [Pitch16W-1:0] kofs_q;
  logic                c_last;
  logic                kx_last;
  logic [Pitch16W-1:0] kofs_col_next;
  logic [Pitch16W-1:0] kofs_row_next;

  assign c_last        = (c_word_q == conv_cfg.ch_words - DimW'(1));
  assign kx_last       = (kx_q == conv_cfg.kw - 8'd1);
  assign kofs_col_next = kofs_col_q + conv_cfg.dw_pix16;
  assign kofs_row_next = kofs_row_q + conv_cfg.dh_row16;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_word_q   <= '0;
      kx_q       <= '0;
      dy_q       <= '0;
      dx_q       <= '0;
      kofs_row_q <= '0;
      kofs_col_q <= '0;
      kofs_q     <= '0;
    end else if (start) begin
      c_word_q <= start_conv_cfg.c_word_first;
      kx_q <= start_conv_cfg.kx_first;
      dy_q <= start_conv_cfg.dy_first;
      dx_q <= start_conv_cfg.dx_first;
      kofs_row_q <= start_conv_cfg.kofs_row_first;
      kofs_col_q <= start_conv_cfg.kofs_col_first;
      kofs_q     <= start_conv_cfg.kofs_row_first + start_conv_cfg.kofs_col_first
                    + Pitch16W'(start_conv_cfg.c_word_first);
    end else if (load && inner_last && conv_q) begin
      if (!c_last) begin
        c_word_q <= c_word_q + DimW'(1);
        kofs_q   <= kofs_q + Pitch16W'(1);
      end else if (!kx_last) begin
        c_word_q   <= '0;
        kx_q       <= kx_q + 8'd1;
        dx_q       <= dx_q + KernelW'(conv_cfg.dilation_w);
        kofs_col_q <= kofs_col_next;
        kofs_q     <= kofs_row_q + kofs_col_next;
      end else begin
        c_word_q   <= '0;
        kx_q       <= '0;
        dx_q       <= '0;
        dy_q       <= dy_q + KernelW'(conv_cfg.dilation_h);
        kofs_row_q <= kofs_row_next;
        kofs_col_q <= '0;
        kofs_q     <= kofs_row_next;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Request queue
  // --------------------------------------------------------------------------

  // A padded window position issues no read. It leaves the queue at once and
  // returns a zero word after the read latency, in order with the reads.
  walk_req_t load_req;
  walk_req_t head_req;
  logic      head_valid;

  always_comb begin
    load_req       = '0;
    load_req.tag   = tag_q;
    load_req.inner = inner_q;
    if (conv_q) begin
      load_req.word_addr = SpadWordAddrW'(conv_row.origin16 + kofs_q);
      load_req.pad = !conv_inside(conv_row.iy, conv_row.ix, dy_q, dx_q, conv_cfg.ih, conv_cfg.iw);
    end else begin
      load_req.word_addr = addr_q[SpadAddrW-1:4];
    end
  end

  scn_skid #(
      .WIDTH($bits(walk_req_t))
  ) u_req (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (load),
      .in_ready (space),
      .in_data  (load_req),
      .out_valid(head_valid),
      .out_ready(req_ready || head_req.pad),
      .out_data (head_req)
  );

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------

  assign walk_busy       = busy_q;
  assign walk_free       = !busy_q || finishing;
  assign walk_tag        = tag_q;
  assign walk_inner      = inner_q;

  // Position of the next cycle, for tables that register their read address
  assign walk_tag_next   = start ? start_tag : tag_q;
  assign walk_inner_next = start ? '0 : !load ? inner_q : inner_last ? '0 : inner_q + CountW'(1);
  assign load_valid      = load;
  assign load_inner      = inner_q;
  assign req_valid       = head_valid && !head_req.pad;
  assign req_pad         = head_valid && head_req.pad;
  assign req_word_addr   = head_req.word_addr;
  assign req_tag         = head_req.tag;
  assign req_inner       = head_req.inner;

endmodule
