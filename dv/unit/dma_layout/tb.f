-f dv/unit/dma/tb.f
dv/unit/dma_layout/tb_dma_layout.sv
