-f rtl/common/common.f
-f rtl/common/common_chk.f
-f rtl/vector/vector.f
-f rtl/vector/vector_chk.f
dv/unit/vector_dwconv/tb_vector_dwconv.sv
