-F ../common/common.f
+incdir+.
jc_mmu_tlb_entry.v
jc_mmu_tlb.v
jc_mmu_pmp.v
jc_mmu_pmp_chk.v
jc_mmu_l2tlb.v
jc_mmu_wcache.v
jc_mmu_walker.v
jc_mmu_ptw.v
jc_mmu_wait.v
jc_mmu_dtg.v
jc_mmu.v
