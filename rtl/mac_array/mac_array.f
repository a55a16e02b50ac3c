rtl/mac_array/scn_block_acc_add.sv
rtl/mac_array/scn_block_acc_norm.sv
rtl/mac_array/scn_block_acc.sv
rtl/mac_array/scn_pe.sv
rtl/mac_array/scn_mac_drain.sv
rtl/mac_array/scn_mac_array.sv
