rtl/ctx_sched/scn_ctx_sched_chk.sv
