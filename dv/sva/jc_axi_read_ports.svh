// AXI read channels at the ports of jc_core

`ifndef JC_AXI_READ_PORTS_SVH
`define JC_AXI_READ_PORTS_SVH

// Declare the read channels as inputs of a checker or of jc_open_read_tracker
`define JC_AXI_READ_INPUTS \
    input logic axi_arvalid_i, \
    input logic axi_arready_i, \
    input logic [3:0] axi_arid_i, \
    input logic [39:0] axi_araddr_i, \
    input logic [3:0] axi_arcache_i, \
    input logic [2:0] axi_arprot_i, \
    input logic axi_rvalid_i, \
    input logic axi_rready_i, \
    input logic axi_rlast_i, \
    input logic [3:0] axi_rid_i

// Connect them to the ports in a bind inside jc_core
`define JC_AXI_READ_BIND \
    .axi_arvalid_i(axi_arvalid_o), \
    .axi_arready_i(axi_arready_i), \
    .axi_arid_i(axi_arid_o), \
    .axi_araddr_i(axi_araddr_o[39:0]), \
    .axi_arcache_i(axi_arcache_o), \
    .axi_arprot_i(axi_arprot_o), \
    .axi_rvalid_i(axi_rvalid_i), \
    .axi_rready_i(axi_rready_o), \
    .axi_rlast_i(axi_rlast_i), \
    .axi_rid_i(axi_rid_i)

`endif
