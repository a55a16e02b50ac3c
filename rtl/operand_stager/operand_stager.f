rtl/operand_stager/scn_stg_pkg.sv
rtl/operand_stager/scn_stg_walker.sv
rtl/operand_stager/scn_stg_wordbuf.sv
rtl/operand_stager/scn_stg_skew.sv
rtl/operand_stager/scn_stg_scale_table.sv
rtl/operand_stager/scn_stg_conv_rows.sv
rtl/operand_stager/scn_stg_scale_gather.sv
rtl/operand_stager/scn_stg_wave_need.sv
rtl/operand_stager/scn_stg_wave.sv
rtl/operand_stager/scn_stg_restore.sv
rtl/operand_stager/scn_stg_slots.sv
rtl/operand_stager/scn_stg_walkers.sv
rtl/operand_stager/scn_stg_return.sv
rtl/operand_stager/scn_operand_stager.sv
