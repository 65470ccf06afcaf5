-F ../common/common.f
+incdir+../include
jc_fe_rvc.v
jc_fe_dec.v
jc_fe_decode.v
