[tasks]
cover
bmc
long
# Progress of the livelock fix: a watched request of the read queue
# (progress) or the write queue (progress_wq) gets its column command within
# (AHEAD + 1) * (6 * T_MAX + 16) + CAP counted cycles of its arrival, 48 at
# the harness timing set (T_RCD 5, T_RAS 2, T_MAX 5, T_REFI 1000, CAP 2,
# AHEAD 0). Depth 56 covers the bound for a request that arrives in the first
# two running cycles. One rank, banks 0 and 4 with two rows, no ADR, no
# refresh, power-down, tracker, recovery or scrub, and no other request served
# while it waits; those cases are left to simulation (a_bank_progress).
progress watch
progress_wq watch
progress_cover watch

[options]
~cover: mode bmc
cover: mode cover
progress_cover: mode cover
bmc: depth 12
cover: depth 12
long: depth 20
progress: depth 56
progress_wq: depth 56
progress_cover: depth 56

[engines]
smtbmc yices

[script]
~watch: read_slang -D SYNTHESIS -D FORMAL --unroll-limit=100000 qz_pkg.sv qz_rank_timing.sv qz_bank_timing.sv qz_refresh.sv qz_power.sv qz_sched_arb.sv qz_sched.sv qz_sched_check.sv fv_qz_sched.sv --top fv_qz_sched
progress: read_slang -D FORMAL -D PROGRESS --unroll-limit=100000 qz_pkg.sv qz_rank_timing.sv qz_bank_timing.sv qz_refresh.sv qz_power.sv qz_sched_arb.sv qz_sched.sv qz_sched_check.sv fv_qz_sched.sv --top fv_qz_sched
progress_wq: read_slang -D FORMAL -D PROGRESS -D PROGRESS_WQ --unroll-limit=100000 qz_pkg.sv qz_rank_timing.sv qz_bank_timing.sv qz_refresh.sv qz_power.sv qz_sched_arb.sv qz_sched.sv qz_sched_check.sv fv_qz_sched.sv --top fv_qz_sched
progress_cover: read_slang -D FORMAL -D PROGRESS --unroll-limit=100000 qz_pkg.sv qz_rank_timing.sv qz_bank_timing.sv qz_refresh.sv qz_power.sv qz_sched_arb.sv qz_sched.sv qz_sched_check.sv fv_qz_sched.sv --top fv_qz_sched
prep -top fv_qz_sched

[files]
../../rtl/qz_pkg.sv
../../rtl/qz_rank_timing.sv
../../rtl/qz_bank_timing.sv
../../rtl/qz_refresh.sv
../../rtl/qz_power.sv
../../rtl/qz_sched_arb.sv
../../rtl/qz_sched.sv
qz_sched_check.sv
fv_qz_sched.sv
