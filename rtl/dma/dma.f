rtl/dma/scn_dma_pkg.sv
rtl/dma/scn_dma_tbkt.sv
rtl/dma/scn_dma_walk.sv
rtl/dma/scn_dma_rd.sv
rtl/dma/scn_dma_wr.sv
rtl/dma/scn_dma.sv
