-f rtl/common/common.f
-f rtl/spad/spad.f
-f rtl/common/common_chk.f
-f rtl/spad/spad_chk.f
dv/unit/spad/tb_spad.sv
