[tasks]
cover
bmc
long

[options]
~cover: mode bmc
cover: mode cover
bmc: depth 10
cover: depth 10
long: depth 16

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL qz_pkg.sv qz_fe_fifo.sv qz_axi_wr.sv qz_axi_wr_check.sv fv_qz_axi_wr.sv --top fv_qz_axi_wr
prep -top fv_qz_axi_wr

[files]
../../rtl/qz_pkg.sv
../../rtl/qz_fe_fifo.sv
../../rtl/qz_axi_wr.sv
qz_axi_wr_check.sv
fv_qz_axi_wr.sv
