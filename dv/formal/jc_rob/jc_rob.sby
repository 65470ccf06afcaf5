[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang --top jc_rob_sel_formal jc_rob_sel_formal.sv jc_rob_sel.v jc_rob_pick.v
prep -top jc_rob_sel_formal

[files]
jc_rob_sel_formal.sv
../../../rtl/jc_rob/jc_rob_sel.v
../../../rtl/jc_rob/jc_rob_pick.v
../../../rtl/jc_rob/jc_rob_defs.vh
../../../rtl/include/jc_params.vh
../../../rtl/include/jc_isa.vh
../../../rtl/include/jc_uop.vh
