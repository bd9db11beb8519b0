[tasks]
cover
bmc
long

[options]
~cover: mode bmc
cover: mode cover
bmc: depth 40
cover: depth 40
long: depth 72

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL qz_pkg.sv qz_refresh.sv qz_refresh_check.sv fv_qz_refresh.sv --top fv_qz_refresh
prep -top fv_qz_refresh

[files]
../../rtl/qz_pkg.sv
../../rtl/qz_refresh.sv
qz_refresh_check.sv
fv_qz_refresh.sv
