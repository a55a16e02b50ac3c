rtl/dma/scn_dma_pkg.sv
rtl/dma/scn_dma_tbkt.sv
rtl/dma/scn_dma_walk.sv
rtl/dma/scn_dma_rd_align.sv
rtl/dma/scn_dma_rd_emit.sv
rtl/dma/scn_dma_rd.sv
rtl/dma/scn_dma_wr_resp.sv
rtl/dma/scn_dma_wr.sv
rtl/dma/scn_dma_fetch.sv
rtl/dma/scn_dma_done.sv
rtl/dma/scn_dma_wfault.sv
rtl/dma/scn_dma_issue.sv
rtl/dma/scn_dma.sv
