-f rtl/common/common.f
-f rtl/ctx_sched/ctx_sched.f
-f rtl/common/common_chk.f
-f rtl/ctx_sched/ctx_sched_chk.f
dv/formal/scn_ctx_sched_formal_chk.sv
dv/unit/ctx_sched/tb_ctx_sched.sv
dv/unit/ctx_sched_short/tb_ctx_sched_short.sv
