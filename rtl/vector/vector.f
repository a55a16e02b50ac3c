rtl/vector/scn_vec_table_pkg.sv
rtl/vector/scn_vec_func_pkg.sv
rtl/vector/scn_vec_stage_pkg.sv
rtl/vector/scn_vec_attn_pkg.sv
rtl/vector/scn_vec_advance.sv
rtl/vector/scn_vec_out_buffer.sv
rtl/vector/scn_vec_delay.sv
rtl/vector/scn_vec_delay_ram.sv
rtl/vector/scn_vec_fmul.sv
rtl/vector/scn_vec_fadd.sv
rtl/vector/scn_vec_normalize.sv
rtl/vector/scn_vec_exp.sv
rtl/vector/scn_vec_recip.sv
rtl/vector/scn_vec_rsqrt.sv
rtl/vector/scn_vec_gelu.sv
rtl/vector/scn_vec_fmax.sv
rtl/vector/scn_vec_reduce.sv
rtl/vector/scn_vec_desc_table.sv
rtl/vector/scn_vec_softmax.sv
rtl/vector/scn_vec_layernorm.sv
rtl/vector/scn_vec_norm.sv
rtl/vector/scn_vec_attn_load.sv
rtl/vector/scn_vec_attn_lane.sv
rtl/vector/scn_vec_attn_row.sv
rtl/vector/scn_vec_attn.sv
rtl/vector/scn_vec_convert.sv
rtl/vector/scn_vec_add.sv
rtl/vector/scn_vec_fetch.sv
rtl/vector/scn_vec_func.sv
rtl/vector/scn_vec_dwconv_pkg.sv
rtl/vector/scn_vec_dwconv_seq.sv
rtl/vector/scn_vec_dwconv_read.sv
rtl/vector/scn_vec_dwconv_mac.sv
rtl/vector/scn_vec_dwconv.sv
rtl/vector/scn_vec_mx_convert.sv
rtl/vector/scn_vec_job.sv
rtl/vector/scn_vector.sv
