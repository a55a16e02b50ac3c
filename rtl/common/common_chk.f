rtl/common/scn_hs_chk.sv
rtl/common/scn_fifo_chk.sv
rtl/common/scn_skid_chk.sv
rtl/common/scn_rr_arb_chk.sv
rtl/common/scn_prio_rr_arb_chk.sv
rtl/common/scn_sram_sp_chk.sv
rtl/common/scn_rst_sync_chk.sv
rtl/common/scn_common_binds.sv
