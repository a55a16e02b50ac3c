dv/tb/tb_top.vlt
-f rtl/scn_npu.f
-f rtl/common/common_chk.f
-f rtl/host_if/host_if_chk.f
-f rtl/cmd_proc/cmd_proc_chk.f
-f rtl/ctx_sched/ctx_sched_chk.f
-f rtl/dma/dma_chk.f
-f rtl/spad/spad_chk.f
-f rtl/operand_stager/operand_stager_chk.f
-f rtl/mac_array/mac_array_chk.f
// The PE checkers of rtl/mac_array/pe_chk.f run in the PE and array unit
// tests only. Their messages name each instance, which would keep the code of
// the 1,024 PEs apart.
-f rtl/fault_ctr/fault_ctr_chk.f
-f rtl/vector/vector_chk.f
-f rtl/quantizer/quantizer_chk.f
dv/tb/tb_top_pkg.sv
dv/tb/tb_tile_pkg.sv
dv/tb/tb_epi_pkg.sv
dv/tb/tb_probes.sv
dv/tb/tb_epi_probe.sv
dv/tb/tb_host.sv
dv/tb/tb_mem.sv
dv/tb/tb_axi_chk.sv
dv/tb/tb_axil_chk.sv
dv/tb/tb_axi_stream_mon.sv
dv/tb/tb_irq_mon.sv
dv/tb/tb_watchdog.sv
dv/tb/tb_cover.sv
dv/tb/tb_top.sv
