-f rtl/common/common.f
-f rtl/host_if/host_if.f
-f rtl/cmd_proc/cmd_proc.f
-f rtl/ctx_sched/ctx_sched.f
-f rtl/dma/dma.f
-f rtl/spad/spad.f
-f rtl/operand_stager/operand_stager.f
-f rtl/mac_array/mac_array.f
-f rtl/vector/vector.f
-f rtl/quantizer/quantizer.f
-f rtl/fault_ctr/fault_ctr.f
rtl/scn_npu_top.sv
