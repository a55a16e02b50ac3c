rtl/ctx_sched/scn_ctx_sched_level.sv
rtl/ctx_sched/scn_ctx_sched_budget.sv
rtl/ctx_sched/scn_ctx_sched_wdog.sv
rtl/ctx_sched/scn_ctx_sched.sv
