rtl/host_if/scn_host_if_chk.sv
