-f dv/unit/vector/tb.f
dv/unit/vector_layout/tb_vector_layout.sv
