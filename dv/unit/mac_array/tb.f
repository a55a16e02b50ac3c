-f rtl/common/common.f
-f rtl/common/common_chk.f
-f rtl/mac_array/mac_array.f
-f rtl/mac_array/mac_array_chk.f
-f rtl/mac_array/pe_chk.f
dv/unit/mac_array/tb_mac_array.sv
