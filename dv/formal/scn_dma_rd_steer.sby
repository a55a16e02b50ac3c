# ============================================================================
# scn_dma_rd_steer.sby
# DMA read response steering to its own tag and context
# ============================================================================

[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang --top scn_dma_rd_formal_top scn_pkg.sv scn_skid.sv scn_fifo.sv scn_dma_pkg.sv scn_dma_rd_align.sv scn_dma_rd_emit.sv scn_dma_rd.sv scn_dma_rd_formal_top.sv
prep -top scn_dma_rd_formal_top
memory_map
opt -fast

[files]
../../rtl/common/scn_pkg.sv
../../rtl/common/scn_skid.sv
../../rtl/common/scn_fifo.sv
../../rtl/dma/scn_dma_pkg.sv
../../rtl/dma/scn_dma_rd_align.sv
../../rtl/dma/scn_dma_rd_emit.sv
../../rtl/dma/scn_dma_rd.sv
scn_dma_rd_formal_top.sv
