+incdir+dv/unit/ecc
rtl/qz_pkg.sv
rtl/qz_ecc_pkg.sv
rtl/qz_ecc_enc.sv
rtl/qz_ecc_dec.sv
rtl/qz_phy_if.sv
dv/unit/ecc/tb_qz_phy_if.sv
dv/unit/ecc/qz_ecc_model.c
