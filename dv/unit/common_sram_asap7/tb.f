+define+SCN_ASAP7
-f rtl/common/common.f
-f rtl/common/common_chk.f
dv/models/fakeram7_2048x39.v
dv/models/fakeram7_64x256.v
dv/models/fakeram7_256x256.v
dv/unit/common_sram/common_sram_env.sv
dv/unit/common_sram/tb_common_sram.sv
dv/unit/common_sram_asap7/tb_common_sram_asap7.sv
