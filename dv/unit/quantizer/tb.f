-f rtl/common/common.f
-f rtl/common/common_chk.f
rtl/vector/scn_vec_table_pkg.sv
rtl/vector/scn_vec_fmul.sv
-f rtl/quantizer/quantizer.f
-f rtl/quantizer/quantizer_chk.f
dv/unit/quantizer/tb_quantizer.sv
