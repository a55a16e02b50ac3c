// ============================================================================
// tb_top.vlt
// Settings of the top-level testbench build
// ============================================================================

`verilator_config

// Kept ports make the code of every scn_pe instance the same, so the
// linker can fold the 1,024 copies into one
public -module "scn_pe" -var "west_pe_a"
public -module "scn_pe" -var "north_pe_b"
public -module "scn_pe" -var "pe_east_a"
public -module "scn_pe" -var "pe_south_b"
public -module "scn_pe" -var "arr_pe_shift"
public -module "scn_pe" -var "north_pe_shadow"
public -module "scn_pe" -var "pe_south_shadow"
