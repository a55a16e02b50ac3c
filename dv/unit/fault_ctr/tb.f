-f rtl/common/common.f
-f rtl/common/common_chk.f
rtl/host_if/scn_host_if_pkg.sv
-f rtl/fault_ctr/fault_ctr.f
-f rtl/fault_ctr/fault_ctr_chk.f
dv/unit/fault_ctr/tb_fault_ctr.sv
