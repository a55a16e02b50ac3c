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
public -module "scn_pe" -var "pe_path_span_valid"
public -module "scn_pe" -var "pe_path_span"
public -module "scn_pe" -var "pe_path_tag_valid"
public -module "scn_pe" -var "pe_path_acc"
public -module "scn_pe" -var "path_pe_acc_valid"
public -module "scn_pe" -var "path_pe_acc"
public -module "scn_pe" -var "path_pe_exchange"

// The same for the 128 span paths of the PE groups
public -module "scn_block_acc_path" -var "bacc_path_span_valid"
public -module "scn_block_acc_path" -var "bacc_path_span"
public -module "scn_block_acc_path" -var "bacc_path_tag_valid"
public -module "scn_block_acc_path" -var "pe_path_acc"
public -module "scn_block_acc_path" -var "path_bacc_acc_valid"
public -module "scn_block_acc_path" -var "path_bacc_acc"
public -module "scn_block_acc_path" -var "path_bacc_exchange"
