rtl/qz_pkg.sv
rtl/models/fakeram7_2048x39.sv
rtl/qz_ram_sp.sv
rtl/qz_rh_count.sv
rtl/qz_rh_table.sv
rtl/qz_rh_mitig.sv
rtl/qz_rh.sv
dv/unit/rh/tb_qz_rh.sv
dv/unit/rh/rh_model.c
