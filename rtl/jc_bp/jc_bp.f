-F ../common/common.f
+incdir+.
jc_bp_fold.v
jc_bp_tage_dir.v
jc_bp_tage_sel.v
jc_bp_tage.v
jc_bp_btb.v
jc_bp_f2.v
jc_bp_f3.v
jc_bp_hist.v
jc_bp_ras.v
jc_bp_bpq.v
jc_bp.v
