-F ../common/common.f
+incdir+../include
+incdir+../jc_mmu
+incdir+.
../jc_mmu/jc_mmu_tlb_entry.v
../jc_mmu/jc_mmu_tlb.v
jc_fe_rvc.v
jc_fe_dec.v
jc_fe_decode.v
jc_fe_l1i.v
jc_fe_miss.v
jc_fe_f0.v
jc_fe_f2.v
jc_fe_f3.v
jc_fe.v
