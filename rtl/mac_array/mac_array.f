rtl/mac_array/scn_mac_pkg.sv
rtl/mac_array/scn_block_acc_sum.sv
rtl/mac_array/scn_block_acc_add.sv
rtl/mac_array/scn_block_acc_norm.sv
rtl/mac_array/scn_block_acc_path.sv
rtl/mac_array/scn_block_acc.sv
rtl/mac_array/scn_pe.sv
rtl/mac_array/scn_pe_group.sv
rtl/mac_array/scn_mac_drain.sv
rtl/mac_array/scn_mac_array.sv
