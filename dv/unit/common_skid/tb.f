-f rtl/common/common.f
-f rtl/common/common_chk.f
dv/unit/common_skid/tb_common_skid.sv
