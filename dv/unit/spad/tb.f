-f rtl/common/common.f
-f rtl/spad/spad.f
-f rtl/common/common_chk.f
-f rtl/spad/spad_chk.f
dv/formal/scn_spad_formal_chk.sv
dv/unit/spad/tb_spad.sv
