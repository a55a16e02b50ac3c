rtl/mac_array/scn_block_acc_chk.sv
rtl/mac_array/scn_block_acc_path_chk.sv
rtl/mac_array/scn_pe_chk.sv
