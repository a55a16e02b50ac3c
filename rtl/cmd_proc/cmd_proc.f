rtl/cmd_proc/scn_cmd_pkg.sv
rtl/cmd_proc/scn_cmd_fetch.sv
rtl/cmd_proc/scn_cmd_check.sv
rtl/cmd_proc/scn_cmd_ranges.sv
rtl/cmd_proc/scn_cmd_decode.sv
rtl/cmd_proc/scn_cmd_ctx.sv
rtl/cmd_proc/scn_cmd_dma_issue.sv
rtl/cmd_proc/scn_cmd_tile_gen.sv
rtl/cmd_proc/scn_cmd_proc.sv
