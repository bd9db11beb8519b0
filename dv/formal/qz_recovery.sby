[tasks]
cover
bmc
drain
long

[options]
~cover: mode bmc
cover: mode cover
bmc: depth 10
cover: depth 10
drain: depth 10
long: depth 24

[engines]
smtbmc bitwuzla

[script]
~drain: read_slang -D SYNTHESIS -D FORMAL qz_pkg.sv qz_ecc_pkg.sv qz_recovery_data.sv qz_recovery.sv qz_recovery_check.sv fv_qz_recovery.sv --top fv_qz_recovery
drain: read_slang -D SYNTHESIS -D FORMAL -D FV_DRAIN qz_pkg.sv qz_ecc_pkg.sv qz_recovery_data.sv qz_recovery.sv qz_recovery_check.sv fv_qz_recovery.sv --top fv_qz_recovery
prep -top fv_qz_recovery

[files]
../../rtl/qz_pkg.sv
../../rtl/qz_ecc_pkg.sv
../../rtl/qz_recovery_data.sv
../../rtl/qz_recovery.sv
qz_recovery_check.sv
fv_qz_recovery.sv
