-f rtl/common/common.f
-f rtl/common/common_chk.f
dv/unit/common_arb/common_arb_env.sv
dv/unit/common_arb/tb_common_arb.sv
