dv/formal/qz_wq_check.sv
dv/formal/qz_wq_bind.sv
