// ============================================================================
// scn_vec_job_chk.sv
// VECTOR tile reader assertions
// ============================================================================

module scn_vec_job_chk
  import scn_pkg::*;
#(
    parameter int unsigned RD_LANES = VecRdLanes
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         tile_valid,
    input logic                         tile_ready,
    input scn_vec_cmd_t                 tile,
    input logic                         row_valid,
    input logic                         row_ready,
    input logic                         row_last,
    input logic          [RD_LANES-1:0] req_valid,
    input scn_spad_req_t [RD_LANES-1:0] req,
    input logic          [RD_LANES-1:0] req_ready
);

  localparam int unsigned Rows = 32;
  localparam int unsigned RowW = $clog2(Rows) + 1;
  localparam int unsigned ScaleWords = 2;
  localparam int unsigned ScaleLane = RD_LANES - ScaleWords;

  // ----------------------------------------------------------------------------
  // Tile
  // ----------------------------------------------------------------------------

  // Only the read geometry of the tile is checked
  /* verilator lint_off UNUSEDSIGNAL */
  scn_vec_cmd_t            tile_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                    tile_take;
  logic                    tile_end;
  logic                    row_reader;
  logic                    mx_in;
  logic         [     3:0] row_words;
  logic         [RowW-1:0] rows_valid;

  assign tile_take  = tile_valid && tile_ready;
  assign tile_end   = row_valid && row_ready && row_last;
  assign row_reader = tile_q.op != VOP_DWCONV;
  assign mx_in      = tile_q.in_fmt != 4'(OUT_FP32);
  assign rows_valid = RowW'(tile_q.blk.m_valid);

  // Words of one row on consecutive lanes
  always_comb begin
    case (tile_q.in_fmt)
      4'(OUT_FP32):                       row_words = 4'(RD_LANES);
      4'(OUT_MXFP8_E4), 4'(OUT_MXFP8_E5): row_words = 4'd2;
      default:                            row_words = 4'd1;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tile_q <= '0;
    end else if (tile_take) begin
      tile_q <= tile;
    end
  end

  a_tile_format :
  assert property (@(posedge clk) disable iff (!rst_n)
      tile_take |-> tile.in_fmt inside {4'(OUT_FP32), 4'(OUT_MXFP8_E4), 4'(OUT_MXFP8_E5), 4'(OUT_MXFP4)})
  else $error("%m: VECTOR tile input format %0d is unknown", tile.in_fmt);

  a_tile_rows :
  assert property (@(posedge clk) disable iff (!rst_n) tile_take |-> tile.blk.m_valid <= 6'(Rows))
  else $error("%m: VECTOR tile of %0d rows", tile.blk.m_valid);

  // ----------------------------------------------------------------------------
  // Reads
  // ----------------------------------------------------------------------------

  // An MX tile reads its scale run ahead of any row word on the two scale
  // lanes. Every other grant of a tile is the next row of its lane, so each
  // row below m_valid is read exactly once, in order, at its own address.
  logic [  RD_LANES-1:0]                    grant;
  logic [  RD_LANES-1:0]                    scale_read;
  logic [  RD_LANES-1:0]                    row_read;
  logic [  RD_LANES-1:0][         RowW-1:0] rows_q;
  logic [  RD_LANES-1:0][SpadWordAddrW-1:0] row_addr;
  logic [  RD_LANES-1:0]                    lane_rows_done;
  logic [ScaleWords-1:0]                    scale_seen_q;
  logic [ScaleWords-1:0]                    scale_expect;

  assign scale_expect = mx_in ? '1 : '0;

  for (genvar lane = 0; lane < RD_LANES; lane++) begin : g_lane
    logic [SpadWordAddrW-1:0] scale_addr;

    assign grant[lane] = req_valid[lane] && req_ready[lane] && row_reader;
    assign row_read[lane] = grant[lane] && !scale_read[lane];
    assign row_addr[lane] = tile_q.in_addr[SpadAddrW-1:4] + SpadWordAddrW'(lane)
                          + SpadWordAddrW'(rows_q[lane]) * SpadWordAddrW'(tile_q.in_pitch16);
    assign lane_rows_done[lane] = rows_q[lane] == (lane < int'(row_words) ? rows_valid : '0);

    if (lane >= ScaleLane) begin : g_scale
      logic seen_q;

      assign scale_read[lane] = grant[lane] && mx_in && !seen_q;
      assign scale_addr = tile_q.in_scale_addr[SpadAddrW-1:4] + SpadWordAddrW'(lane - ScaleLane);
      assign scale_seen_q[lane-ScaleLane] = seen_q;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          seen_q <= 1'b0;
        end else if (tile_take) begin
          seen_q <= 1'b0;
        end else if (scale_read[lane]) begin
          seen_q <= 1'b1;
        end
      end

      a_scale_addr :
      assert property (@(posedge clk) disable iff (!rst_n)
          scale_read[lane] |-> req[lane].word_addr == scale_addr)
      else $error("%m: scale word read at %h, not %h", req[lane].word_addr, scale_addr);
    end else begin : g_row_only
      assign scale_read[lane] = 1'b0;
      assign scale_addr       = '0;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rows_q[lane] <= '0;
      end else if (tile_take) begin
        rows_q[lane] <= '0;
      end else if (row_read[lane]) begin
        rows_q[lane] <= rows_q[lane] + RowW'(1);
      end
    end

    a_row_lane :
    assert property (@(posedge clk) disable iff (!rst_n)
        row_read[lane] |-> lane < int'(row_words) && rows_q[lane] < rows_valid)
    else $error("%m: lane %0d read past the %0d rows of the tile", lane, rows_valid);

    a_row_in_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        row_read[lane] |-> req[lane].word_addr == row_addr[lane])
    else
      $error(
          "%m: lane %0d read word %h, but row %0d is at %h",
          lane,
          req[lane].word_addr,
          rows_q[lane],
          row_addr[lane]
      );
  end

  a_rows_read_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      tile_end && row_reader |-> lane_rows_done == '1 && scale_seen_q == scale_expect)
  else $error("%m: tile ended with rows %p read on its lanes", rows_q);

endmodule

bind scn_vec_job scn_vec_job_chk #(
    .RD_LANES(RD_LANES)
) u_scn_vec_job_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .tile_valid(cmd_vec_job_valid),
    .tile_ready(cmd_vec_job_ready),
    .tile      (cmd_vec_job),
    .row_valid (job_vec_row_valid),
    .row_ready (vec_job_row_ready),
    .row_last  (job_vec_row.last_row),
    .req_valid (job_spad_req_valid),
    .req       (job_spad_req),
    .req_ready (spad_job_req_ready)
);
