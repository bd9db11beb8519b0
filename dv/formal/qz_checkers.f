dv/formal/qz_adr_check.sv
dv/formal/qz_sched_check.sv
dv/formal/qz_refresh_check.sv
dv/formal/qz_recovery_check.sv
dv/formal/qz_wq_check.sv
dv/formal/qz_rob_check.sv
dv/formal/qz_rob_ids_check.sv
dv/formal/qz_axi_wr_check.sv
dv/formal/qz_adr_bind.sv
dv/formal/qz_sched_bind.sv
dv/formal/qz_recovery_bind.sv
dv/formal/qz_wq_bind.sv
dv/formal/qz_rob_bind.sv
dv/formal/qz_axi_wr_bind.sv
