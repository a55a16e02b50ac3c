rtl/cmd_proc/scn_cmd_proc_chk.sv
rtl/cmd_proc/scn_cmd_ctx_chk.sv
rtl/cmd_proc/scn_cmd_tile_gen_chk.sv
rtl/cmd_proc/scn_cmd_decode_chk.sv
