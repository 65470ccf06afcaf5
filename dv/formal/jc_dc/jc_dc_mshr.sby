[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 4
reach: mode cover
reach: depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang --top jc_dc_mshr_formal jc_dc_mshr_formal.sv jc_dc_mshr.v
prep -top jc_dc_mshr_formal

[files]
jc_dc_mshr_formal.sv
../../../rtl/jc_dc/jc_dc_mshr.v
../../../rtl/jc_dc/jc_dc_defs.vh
../../../rtl/include/jc_params.vh
../../../rtl/include/jc_apb.vh
