rtl/host_if/scn_host_if_pkg.sv
rtl/host_if/scn_host_if_axi.sv
rtl/host_if/scn_host_if_ctx.sv
rtl/host_if/scn_host_if.sv
