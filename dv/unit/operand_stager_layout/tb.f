-f dv/unit/operand_stager/tb.f
dv/unit/operand_stager_layout/tb_operand_stager_layout.sv
