+incdir+../include
jc_rst_sync.v
jc_fifo.v
jc_ram_sp.v
jc_ram_1r1w.v
