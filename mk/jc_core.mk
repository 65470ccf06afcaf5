# Core top: lint and elaboration of jc_core with one and two harts

UNITS += jc_core
HARTED_UNITS += jc_core
jc_core_FLIST := rtl/jc_core.f
