-F ../common/common.f
jc_ex_kill.v
jc_ex_alu.v
jc_ex_bru.v
jc_ex_csa.v
jc_ex_mul_booth.v
jc_ex_mul.v
jc_ex_div.v
jc_ex_wb.v
jc_ex.v
