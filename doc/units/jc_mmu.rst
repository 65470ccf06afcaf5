The port table of jc_mmu is not written yet.
