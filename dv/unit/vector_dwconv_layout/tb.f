-f dv/unit/vector_dwconv/tb.f
dv/unit/vector_dwconv_layout/tb_vector_dwconv_layout.sv
