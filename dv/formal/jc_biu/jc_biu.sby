[tasks]
rid
order
reach

[options]
rid: mode prove
rid: depth 4
order: mode bmc
order: depth 14
reach: mode cover
reach: depth 14

[engines]
smtbmc bitwuzla

[script]
rid: read_slang --top jc_biu_rid_formal jc_biu_rid_formal.sv jc_biu_rid.v
order: read_slang --top jc_biu_order_formal jc_biu_order_formal.sv jc_biu.v jc_biu_rid.v jc_biu_rd_issue.v jc_biu_rd_return.v jc_biu_wr.v jc_biu_bi.v jc_biu_apb.v jc_biu_err.v jc_biu_hart.v jc_biu_rr.v jc_biu_cnt64.v jc_fifo.v
reach: read_slang --top jc_biu_order_formal jc_biu_order_formal.sv jc_biu.v jc_biu_rid.v jc_biu_rd_issue.v jc_biu_rd_return.v jc_biu_wr.v jc_biu_bi.v jc_biu_apb.v jc_biu_err.v jc_biu_hart.v jc_biu_rr.v jc_biu_cnt64.v jc_fifo.v
rid: prep -top jc_biu_rid_formal
order: prep -top jc_biu_order_formal
reach: prep -top jc_biu_order_formal

[files]
jc_biu_rid_formal.sv
../../../rtl/jc_biu/jc_biu_rid.v
jc_biu_order_formal.sv
../../../rtl/jc_biu/jc_biu.v
../../../rtl/jc_biu/jc_biu_rd_issue.v
../../../rtl/jc_biu/jc_biu_rd_return.v
../../../rtl/jc_biu/jc_biu_wr.v
../../../rtl/jc_biu/jc_biu_bi.v
../../../rtl/jc_biu/jc_biu_apb.v
../../../rtl/jc_biu/jc_biu_err.v
../../../rtl/jc_biu/jc_biu_hart.v
../../../rtl/jc_biu/jc_biu_rr.v
../../../rtl/jc_biu/jc_biu_cnt64.v
../../../rtl/common/jc_fifo.v
../../../rtl/include/jc_apb.vh
../../../rtl/jc_biu/jc_biu_defs.vh
../../../rtl/include/jc_params.vh
