rtl/host_if/scn_host_if_axi.sv
rtl/host_if/scn_host_if.sv
