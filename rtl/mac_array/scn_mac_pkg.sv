// ============================================================================
// scn_mac_pkg.sv
// Array widths and span path types
// ============================================================================

package scn_mac_pkg;

  // PEs of an array row that share one span path
  localparam int unsigned PeGroup = 8;

  // Exact span sum, kept as chunks with the carries between them pending
  localparam int unsigned SpanSumW = 100;
  localparam int unsigned SpanChunks = 4;
  localparam int unsigned SpanChunkW = SpanSumW / SpanChunks;
  localparam int unsigned SpanExpW = 12;

  typedef struct packed {
    logic [SpanChunks-1:0][SpanChunkW-1:0] chunk;
    logic [SpanChunks-2:0]                 carry;
    logic signed [SpanExpW-1:0]            lsb_exp;
    logic                                  nan;
    logic                                  pos_inf;
    logic                                  neg_inf;
  } scn_span_t;

endpackage
