rtl/common/scn_pkg.sv
rtl/common/scn_fifo.sv
rtl/common/scn_skid.sv
rtl/common/scn_rr_arb.sv
rtl/common/scn_prio_rr_arb.sv
rtl/common/scn_sram_sp.sv
rtl/common/scn_rst_sync.sv
