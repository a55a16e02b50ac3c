dv/formal/scn_spad_formal_chk.sv
dv/formal/scn_dma_formal_chk.sv
dv/formal/scn_dma_wr_formal_chk.sv
dv/formal/scn_ctx_sched_formal_chk.sv
