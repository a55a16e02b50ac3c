-f dv/unit/vector/tb.f
dv/unit/vector/tb_vector_sized.sv
dv/unit/vector_lanes24/tb_vector_lanes24.sv
