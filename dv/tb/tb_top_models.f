dv/tb/tb_top_pkg.sv
dv/tb/tb_host.sv
dv/tb/tb_mem.sv
dv/tb/tb_axi_chk.sv
dv/tb/tb_axil_chk.sv
dv/tb/tb_reg_responder.sv
dv/tb/tb_axi_driver.sv
dv/tb/tb_top_models.sv
