-F ../common/common.f
+incdir+.
jc_iq_kill.v
jc_iq_src.v
jc_iq_age.v
jc_iq_pick.v
jc_iq_alloc.v
jc_iq_queue.v
jc_iq_ds.v
jc_iq_port.v
jc_iq_issue.v
jc_iq_opnd.v
jc_iq_rf.v
jc_iq_regs.v
jc_iq_dly.v
jc_iq_inv.v
jc_iq_ldt.v
jc_iq.v
