# ============================================================================
# scn_dma_wr_bresp.sby
# DMA write responses, and the order of store addresses and data
# ============================================================================

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang --top scn_dma_wr_formal_top scn_pkg.sv scn_sram_sp.sv scn_skid.sv scn_fifo.sv scn_dma_pkg.sv scn_dma_wr_resp.sv scn_dma_wr.sv scn_dma_wr_formal_top.sv
prep -top scn_dma_wr_formal_top
select -assert-min 9 t:$mem_v2 n:*storage_q* %i
cutpoint t:$mem_v2 n:*storage_q* %i
memory_map
opt -fast

[files]
../../rtl/common/scn_pkg.sv
../../rtl/common/scn_sram_sp.sv
../../rtl/common/scn_skid.sv
../../rtl/common/scn_fifo.sv
../../rtl/dma/scn_dma_pkg.sv
../../rtl/dma/scn_dma_wr_resp.sv
../../rtl/dma/scn_dma_wr.sv
scn_dma_wr_formal_top.sv
