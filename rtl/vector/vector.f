rtl/vector/scn_vec_table_pkg.sv
rtl/vector/scn_vec_fmul.sv
rtl/vector/scn_vec_convert.sv
rtl/vector/scn_vec_add.sv
rtl/vector/scn_vec_fetch.sv
rtl/vector/scn_vector.sv
