# Row M19: jc_rob with two harts against its mutated copy
#
# With two harts the original and the mutated condition are both true after elaboration, so
# the two netlists should match net for net. This proof checks that on the same partitions as
# the one-hart proof, with the same black boxes. make mutants replaces {gold} with the original
# tree and {gate} with the mutated copy.

[gold]
read_verilog -sv -lib -I{gold}/rtl/include -I{gold}/rtl/jc_rob {gold}/rtl/jc_rob/jc_rob_rows.v {gold}/rtl/jc_rob/jc_rob_alloc.v {gold}/rtl/jc_rob/jc_rob_slots.v {gold}/rtl/jc_rob/jc_rob_act.v {gold}/rtl/jc_rob/jc_rob_csr_rd.v {gold}/rtl/jc_rob/jc_rob_csr.v {gold}/rtl/jc_rob/jc_rob_exc.v {gold}/rtl/jc_rob/jc_rob_eng.v {gold}/rtl/jc_rob/jc_rob_trc.v {gold}/rtl/common/jc_ram_1r1w.v {gold}/rtl/common/jc_ram_sp.v {gold}/rtl/common/jc_fifo.v
read_verilog -sv -I{gold}/rtl/include -I{gold}/rtl/jc_rob {gold}/rtl/jc_rob/jc_rob_pick.v {gold}/rtl/jc_rob/jc_rob_sel.v {gold}/rtl/jc_rob/jc_rob_cm.v {gold}/rtl/jc_rob/jc_rob.v
chparam -set NUM_HARTS 2 jc_rob
prep -top jc_rob
flatten
opt -fast

[gate]
read_verilog -sv -lib -I{gate}/rtl/include -I{gate}/rtl/jc_rob {gate}/rtl/jc_rob/jc_rob_rows.v {gate}/rtl/jc_rob/jc_rob_alloc.v {gate}/rtl/jc_rob/jc_rob_slots.v {gate}/rtl/jc_rob/jc_rob_act.v {gate}/rtl/jc_rob/jc_rob_csr_rd.v {gate}/rtl/jc_rob/jc_rob_csr.v {gate}/rtl/jc_rob/jc_rob_exc.v {gate}/rtl/jc_rob/jc_rob_eng.v {gate}/rtl/jc_rob/jc_rob_trc.v {gate}/rtl/common/jc_ram_1r1w.v {gate}/rtl/common/jc_ram_sp.v {gate}/rtl/common/jc_fifo.v
read_verilog -sv -I{gate}/rtl/include -I{gate}/rtl/jc_rob {gate}/rtl/jc_rob/jc_rob_pick.v {gate}/rtl/jc_rob/jc_rob_sel.v {gate}/rtl/jc_rob/jc_rob_cm.v {gate}/rtl/jc_rob/jc_rob.v
chparam -set NUM_HARTS 2 jc_rob
prep -top jc_rob
flatten
opt -fast

# Prove the bits of each named net together, which cuts the partitions about sixteenfold
[collect *]
group /([A-Za-z0-9_.]+)/ /\1/

[strategy sat]
use sat
depth 5
