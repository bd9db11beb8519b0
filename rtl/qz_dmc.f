rtl/qz_pkg.sv
rtl/qz_ecc_pkg.sv
rtl/qz_sync.sv
rtl/qz_ram_1r1w.sv
rtl/qz_ram_sp.sv
rtl/qz_rec_buf.sv
rtl/qz_regs_log.sv
rtl/qz_regs_count.sv
rtl/qz_regs.sv
rtl/qz_addr_map.sv
rtl/qz_fe_fifo.sv
rtl/qz_axi_wr.sv
rtl/qz_rob.sv
rtl/qz_axi_rd.sv
rtl/qz_fe.sv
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
rtl/qz_rq.sv
rtl/qz_rank_timing.sv
rtl/qz_bank_timing.sv
rtl/qz_refresh.sv
rtl/qz_power.sv
rtl/qz_sched_arb.sv
rtl/qz_sched.sv
rtl/qz_ecc_enc.sv
rtl/qz_ecc_dec.sv
rtl/qz_phy_if.sv
rtl/qz_recovery_data.sv
rtl/qz_recovery.sv
rtl/qz_log_merge.sv
rtl/qz_scrub.sv
rtl/qz_rh_count.sv
rtl/qz_rh_table.sv
rtl/qz_rh_mitig.sv
rtl/qz_rh.sv
rtl/qz_subch.sv
rtl/qz_adr.sv
rtl/qz_dmc.sv
