# ============================================================================
# scn_dma_window.sby
# DMA walker window check and 4 KiB page rule
# ============================================================================

[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang --top scn_dma_walk_formal_top scn_pkg.sv scn_fifo.sv scn_dma_pkg.sv scn_dma_walk.sv scn_dma_walk_formal_top.sv
prep -top scn_dma_walk_formal_top

[files]
../../rtl/common/scn_pkg.sv
../../rtl/common/scn_fifo.sv
../../rtl/dma/scn_dma_pkg.sv
../../rtl/dma/scn_dma_walk.sv
scn_dma_walk_formal_top.sv
