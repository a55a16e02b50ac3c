rtl/vector/scn_vector_chk.sv
