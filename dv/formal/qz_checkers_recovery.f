dv/formal/qz_recovery_check.sv
dv/formal/qz_recovery_bind.sv
