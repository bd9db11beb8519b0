+incdir+dv/unit/ecc
rtl/qz_pkg.sv
rtl/qz_ecc_pkg.sv
rtl/qz_recovery_data.sv
rtl/qz_recovery.sv
dv/unit/recovery/tb_qz_recovery.sv
dv/unit/ecc/qz_ecc_model.c
-f dv/formal/qz_checkers_recovery.f
