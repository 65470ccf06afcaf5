-F ../common/common.f
+incdir+.
jc_dc_secded_enc.v
jc_dc_secded_chk.v
jc_dc_secded_dec.v
jc_dc_kill.v
jc_dc_tags.v
jc_dc_banks.v
jc_dc_ldpipe.v
jc_dc_mshr.v
jc_dc_waiters.v
jc_dc_errmark.v
jc_dc_wbb.v
jc_dc_mparb.v
jc_dc_mpdata.v
jc_dc_mplookup.v
jc_dc_mp0.v
jc_dc_mp2.v
jc_dc_mpipe.v
jc_dc_drainq.v
jc_dc_bi.v
jc_dc_repair.v
jc_dc_clean.v
jc_dc_walk.v
jc_dc_lock.v
jc_dc_err.v
jc_dc.v
