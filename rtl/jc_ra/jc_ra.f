-F ../common/common.f
+incdir+.
jc_ra_mshr.v
jc_ra_marks.v
jc_ra_useless.v
jc_ra_hart.v
jc_ra.v
