rtl/qz_pkg.sv
rtl/qz_iso_req_reg.sv
rtl/qz_iso_wait.sv
rtl/qz_scrub.sv
dv/unit/scrub/tb_qz_scrub.sv
