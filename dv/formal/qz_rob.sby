[tasks]
cover
bmc
long

[options]
~cover: mode bmc
cover: mode cover
bmc: depth 12
cover: depth 12
long: depth 20

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL fakeram7_128x64.sv fakeram7_2048x39.sv fakeram7_256x256.sv fakeram7_256x32.sv fakeram7_256x34.sv fakeram7_64x21.sv fakeram7_64x25.sv fakeram7_64x256.sv fakeram7_64x28.sv fakeregfile_64x64.sv qz_pkg.sv qz_ram_1r1w.sv qz_fe_fifo.sv qz_rob.sv qz_rob_check.sv fv_qz_rob.sv --top fv_qz_rob
prep -top fv_qz_rob

[files]
../../rtl/models/fakeram7_128x64.sv
../../rtl/models/fakeram7_2048x39.sv
../../rtl/models/fakeram7_256x256.sv
../../rtl/models/fakeram7_256x32.sv
../../rtl/models/fakeram7_256x34.sv
../../rtl/models/fakeram7_64x21.sv
../../rtl/models/fakeram7_64x25.sv
../../rtl/models/fakeram7_64x256.sv
../../rtl/models/fakeram7_64x28.sv
../../rtl/models/fakeregfile_64x64.sv
../../rtl/qz_pkg.sv
../../rtl/qz_ram_1r1w.sv
../../rtl/qz_fe_fifo.sv
../../rtl/qz_rob.sv
qz_rob_check.sv
fv_qz_rob.sv
