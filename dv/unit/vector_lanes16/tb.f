-f dv/unit/vector/tb.f
dv/unit/vector_lanes16/tb_vector_lanes16.sv
