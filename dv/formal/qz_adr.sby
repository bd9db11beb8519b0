[tasks]
prove

[options]
mode prove
depth 24

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL qz_adr.sv qz_adr_check.sv fv_qz_adr.sv --top fv_qz_adr
prep -top fv_qz_adr

[files]
../../rtl/qz_adr.sv
qz_adr_check.sv
fv_qz_adr.sv
