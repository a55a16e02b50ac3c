// ============================================================================
// scn_vec_advance.sv
// Stage enable of one group of a stalling pipeline
// ============================================================================

// Each group of stages takes its enable from an instance of its own, so no
// single net carries the enable across the kept module boundaries of the
// whole pipeline
module scn_vec_advance (
    input  logic advance_out_valid,
    input  logic advance_out_ready,
    input  logic advance_hold,
    output logic advance_enable
);

  assign advance_enable = (!advance_out_valid || advance_out_ready) && !advance_hold;

endmodule
