-F ../common/common.f
+incdir+.
jc_rob_rows.v
jc_rob_alloc.v
jc_rob_slots.v
jc_rob_pick.v
jc_rob_sel.v
jc_rob_act.v
jc_rob_csr_rd.v
jc_rob_csr.v
jc_rob_exc.v
jc_rob_eng.v
jc_rob_cm.v
jc_rob_trc.v
jc_rob.v
