-f rtl/common/common.f
-f rtl/common/common_chk.f
dv/unit/common_rst_sync/tb_common_rst_sync.sv
