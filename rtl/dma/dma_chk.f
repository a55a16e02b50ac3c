rtl/dma/scn_dma_chk.sv
rtl/dma/scn_dma_done_chk.sv
rtl/dma/scn_dma_rd_chk.sv
rtl/dma/scn_dma_wr_chk.sv
