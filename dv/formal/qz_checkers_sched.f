dv/formal/qz_sched_check.sv
dv/formal/qz_refresh_check.sv
dv/formal/qz_sched_bind.sv
