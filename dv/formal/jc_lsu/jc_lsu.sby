[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 2
reach: mode cover
reach: depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang --top jc_lsu_sq_formal jc_lsu_sq_formal.sv jc_lsu_sq.v jc_lsu_drain.v jc_lsu_age.v
prep -top jc_lsu_sq_formal

[files]
jc_lsu_sq_formal.sv
../../../rtl/jc_lsu/jc_lsu_sq.v
../../../rtl/jc_lsu/jc_lsu_drain.v
../../../rtl/jc_lsu/jc_lsu_age.v
../../../rtl/jc_lsu/jc_lsu_defs.vh
../../../rtl/include/jc_params.vh
../../../rtl/include/jc_isa.vh
../../../rtl/include/jc_uop.vh
