rtl/models/fakeregfile_64x64.sv
rtl/qz_pkg.sv
rtl/qz_ram_1r1w.sv
rtl/qz_fe_fifo.sv
rtl/qz_age_matrix.sv
rtl/qz_bank_hits.sv
rtl/qz_row_hit.sv
rtl/qz_blk_hit.sv
rtl/qz_queue_cand.sv
rtl/qz_iso_req_reg.sv
rtl/qz_iso_wait.sv
rtl/qz_rank_count.sv
rtl/qz_wq_merge.sv
rtl/qz_wq_pick.sv
rtl/qz_wq.sv
dv/unit/wq/tb_qz_wq.sv
-f dv/formal/qz_checkers_wq.f
