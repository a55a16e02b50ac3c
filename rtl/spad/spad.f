rtl/spad/scn_spad_arb.sv
rtl/spad/scn_spad_bank.sv
rtl/spad/scn_spad_scrub.sv
rtl/spad/scn_spad_fault.sv
rtl/spad/scn_spad.sv
