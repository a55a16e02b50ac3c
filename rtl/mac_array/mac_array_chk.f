rtl/mac_array/scn_mac_drain_chk.sv
