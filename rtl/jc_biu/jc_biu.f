-F ../common/common.f
+incdir+.
jc_biu_rr.v
jc_biu_cnt64.v
jc_biu_rid.v
jc_biu_rd_issue.v
jc_biu_rd_return.v
jc_biu_wr.v
jc_biu_bi.v
jc_biu_err.v
jc_biu_hart.v
jc_biu_apb.v
jc_biu.v
