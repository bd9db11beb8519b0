dv/cover/qz_cover.sv
dv/cover/qz_cover_bind.sv
