-F ../common/common.f
+incdir+.
jc_ren_pool.v
jc_ren_free.v
jc_ren_map.v
jc_ren_file.v
jc_ren_snap.v
jc_ren_busy.v
jc_ren_r1.v
jc_ren_r2.v
jc_ren_ds.v
jc_ren.v
