// ============================================================================
// scn_stg_return.sv
// Stager read return routing to the word buffers
// ============================================================================

module scn_stg_return
  import scn_pkg::*;
  import scn_stg_pkg::*;
#(
    parameter  int unsigned Rows  = ArrayRows,
    parameter  int unsigned Cols  = ArrayCols,
    localparam int unsigned Lanes = StgRdLanes - 2
) (
    input logic clk,
    input logic rst_n,

    // Requests and read data
    input  logic          [   Lanes-1:0]                   req_valid,
    input  logic          [   Lanes-1:0]                   req_pad,
    input  logic          [   Lanes-1:0]                   req_tag,
    // Only the low bits name the destination buffer
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic          [   Lanes-1:0][   StgCountW-1:0] req_inner,
    input  scn_tile_cmd_t [StgSlots-1:0]                   slot_cmd_q,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          [   Lanes-1:0]                   spad_stg_req_ready,
    input  logic          [   Lanes-1:0]                   spad_stg_rdata_valid,
    input  logic          [   Lanes-1:0][SpadWordBits-1:0] spad_stg_rdata,
    input  logic                                           gather_return_read,
    input  logic                                           gather_write,
    input  logic                                           gather_write_tag,
    input  logic          [         1:0][SpadWordBits-1:0] gather_write_word,
    output logic          [   Lanes-1:0]                   meta_out_valid,

    // Word buffer writes
    output logic [Rows-1:0]                   a_write,
    output logic [Rows-1:0]                   a_write_tag,
    output logic [Rows-1:0][SpadWordBits-1:0] a_write_word,
    output logic [Cols-1:0]                   b_write,
    output logic [Cols-1:0]                   b_write_tag,
    output logic [Cols-1:0][SpadWordBits-1:0] b_write_word,
    output logic [     3:0]                   kn_write,
    output logic [     3:0]                   kn_write_tag,
    output logic [     3:0][SpadWordBits-1:0] kn_write_word,
    output logic [     1:0]                   sa_write,
    output logic [     1:0]                   sa_write_tag,
    output logic [     1:0][SpadWordBits-1:0] sa_write_word,
    output logic [     1:0]                   sb_write,
    output logic [     1:0]                   sb_write_tag,
    output logic [     1:0][SpadWordBits-1:0] sb_write_word
);

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------

  localparam int unsigned OperandLanes = Lanes;
  localparam int unsigned ALanes = 4;
  localparam int unsigned BLanes = 4;
  localparam int unsigned ScaleALane = ALanes + BLanes;
  localparam int unsigned ScaleBLane = ScaleALane + 1;
  localparam int unsigned MetaDepth = 8;

  typedef struct packed {
    logic       kn;
    logic       tag;
    logic [4:0] dest;
  } lane_meta_t;

  // --------------------------------------------------------------------------
  // Read return routing
  // --------------------------------------------------------------------------

  logic       [OperandLanes-1:0]                          meta_push;
  // At most SpadRdLatency reads are in flight per lane, so the metadata FIFO
  // never fills. The checker asserts it.
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [OperandLanes-1:0]                          meta_in_ready;
  lane_meta_t [OperandLanes-1:0]                          meta_in;
  lane_meta_t [OperandLanes-1:0]                          meta_out;
  logic       [OperandLanes-1:0][$clog2(MetaDepth+1)-1:0] meta_count;
  logic       [OperandLanes-1:0]                          meta_almost_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [OperandLanes-1:0]                          lane_return;

  // Padded A words return through a delay line of the read latency
  logic       [OperandLanes-1:0][      SpadRdLatency-1:0] pad_pipe_q;
  // Only the A lanes pad, but every lane carries the pipe to keep one shape
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [OperandLanes-1:0]                          pad_return;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [OperandLanes-1:0]                          lane_data_valid;

  for (genvar l = 0; l < OperandLanes; l++) begin : g_pad_pipe
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pad_pipe_q[l] <= '0;
      end else begin
        pad_pipe_q[l] <= {pad_pipe_q[l][SpadRdLatency-2:0], req_pad[l]};
      end
    end

    assign pad_return[l] = pad_pipe_q[l][SpadRdLatency-1];
  end

  for (genvar l = 0; l < OperandLanes; l++) begin : g_meta
    if (l == ScaleALane) begin : g_gather_lane
      assign lane_data_valid[l] = spad_stg_rdata_valid[l] && !gather_return_read;
    end else begin : g_plain_lane
      assign lane_data_valid[l] = spad_stg_rdata_valid[l] || pad_return[l];
    end
    assign meta_push[l] = (req_valid[l] && spad_stg_req_ready[l]) || req_pad[l];
    assign meta_in[l].kn = (l >= ALanes) && (l < ALanes + BLanes) && slot_cmd_q[req_tag[l]].b_kn;
    assign meta_in[l].tag = req_tag[l];
    assign meta_in[l].dest = (l < ALanes + BLanes) ? 5'((l % 4) + 4 * req_inner[l][2:0])
                                                   : 5'(req_inner[l][0]);
    assign lane_return[l] = lane_data_valid[l] && meta_out_valid[l];

    scn_fifo #(
        .WIDTH($bits(lane_meta_t)),
        .DEPTH(MetaDepth)
    ) u_meta (
        .clk        (clk),
        .rst_n      (rst_n),
        .in_valid   (meta_push[l]),
        .in_ready   (meta_in_ready[l]),
        .in_data    (meta_in[l]),
        .out_valid  (meta_out_valid[l]),
        .out_ready  (lane_data_valid[l]),
        .out_data   (meta_out[l]),
        .count      (meta_count[l]),
        .almost_full(meta_almost_full[l])
    );
  end

  logic [1:0] sa_route_write;

  for (genvar r = 0; r < Rows; r++) begin : g_a_write
    assign a_write[r]      = lane_return[r%4] && (meta_out[r%4].dest == 5'(r));
    assign a_write_tag[r]  = meta_out[r%4].tag;
    assign a_write_word[r] = pad_return[r%4] ? '0 : spad_stg_rdata[r%4];
  end

  for (genvar n = 0; n < Cols; n++) begin : g_b_write
    assign b_write[n] = lane_return[ALanes+n%4] && !meta_out[ALanes+n%4].kn
                        && (meta_out[ALanes+n%4].dest == 5'(n));
    assign b_write_tag[n] = meta_out[ALanes+n%4].tag;
    assign b_write_word[n] = spad_stg_rdata[ALanes+n%4];
  end

  for (genvar q = 0; q < BLanes; q++) begin : g_kn_write
    assign kn_write[q]      = lane_return[ALanes+q] && meta_out[ALanes+q].kn;
    assign kn_write_tag[q]  = meta_out[ALanes+q].tag;
    assign kn_write_word[q] = spad_stg_rdata[ALanes+q];
  end

  for (genvar h = 0; h < 2; h++) begin : g_scale_write
    assign sa_route_write[h] = lane_return[ScaleALane] && (meta_out[ScaleALane].dest == 5'(h));
    assign sa_write[h]       = sa_route_write[h] || gather_write;
    assign sa_write_tag[h]   = gather_write ? gather_write_tag : meta_out[ScaleALane].tag;
    assign sa_write_word[h]  = gather_write ? gather_write_word[h] : spad_stg_rdata[ScaleALane];
    assign sb_write[h]       = lane_return[ScaleBLane] && (meta_out[ScaleBLane].dest == 5'(h));
    assign sb_write_tag[h]   = meta_out[ScaleBLane].tag;
    assign sb_write_word[h]  = spad_stg_rdata[ScaleBLane];
  end


endmodule
