rtl/vector/scn_vec_func_pkg.sv
rtl/vector/scn_vec_table_pkg.sv
rtl/vector/scn_vec_normalize.sv
rtl/vector/scn_vec_exp.sv
rtl/vector/scn_vec_recip.sv
rtl/vector/scn_vec_rsqrt.sv
dv/unit/vec_func/tb_vec_func.sv
