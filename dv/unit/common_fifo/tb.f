-f rtl/common/common.f
-f rtl/common/common_chk.f
dv/unit/common_fifo/common_fifo_env.sv
dv/unit/common_fifo/tb_common_fifo.sv
