-f rtl/common/common.f
-f rtl/common/common_chk.f
-f rtl/quantizer/quantizer.f
-f rtl/quantizer/quantizer_chk.f
dv/unit/quantizer/tb_quantizer.sv
