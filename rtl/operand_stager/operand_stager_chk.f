rtl/operand_stager/scn_operand_stager_chk.sv
