-f rtl/common/common.f
-f rtl/common/common_chk.f
-f rtl/host_if/host_if.f
-f rtl/host_if/host_if_chk.f
dv/unit/host_if/tb_host_if.sv
