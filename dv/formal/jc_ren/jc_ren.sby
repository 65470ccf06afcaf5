[tasks]
int
fp

[options]
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
int: read_slang -G FIRST_AREG=1 -G AREG_N=3 -G AREG_W=2 --top jc_ren_formal jc_ren_formal.sv jc_ren_snap.v jc_ren_file.v jc_ren_map.v jc_ren_free.v jc_ren_pool.v
fp: read_slang -G FIRST_AREG=0 -G AREG_N=2 -G AREG_W=1 --top jc_ren_formal jc_ren_formal.sv jc_ren_snap.v jc_ren_file.v jc_ren_map.v jc_ren_free.v jc_ren_pool.v
prep -top jc_ren_formal

[files]
jc_ren_formal.sv
../../../rtl/jc_ren/jc_ren_snap.v
../../../rtl/jc_ren/jc_ren_file.v
../../../rtl/jc_ren/jc_ren_map.v
../../../rtl/jc_ren/jc_ren_free.v
../../../rtl/jc_ren/jc_ren_pool.v
