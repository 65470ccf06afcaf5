-F ../common/common.f
+incdir+.
jc_fp_kill.v
jc_fp_stage.v
jc_fp_csa.v
jc_fp_lzc.v
jc_fp_unpack.v
jc_fp_misc.v
jc_fp_round.v
jc_fp_x1.v
jc_fp_x2.v
jc_fp_x3.v
jc_fp_x4.v
jc_fp_x5.v
jc_fp_pipe.v
jc_fp_div_step.v
jc_fp_div.v
jc_fp_wb.v
jc_fp.v
