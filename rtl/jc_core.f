+incdir+include
+incdir+jc_fe
+incdir+jc_mmu
+incdir+jc_bp
+incdir+jc_ren
+incdir+jc_iq
+incdir+jc_ex
+incdir+jc_fp
+incdir+jc_lsu
+incdir+jc_dc
+incdir+jc_rob
+incdir+jc_ra
+incdir+jc_biu
common/jc_rst_sync.v
common/jc_fifo.v
common/jc_ram_sp.v
common/jc_ram_1r1w.v
jc_mmu/jc_mmu_tlb_entry.v
jc_mmu/jc_mmu_tlb.v
jc_fe/jc_fe_rvc.v
jc_fe/jc_fe_dec.v
jc_fe/jc_fe_decode.v
jc_fe/jc_fe_l1i.v
jc_fe/jc_fe_miss.v
jc_fe/jc_fe_f0.v
jc_fe/jc_fe_f2.v
jc_fe/jc_fe_f3.v
jc_fe/jc_fe.v
jc_bp/jc_bp_fold.v
jc_bp/jc_bp_tage_dir.v
jc_bp/jc_bp_tage_sel.v
jc_bp/jc_bp_tage.v
jc_bp/jc_bp_btb.v
jc_bp/jc_bp_f2.v
jc_bp/jc_bp_f3.v
jc_bp/jc_bp_hist.v
jc_bp/jc_bp_ras.v
jc_bp/jc_bp_bpq.v
jc_bp/jc_bp.v
jc_ren/jc_ren_pool.v
jc_ren/jc_ren_free.v
jc_ren/jc_ren_map.v
jc_ren/jc_ren_file.v
jc_ren/jc_ren_snap.v
jc_ren/jc_ren_busy.v
jc_ren/jc_ren_r1.v
jc_ren/jc_ren_r2.v
jc_ren/jc_ren_ds.v
jc_ren/jc_ren.v
jc_iq/jc_iq_kill.v
jc_iq/jc_iq_src.v
jc_iq/jc_iq_age.v
jc_iq/jc_iq_pick.v
jc_iq/jc_iq_alloc.v
jc_iq/jc_iq_queue.v
jc_iq/jc_iq_ds.v
jc_iq/jc_iq_port.v
jc_iq/jc_iq_issue.v
jc_iq/jc_iq_opnd.v
jc_iq/jc_iq_rf.v
jc_iq/jc_iq_regs.v
jc_iq/jc_iq_dly.v
jc_iq/jc_iq_inv.v
jc_iq/jc_iq_ldt.v
jc_iq/jc_iq.v
jc_ex/jc_ex_kill.v
jc_ex/jc_ex_alu.v
jc_ex/jc_ex_bru.v
jc_ex/jc_ex_csa.v
jc_ex/jc_ex_mul_booth.v
jc_ex/jc_ex_mul.v
jc_ex/jc_ex_div.v
jc_ex/jc_ex_wb.v
jc_ex/jc_ex.v
jc_fp/jc_fp_kill.v
jc_fp/jc_fp_stage.v
jc_fp/jc_fp_csa.v
jc_fp/jc_fp_lzc.v
jc_fp/jc_fp_unpack.v
jc_fp/jc_fp_misc.v
jc_fp/jc_fp_round.v
jc_fp/jc_fp_x1.v
jc_fp/jc_fp_x2.v
jc_fp/jc_fp_x3.v
jc_fp/jc_fp_x4.v
jc_fp/jc_fp_x5.v
jc_fp/jc_fp_pipe.v
jc_fp/jc_fp_div_step.v
jc_fp/jc_fp_div.v
jc_fp/jc_fp_wb.v
jc_fp/jc_fp.v
jc_lsu/jc_lsu_kill.v
jc_lsu/jc_lsu_age.v
jc_lsu/jc_lsu_offer.v
jc_lsu/jc_lsu_disp.v
jc_lsu/jc_lsu_lq_ev.v
jc_lsu/jc_lsu_lq.v
jc_lsu/jc_lsu_sq.v
jc_lsu/jc_lsu_fwd.v
jc_lsu/jc_lsu_res.v
jc_lsu/jc_lsu_pipe.v
jc_lsu/jc_lsu_rpl.v
jc_lsu/jc_lsu_ssp.v
jc_lsu/jc_lsu_cm.v
jc_lsu/jc_lsu_rac.v
jc_lsu/jc_lsu_racfwd.v
jc_lsu/jc_lsu_head.v
jc_lsu/jc_lsu_out.v
jc_lsu/jc_lsu_drain.v
jc_lsu/jc_lsu.v
jc_dc/jc_dc_secded_enc.v
jc_dc/jc_dc_secded_chk.v
jc_dc/jc_dc_secded_dec.v
jc_dc/jc_dc_kill.v
jc_dc/jc_dc_tags.v
jc_dc/jc_dc_banks.v
jc_dc/jc_dc_ldpipe.v
jc_dc/jc_dc_mshr.v
jc_dc/jc_dc_waiters.v
jc_dc/jc_dc_errmark.v
jc_dc/jc_dc_wbb.v
jc_dc/jc_dc_mparb.v
jc_dc/jc_dc_mpdata.v
jc_dc/jc_dc_mplookup.v
jc_dc/jc_dc_mp0.v
jc_dc/jc_dc_mp2.v
jc_dc/jc_dc_mpipe.v
jc_dc/jc_dc_drainq.v
jc_dc/jc_dc_bi.v
jc_dc/jc_dc_repair.v
jc_dc/jc_dc_clean.v
jc_dc/jc_dc_walk.v
jc_dc/jc_dc_lock.v
jc_dc/jc_dc_err.v
jc_dc/jc_dc.v
jc_mmu/jc_mmu_pmp.v
jc_mmu/jc_mmu_pmp_chk.v
jc_mmu/jc_mmu_l2tlb.v
jc_mmu/jc_mmu_wcache.v
jc_mmu/jc_mmu_walker.v
jc_mmu/jc_mmu_ptw.v
jc_mmu/jc_mmu_wait.v
jc_mmu/jc_mmu_dtg.v
jc_mmu/jc_mmu.v
jc_rob/jc_rob_rows.v
jc_rob/jc_rob_alloc.v
jc_rob/jc_rob_slots.v
jc_rob/jc_rob_pick.v
jc_rob/jc_rob_sel.v
jc_rob/jc_rob_act.v
jc_rob/jc_rob_csr_rd.v
jc_rob/jc_rob_csr.v
jc_rob/jc_rob_exc.v
jc_rob/jc_rob_eng.v
jc_rob/jc_rob_cm.v
jc_rob/jc_rob_trc.v
jc_rob/jc_rob.v
jc_ra/jc_ra_mshr.v
jc_ra/jc_ra_marks.v
jc_ra/jc_ra_useless.v
jc_ra/jc_ra_hart.v
jc_ra/jc_ra.v
jc_biu/jc_biu_rr.v
jc_biu/jc_biu_cnt64.v
jc_biu/jc_biu_rid.v
jc_biu/jc_biu_rd_issue.v
jc_biu/jc_biu_rd_return.v
jc_biu/jc_biu_wr.v
jc_biu/jc_biu_bi.v
jc_biu/jc_biu_err.v
jc_biu/jc_biu_hart.v
jc_biu/jc_biu_apb.v
jc_biu/jc_biu.v
jc_core.v
