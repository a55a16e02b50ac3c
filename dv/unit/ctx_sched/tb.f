-f rtl/common/common.f
-f rtl/ctx_sched/ctx_sched.f
-f rtl/common/common_chk.f
-f rtl/ctx_sched/ctx_sched_chk.f
dv/unit/ctx_sched/tb_ctx_sched.sv
