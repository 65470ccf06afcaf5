-F rtl/jc_core.f
