rtl/spad/scn_spad_arb_chk.sv
rtl/spad/scn_spad_bank_chk.sv
rtl/spad/scn_spad_chk.sv
