# Row M19: jc_rob with one hart against its mutated copy
#
# M19 changes only the update of the commit priority register. Its readers (jc_rob_sel and
# jc_rob_pick, jc_rob_cm) are flattened into jc_rob, and every other submodule is read as a
# black box. Their sources are the same on both sides, and their input pins are compared like
# outputs, so a pass here holds for the whole unit. The two-hart build has a proof of its own
# (M19_h2.eqy). make mutants replaces {gold} with the original tree and {gate} with the mutated
# copy.

[gold]
read_verilog -sv -lib -I{gold}/rtl/include -I{gold}/rtl/jc_rob {gold}/rtl/jc_rob/jc_rob_rows.v {gold}/rtl/jc_rob/jc_rob_alloc.v {gold}/rtl/jc_rob/jc_rob_slots.v {gold}/rtl/jc_rob/jc_rob_act.v {gold}/rtl/jc_rob/jc_rob_csr_rd.v {gold}/rtl/jc_rob/jc_rob_csr.v {gold}/rtl/jc_rob/jc_rob_exc.v {gold}/rtl/jc_rob/jc_rob_eng.v {gold}/rtl/jc_rob/jc_rob_trc.v {gold}/rtl/common/jc_ram_1r1w.v {gold}/rtl/common/jc_ram_sp.v {gold}/rtl/common/jc_fifo.v
read_verilog -sv -I{gold}/rtl/include -I{gold}/rtl/jc_rob {gold}/rtl/jc_rob/jc_rob_pick.v {gold}/rtl/jc_rob/jc_rob_sel.v {gold}/rtl/jc_rob/jc_rob_cm.v {gold}/rtl/jc_rob/jc_rob.v
chparam -set NUM_HARTS 1 jc_rob
prep -top jc_rob
flatten
opt -fast

[gate]
read_verilog -sv -lib -I{gate}/rtl/include -I{gate}/rtl/jc_rob {gate}/rtl/jc_rob/jc_rob_rows.v {gate}/rtl/jc_rob/jc_rob_alloc.v {gate}/rtl/jc_rob/jc_rob_slots.v {gate}/rtl/jc_rob/jc_rob_act.v {gate}/rtl/jc_rob/jc_rob_csr_rd.v {gate}/rtl/jc_rob/jc_rob_csr.v {gate}/rtl/jc_rob/jc_rob_exc.v {gate}/rtl/jc_rob/jc_rob_eng.v {gate}/rtl/jc_rob/jc_rob_trc.v {gate}/rtl/common/jc_ram_1r1w.v {gate}/rtl/common/jc_ram_sp.v {gate}/rtl/common/jc_fifo.v
read_verilog -sv -I{gate}/rtl/include -I{gate}/rtl/jc_rob {gate}/rtl/jc_rob/jc_rob_pick.v {gate}/rtl/jc_rob/jc_rob_sel.v {gate}/rtl/jc_rob/jc_rob_cm.v {gate}/rtl/jc_rob/jc_rob.v
chparam -set NUM_HARTS 1 jc_rob
prep -top jc_rob
flatten
opt -fast

# Prove the bits of each named net together, which cuts the partitions about sixteenfold
[collect *]
group /([A-Za-z0-9_.]+)/ /\1/

[strategy sat]
use sat
depth 5
