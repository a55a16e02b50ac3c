rtl/cmd_proc/scn_cmd_proc_chk.sv
