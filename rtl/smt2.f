+incdir+rtl/include
+incdir+rtl/jc_fe
+incdir+rtl/jc_mmu
+incdir+rtl/jc_bp
+incdir+rtl/jc_ren
+incdir+rtl/jc_iq
+incdir+rtl/jc_ex
+incdir+rtl/jc_fp
+incdir+rtl/jc_lsu
+incdir+rtl/jc_dc
+incdir+rtl/jc_rob
+incdir+rtl/jc_ra
+incdir+rtl/jc_biu
rtl/common/jc_rst_sync.v
rtl/common/jc_fifo.v
rtl/common/jc_ram_sp.v
rtl/common/jc_ram_1r1w.v
rtl/jc_mmu/jc_mmu_tlb_entry.v
rtl/jc_mmu/jc_mmu_tlb.v
rtl/jc_fe/jc_fe_rvc.v
rtl/jc_fe/jc_fe_dec.v
rtl/jc_fe/jc_fe_decode.v
rtl/jc_fe/jc_fe_l1i.v
rtl/jc_fe/jc_fe_miss.v
rtl/jc_fe/jc_fe_f0.v
rtl/jc_fe/jc_fe_f2.v
rtl/jc_fe/jc_fe_f3.v
rtl/jc_fe/jc_fe.v
rtl/jc_bp/jc_bp_fold.v
rtl/jc_bp/jc_bp_tage_dir.v
rtl/jc_bp/jc_bp_tage_sel.v
rtl/jc_bp/jc_bp_tage.v
rtl/jc_bp/jc_bp_btb.v
rtl/jc_bp/jc_bp_f2.v
rtl/jc_bp/jc_bp_f3.v
rtl/jc_bp/jc_bp_hist.v
rtl/jc_bp/jc_bp_ras.v
rtl/jc_bp/jc_bp_bpq.v
rtl/jc_bp/jc_bp.v
rtl/jc_ren/jc_ren_pool.v
rtl/jc_ren/jc_ren_free.v
rtl/jc_ren/jc_ren_map.v
rtl/jc_ren/jc_ren_file.v
rtl/jc_ren/jc_ren_snap.v
rtl/jc_ren/jc_ren_busy.v
rtl/jc_ren/jc_ren_r1.v
rtl/jc_ren/jc_ren_r2.v
rtl/jc_ren/jc_ren_ds.v
rtl/jc_ren/jc_ren.v
rtl/jc_iq/jc_iq_kill.v
rtl/jc_iq/jc_iq_src.v
rtl/jc_iq/jc_iq_age.v
rtl/jc_iq/jc_iq_pick.v
rtl/jc_iq/jc_iq_alloc.v
rtl/jc_iq/jc_iq_queue.v
rtl/jc_iq/jc_iq_ds.v
rtl/jc_iq/jc_iq_port.v
rtl/jc_iq/jc_iq_opnd.v
rtl/jc_iq/jc_iq_rf.v
rtl/jc_iq/jc_iq_regs.v
rtl/jc_iq/jc_iq_dly.v
rtl/jc_iq/jc_iq_inv.v
rtl/jc_iq/jc_iq_ldt.v
rtl/jc_iq/jc_iq.v
rtl/jc_ex/jc_ex_kill.v
rtl/jc_ex/jc_ex_alu.v
rtl/jc_ex/jc_ex_bru.v
rtl/jc_ex/jc_ex_csa.v
rtl/jc_ex/jc_ex_mul_booth.v
rtl/jc_ex/jc_ex_mul.v
rtl/jc_ex/jc_ex_div.v
rtl/jc_ex/jc_ex_wb.v
rtl/jc_ex/jc_ex.v
rtl/jc_fp/jc_fp_kill.v
rtl/jc_fp/jc_fp_stage.v
rtl/jc_fp/jc_fp_csa.v
rtl/jc_fp/jc_fp_lzc.v
rtl/jc_fp/jc_fp_unpack.v
rtl/jc_fp/jc_fp_misc.v
rtl/jc_fp/jc_fp_round.v
rtl/jc_fp/jc_fp_x1.v
rtl/jc_fp/jc_fp_x2.v
rtl/jc_fp/jc_fp_x3.v
rtl/jc_fp/jc_fp_x4.v
rtl/jc_fp/jc_fp_x5.v
rtl/jc_fp/jc_fp_pipe.v
rtl/jc_fp/jc_fp_div_step.v
rtl/jc_fp/jc_fp_div.v
rtl/jc_fp/jc_fp_wb.v
rtl/jc_fp/jc_fp.v
rtl/jc_lsu/jc_lsu_kill.v
rtl/jc_lsu/jc_lsu_age.v
rtl/jc_lsu/jc_lsu_offer.v
rtl/jc_lsu/jc_lsu_disp.v
rtl/jc_lsu/jc_lsu_lq_ev.v
rtl/jc_lsu/jc_lsu_lq.v
rtl/jc_lsu/jc_lsu_sq.v
rtl/jc_lsu/jc_lsu_fwd.v
rtl/jc_lsu/jc_lsu_res.v
rtl/jc_lsu/jc_lsu_pipe.v
rtl/jc_lsu/jc_lsu_rpl.v
rtl/jc_lsu/jc_lsu_ssp.v
rtl/jc_lsu/jc_lsu_cm.v
rtl/jc_lsu/jc_lsu_rac.v
rtl/jc_lsu/jc_lsu_head.v
rtl/jc_lsu/jc_lsu_out.v
rtl/jc_lsu/jc_lsu_drain.v
rtl/jc_lsu/jc_lsu.v
rtl/jc_dc/jc_dc_secded_enc.v
rtl/jc_dc/jc_dc_secded_chk.v
rtl/jc_dc/jc_dc_secded_dec.v
rtl/jc_dc/jc_dc_kill.v
rtl/jc_dc/jc_dc_tags.v
rtl/jc_dc/jc_dc_banks.v
rtl/jc_dc/jc_dc_ldpipe.v
rtl/jc_dc/jc_dc_mshr.v
rtl/jc_dc/jc_dc_waiters.v
rtl/jc_dc/jc_dc_wbb.v
rtl/jc_dc/jc_dc_mparb.v
rtl/jc_dc/jc_dc_mpdata.v
rtl/jc_dc/jc_dc_mplookup.v
rtl/jc_dc/jc_dc_mp0.v
rtl/jc_dc/jc_dc_mp2.v
rtl/jc_dc/jc_dc_mpipe.v
rtl/jc_dc/jc_dc_drainq.v
rtl/jc_dc/jc_dc_bi.v
rtl/jc_dc/jc_dc_repair.v
rtl/jc_dc/jc_dc_clean.v
rtl/jc_dc/jc_dc_walk.v
rtl/jc_dc/jc_dc_lock.v
rtl/jc_dc/jc_dc_err.v
rtl/jc_dc/jc_dc.v
rtl/jc_mmu/jc_mmu_pmp.v
rtl/jc_mmu/jc_mmu_pmp_chk.v
rtl/jc_mmu/jc_mmu_l2tlb.v
rtl/jc_mmu/jc_mmu_wcache.v
rtl/jc_mmu/jc_mmu_walker.v
rtl/jc_mmu/jc_mmu_ptw.v
rtl/jc_mmu/jc_mmu_wait.v
rtl/jc_mmu/jc_mmu_dtg.v
rtl/jc_mmu/jc_mmu.v
rtl/jc_rob/jc_rob_rows.v
rtl/jc_rob/jc_rob_alloc.v
rtl/jc_rob/jc_rob_slots.v
rtl/jc_rob/jc_rob_pick.v
rtl/jc_rob/jc_rob_sel.v
rtl/jc_rob/jc_rob_act.v
rtl/jc_rob/jc_rob_csr.v
rtl/jc_rob/jc_rob_exc.v
rtl/jc_rob/jc_rob_eng.v
rtl/jc_rob/jc_rob_cm.v
rtl/jc_rob/jc_rob_trc.v
rtl/jc_rob/jc_rob.v
rtl/jc_ra/jc_ra_mshr.v
rtl/jc_ra/jc_ra_marks.v
rtl/jc_ra/jc_ra_useless.v
rtl/jc_ra/jc_ra_hart.v
rtl/jc_ra/jc_ra.v
rtl/jc_biu/jc_biu_rr.v
rtl/jc_biu/jc_biu_cnt64.v
rtl/jc_biu/jc_biu_rid.v
rtl/jc_biu/jc_biu_rd_issue.v
rtl/jc_biu/jc_biu_rd_return.v
rtl/jc_biu/jc_biu_wr.v
rtl/jc_biu/jc_biu_bi.v
rtl/jc_biu/jc_biu_err.v
rtl/jc_biu/jc_biu_hart.v
rtl/jc_biu/jc_biu_apb.v
rtl/jc_biu/jc_biu.v
rtl/jc_core.v
