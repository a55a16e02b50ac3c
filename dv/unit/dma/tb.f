-f rtl/common/common.f
-f rtl/common/common_chk.f
-f rtl/dma/dma.f
-f rtl/dma/dma_chk.f
dv/formal/scn_dma_formal_chk.sv
dv/formal/scn_dma_wr_formal_chk.sv
dv/unit/dma/tb_dma.sv
