-f dv/unit/vector/tb.f
dv/unit/vector/tb_vector_sized.sv
dv/unit/vector_layout/tb_vector_layout.sv
