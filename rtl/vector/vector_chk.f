rtl/vector/scn_vector_chk.sv
rtl/vector/scn_vec_job_chk.sv
rtl/vector/scn_vec_desc_table_chk.sv
rtl/vector/scn_vec_norm_chk.sv
rtl/vector/scn_vec_dwconv_chk.sv
rtl/vector/scn_vec_attn_chk.sv
rtl/vector/scn_vec_out_buffer_chk.sv
