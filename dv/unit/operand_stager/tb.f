-f rtl/common/common.f
-f rtl/operand_stager/operand_stager.f
-f rtl/common/common_chk.f
-f rtl/operand_stager/operand_stager_chk.f
dv/unit/operand_stager/tb_operand_stager.sv
