// ============================================================================
// scn_vec_dwconv.sv
// Depthwise convolution of VECTOR tiles
// ============================================================================

module scn_vec_dwconv
  import scn_pkg::*;
  import scn_vec_dwconv_pkg::*;
#(
    parameter int unsigned LANES    = VecLanes,
    parameter int unsigned RD_LANES = VecRdLanes
) (
    input logic clk,
    input logic rst_n,

    // Tile start
    input logic         job_dw_start,
    input scn_vec_cmd_t job_dw_cmd,

    // Scratchpad read lanes
    output logic          [RD_LANES-1:0]                   dw_spad_req_valid,
    output scn_spad_req_t [RD_LANES-1:0]                   dw_spad_req,
    input  logic          [RD_LANES-1:0]                   spad_dw_req_ready,
    input  logic          [RD_LANES-1:0][SpadWordBits-1:0] spad_dw_rdata,

    // Words of the item popped a cycle earlier for the job reader's MX
    // conversion, and the converted pixel back
    output logic [RD_LANES-1:0][SpadWordBits-1:0] dw_job_pixel_words,
    output logic [         7:0]                   dw_job_pixel_scale,
    input  logic [   LANES-1:0][       Fp32W-1:0] job_dw_pixel,

    // Output rows in tile order
    input  logic [      5:0]            job_dw_out_row,
    output logic                        dw_job_row_valid,
    input  logic                        job_dw_row_take,
    output logic [LANES-1:0][Fp32W-1:0] dw_job_row_data,

    output logic dw_job_busy
);

  logic         item_valid;
  logic         item_ready;
  scn_dw_item_t item;
  logic         head_valid;
  logic         head_pop;
  scn_dw_item_t head;
  logic         mac_busy;

  scn_vec_dwconv_seq u_seq (
      .clk                (clk),
      .rst_n              (rst_n),
      .job_seq_start      (job_dw_start),
      .job_seq_cmd        (job_dw_cmd),
      .seq_read_item_valid(item_valid),
      .read_seq_item_ready(item_ready),
      .seq_read_item      (item)
  );

  scn_vec_dwconv_read #(
      .RD_LANES(RD_LANES)
  ) u_read (
      .clk                (clk),
      .rst_n              (rst_n),
      .job_read_start     (job_dw_start),
      .job_read_in_fmt    (job_dw_cmd.in_fmt),
      .job_read_ctx       (job_dw_cmd.blk.ctx),
      .job_read_high_prio (job_dw_cmd.blk.high_prio),
      .seq_read_item_valid(item_valid),
      .read_seq_item_ready(item_ready),
      .seq_read_item      (item),
      .read_spad_req_valid(dw_spad_req_valid),
      .read_spad_req      (dw_spad_req),
      .spad_read_req_ready(spad_dw_req_ready),
      .spad_read_rdata    (spad_dw_rdata),
      .read_mac_head_valid(head_valid),
      .mac_read_head_pop  (head_pop),
      .read_mac_head      (head),
      .read_mac_pop_words (dw_job_pixel_words),
      .read_mac_pop_scale (dw_job_pixel_scale)
  );

  scn_vec_dwconv_mac #(
      .LANES   (LANES),
      .RD_LANES(RD_LANES)
  ) u_mac (
      .clk                (clk),
      .rst_n              (rst_n),
      .job_mac_start      (job_dw_start),
      .job_mac_m_valid    (job_dw_cmd.blk.m_valid),
      .read_mac_head_valid(head_valid),
      .mac_read_head_pop  (head_pop),
      .read_mac_head      (head),
      .read_mac_pop_words (dw_job_pixel_words),
      .job_mac_pixel      (job_dw_pixel),
      .job_mac_out_row    (job_dw_out_row),
      .mac_job_row_valid  (dw_job_row_valid),
      .job_mac_row_take   (job_dw_row_take),
      .mac_job_row_data   (dw_job_row_data),
      .mac_job_busy       (mac_busy)
  );

  assign dw_job_busy = mac_busy || item_valid || head_valid;

endmodule
