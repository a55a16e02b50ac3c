# ============================================================================
# scn_ctx_sched_inv.sby
# Scheduler state invariants behind the grant bound, by induction
# ============================================================================

[options]
mode prove
depth 10

[engines]
smtbmc yices

[script]
read_slang --top scn_ctx_sched_formal_top scn_pkg.sv scn_rr_arb.sv scn_ctx_sched_level.sv scn_ctx_sched_budget.sv scn_ctx_sched_wdog.sv scn_ctx_sched.sv scn_ctx_sched_formal_top.sv
prep -top scn_ctx_sched_formal_top
select -assert-count 1 t:$check n:a_grant_bound %i
chformal -assert -remove n:a_grant_bound

[files]
../../rtl/common/scn_pkg.sv
../../rtl/common/scn_rr_arb.sv
../../rtl/ctx_sched/scn_ctx_sched_level.sv
../../rtl/ctx_sched/scn_ctx_sched_budget.sv
../../rtl/ctx_sched/scn_ctx_sched_wdog.sv
../../rtl/ctx_sched/scn_ctx_sched.sv
scn_ctx_sched_formal_top.sv
