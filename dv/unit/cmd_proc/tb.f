-f rtl/common/common.f
-f rtl/common/common_chk.f
-f rtl/cmd_proc/cmd_proc.f
-f rtl/cmd_proc/cmd_proc_chk.f
dv/unit/cmd_proc/tb_cmd_proc.sv
