-f dv/tb/tb_top.f
-f rtl/mac_array/pe_chk.f
