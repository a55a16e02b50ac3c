// ============================================================================
// asap7_seq_cells.v
// Behavioral ASAP7 latches, scan flops and clock gates
// ============================================================================

// These stand in for the sequential cells of the platform's RVT library that
// scripts/gls_netlist.py leaves as instances, in the Verilator build only.
// The platform models reach their UDPs through the delayed nets of
// $setuphold, which a simulator without timing checks must alias. Icarus
// reads the platform models unchanged.

// ----------------------------------------------------------------------------
// Families
// ----------------------------------------------------------------------------
`define SCN_ASAP7_LATCH(name, open_level)    \
  module name (Q, D, CLK);                   \
    output reg Q;                            \
    input D, CLK;                            \
    always @* if (CLK == open_level) Q = D;  \
  endmodule

`define SCN_ASAP7_SCAN(name, edge_kind)      \
  module name (QN, D, SE, SI, CLK);          \
    output reg QN;                           \
    input D, SE, SI, CLK;                    \
    always @(edge_kind CLK) QN <= SE ? ~SI : ~D; \
  endmodule

`define SCN_ASAP7_ICG(name)                  \
  module name (GCLK, ENA, SE, CLK);          \
    output GCLK;                             \
    input ENA, SE, CLK;                      \
    reg enable_latch;                        \
    always @* if (!CLK) enable_latch = ENA | SE; \
    assign GCLK = CLK & enable_latch;        \
  endmodule

// ----------------------------------------------------------------------------
// Cells
// ----------------------------------------------------------------------------
`SCN_ASAP7_LATCH(DHLx1_ASAP7_75t_R, 1'b1)
`SCN_ASAP7_LATCH(DHLx2_ASAP7_75t_R, 1'b1)
`SCN_ASAP7_LATCH(DHLx3_ASAP7_75t_R, 1'b1)
`SCN_ASAP7_LATCH(DLLx1_ASAP7_75t_R, 1'b0)
`SCN_ASAP7_LATCH(DLLx2_ASAP7_75t_R, 1'b0)
`SCN_ASAP7_LATCH(DLLx3_ASAP7_75t_R, 1'b0)
`SCN_ASAP7_SCAN(SDFHx1_ASAP7_75t_R, posedge)
`SCN_ASAP7_SCAN(SDFHx2_ASAP7_75t_R, posedge)
`SCN_ASAP7_SCAN(SDFHx3_ASAP7_75t_R, posedge)
`SCN_ASAP7_SCAN(SDFHx4_ASAP7_75t_R, posedge)
`SCN_ASAP7_SCAN(SDFLx1_ASAP7_75t_R, negedge)
`SCN_ASAP7_SCAN(SDFLx2_ASAP7_75t_R, negedge)
`SCN_ASAP7_SCAN(SDFLx3_ASAP7_75t_R, negedge)
`SCN_ASAP7_SCAN(SDFLx4_ASAP7_75t_R, negedge)
`SCN_ASAP7_ICG(ICGx1_ASAP7_75t_R)
`SCN_ASAP7_ICG(ICGx2_ASAP7_75t_R)
`SCN_ASAP7_ICG(ICGx2p67DC_ASAP7_75t_R)
`SCN_ASAP7_ICG(ICGx3_ASAP7_75t_R)
`SCN_ASAP7_ICG(ICGx4DC_ASAP7_75t_R)
`SCN_ASAP7_ICG(ICGx4_ASAP7_75t_R)
`SCN_ASAP7_ICG(ICGx5_ASAP7_75t_R)
`SCN_ASAP7_ICG(ICGx5p33DC_ASAP7_75t_R)
`SCN_ASAP7_ICG(ICGx6p67DC_ASAP7_75t_R)
`SCN_ASAP7_ICG(ICGx8DC_ASAP7_75t_R)

`undef SCN_ASAP7_LATCH
`undef SCN_ASAP7_SCAN
`undef SCN_ASAP7_ICG

