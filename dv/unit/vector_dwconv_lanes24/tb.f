-f dv/unit/vector_dwconv/tb.f
dv/unit/vector_dwconv/tb_vec_dwconv_params.sv
dv/unit/vector_dwconv/tb_vector_dwconv_sized.sv
dv/unit/vector_dwconv_lanes24/tb_vector_dwconv_lanes24.sv
