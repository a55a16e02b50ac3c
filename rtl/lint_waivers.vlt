// ============================================================================
// lint_waivers.vlt
// Lint waivers for the shipped builds
// ============================================================================

`verilator_config

// The package holds the constants of every unit, and a build of one unit
// uses only some of them
lint_off -rule UNUSEDPARAM -file "*rtl/common/scn_pkg.sv"

// The generated table package serves the vector unit and the quantizer,
// and each uses only some of its constants
lint_off -rule UNUSEDPARAM -file "*rtl/vector/scn_vec_table_pkg.sv"

// The scratchpad address helpers take a whole word address and slice out
// the field they return
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/scn_pkg.sv" -match "*function variable*'word_addr'*"

// The synchronized reset is also read synchronously by scn_sram_sp, which
// blocks RAM accesses while the logic in front of it is in reset
lint_off -rule SYNCASYNCNET -file "*rtl/common/scn_rst_sync.sv"
