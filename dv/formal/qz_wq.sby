[tasks]
cover
bmc
long

[options]
~cover: mode bmc
cover: mode cover
bmc: depth 8
cover: depth 8
long: depth 14

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL --unroll-limit=100000 fakeregfile_64x64.sv qz_pkg.sv qz_ram_1r1w.sv qz_fe_fifo.sv qz_age_matrix.sv qz_bank_hits.sv qz_row_hit.sv qz_queue_cand.sv qz_blk_hit.sv qz_iso_req_reg.sv qz_iso_wait.sv qz_rank_count.sv qz_wq_merge.sv qz_wq_pick.sv qz_wq.sv qz_wq_check.sv fv_qz_wq.sv --top fv_qz_wq
prep -top fv_qz_wq

[files]
../../rtl/models/fakeregfile_64x64.sv
../../rtl/qz_pkg.sv
../../rtl/qz_ram_1r1w.sv
../../rtl/qz_fe_fifo.sv
../../rtl/qz_age_matrix.sv
../../rtl/qz_bank_hits.sv
../../rtl/qz_row_hit.sv
../../rtl/qz_queue_cand.sv
../../rtl/qz_blk_hit.sv
../../rtl/qz_iso_req_reg.sv
../../rtl/qz_iso_wait.sv
../../rtl/qz_rank_count.sv
../../rtl/qz_wq_merge.sv
../../rtl/qz_wq_pick.sv
../../rtl/qz_wq.sv
qz_wq_check.sv
fv_qz_wq.sv
