# ============================================================================
# scn_spad_partition.sby
# Scratchpad partition check at two banks of 64 words
# ============================================================================

[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang --top scn_spad -G NUM_BANKS=2 -G BANK_WORDS=64 -G STG_LANES=1 -G WB_LANES=1 -G VEC_LANES=1 -G DMA_RD_LANES=1 -G DMA_WR_LANES=1 -G AGE_LIMIT=4 scn_pkg.sv scn_sram_sp.sv scn_rr_arb.sv scn_spad_arb.sv scn_spad_bank.sv scn_spad_scrub.sv scn_spad_fault.sv scn_spad.sv scn_spad_formal_prop.sv
hierarchy -top scn_spad
cutpoint t:scn_sram_sp*
prep -top scn_spad

[files]
../../rtl/common/scn_pkg.sv
../../rtl/common/scn_sram_sp.sv
../../rtl/common/scn_rr_arb.sv
../../rtl/spad/scn_spad_arb.sv
../../rtl/spad/scn_spad_bank.sv
../../rtl/spad/scn_spad_scrub.sv
../../rtl/spad/scn_spad_fault.sv
../../rtl/spad/scn_spad.sv
scn_spad_formal_prop.sv
