-f dv/unit/vector/tb.f
dv/unit/vector/tb_vector_sized.sv
dv/unit/vector_lanes12/tb_vector_lanes12.sv
