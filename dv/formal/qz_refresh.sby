[tasks]
cover
bmc
long

[options]
~cover: mode bmc
cover: mode cover
bmc: depth 72
cover: depth 40
long: depth 136

[engines]
cover: smtbmc yices
~cover: abc bmc3

[script]
read_slang -D SYNTHESIS -D FORMAL qz_pkg.sv qz_refresh.sv qz_refresh_check.sv fv_qz_refresh.sv --top fv_qz_refresh
prep -top fv_qz_refresh

[files]
../../rtl/qz_pkg.sv
../../rtl/qz_refresh.sv
qz_refresh_check.sv
fv_qz_refresh.sv
