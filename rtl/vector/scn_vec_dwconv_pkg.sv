// ============================================================================
// scn_vec_dwconv_pkg.sv
// Depthwise convolution item and group types
// ============================================================================

package scn_vec_dwconv_pkg;
  import scn_pkg::*;

  // A group of rows shares every kernel position before the next group starts
  localparam int unsigned DwGroupRows = 8;
  localparam int unsigned DwGroupRowW = 3;
  localparam int unsigned DwGroupW = 2;
  localparam int unsigned DwBanks = 2;
  localparam int unsigned DwCoordW = 20;

  // One scratchpad read of a kernel position's weights or of one input pixel
  typedef struct packed {
    logic                     weight;
    logic                     padded;
    logic                     first_tap;
    logic                     last_tap;
    logic                     bank;
    logic [DwGroupRowW-1:0]   row;
    logic [SpadWordAddrW-1:0] word_addr;
    logic [SpadAddrW-1:0]     scale_addr;
  } scn_dw_item_t;

endpackage
