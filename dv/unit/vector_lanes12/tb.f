-f dv/unit/vector/tb.f
dv/unit/vector_lanes12/tb_vector_lanes12.sv
