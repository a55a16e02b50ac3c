-f rtl/common/common.f
-f rtl/common/common_chk.f
dv/unit/common_sram/common_sram_env.sv
dv/unit/common_sram/tb_common_sram.sv
