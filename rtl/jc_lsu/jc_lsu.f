-F ../common/common.f
+incdir+.
jc_lsu_kill.v
jc_lsu_age.v
jc_lsu_offer.v
jc_lsu_disp.v
jc_lsu_lq_ev.v
jc_lsu_lq.v
jc_lsu_sq.v
jc_lsu_fwd.v
jc_lsu_res.v
jc_lsu_pipe.v
jc_lsu_rpl.v
jc_lsu_ssp.v
jc_lsu_cm.v
jc_lsu_rac.v
jc_lsu_racfwd.v
jc_lsu_head.v
jc_lsu_out.v
jc_lsu_drain.v
jc_lsu.v
