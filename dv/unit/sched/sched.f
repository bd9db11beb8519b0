rtl/qz_pkg.sv
rtl/qz_rank_timing.sv
rtl/qz_bank_timing.sv
rtl/qz_refresh.sv
rtl/qz_power.sv
rtl/qz_sched_arb.sv
rtl/qz_sched.sv
dv/unit/sched/tb_sched.sv
dv/formal/qz_sched_check.sv
dv/formal/qz_refresh_check.sv
dv/formal/qz_sched_bind.sv
