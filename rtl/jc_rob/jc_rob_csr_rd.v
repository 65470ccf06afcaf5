// CSR reads and access checks

module jc_rob_csr_rd (
    addr_i,
    funct3_i,
    field_i,
    rs1_i,
    pmp_i,
    hart_id_i,
    mtime_i,
    priv_i,
    mpp_i,
    spp_i,
    mie_bit_i,
    mpie_i,
    sie_bit_i,
    spie_i,
    mprv_i,
    sum_i,
    mxr_i,
    tvm_i,
    tw_i,
    tsr_i,
    fs_i,
    medeleg_i,
    mideleg_i,
    mie_i,
    mip_i,
    mip_sw_i,
    mtvec_i,
    mcounteren_i,
    inhibit_i,
    mscratch_i,
    mepc_i,
    mcause_i,
    mtval_i,
    stvec_i,
    scounteren_i,
    sscratch_i,
    sepc_i,
    scause_i,
    stval_i,
    satp_sv39_i,
    satp_asid_i,
    satp_ppn_i,
    mcycle_i,
    minstret_i,
    fflags_i,
    frm_i,
    rdata_o,
    illegal_o,
    we_o,
    wdata_o,
    flush_o,
    satp_o
);

  `include "jc_params.vh"
  `include "jc_isa.vh"
  `include "jc_uop.vh"
  `include "jc_rob_defs.vh"

  // CSR instruction at the head
  input wire [CSR_W-1:0] addr_i;
  input wire [2:0] funct3_i;
  input wire [4:0] field_i;
  input wire [XLEN-1:0] rs1_i;
  input wire [XLEN-1:0] pmp_i;

  // State of the hart
  input wire [XLEN-1:0] hart_id_i;
  input wire [XLEN-1:0] mtime_i;
  input wire [1:0] priv_i;
  input wire [1:0] mpp_i;
  input wire spp_i;
  input wire mie_bit_i;
  input wire mpie_i;
  input wire sie_bit_i;
  input wire spie_i;
  input wire mprv_i;
  input wire sum_i;
  input wire mxr_i;
  input wire tvm_i;
  input wire tw_i;
  input wire tsr_i;
  input wire [1:0] fs_i;
  input wire [15:0] medeleg_i;
  input wire [IRQ_BITS_W-1:0] mideleg_i;
  input wire [IRQ_BITS_W-1:0] mie_i;
  input wire [IRQ_BITS_W-1:0] mip_i;
  input wire [IRQ_BITS_W-1:0] mip_sw_i;
  input wire [XLEN-1:0] mtvec_i;
  input wire [31:0] mcounteren_i;
  input wire [2:0] inhibit_i;
  input wire [XLEN-1:0] mscratch_i;
  input wire [XLEN-1:0] mepc_i;
  input wire [XLEN-1:0] mcause_i;
  input wire [XLEN-1:0] mtval_i;
  input wire [XLEN-1:0] stvec_i;
  input wire [31:0] scounteren_i;
  input wire [XLEN-1:0] sscratch_i;
  input wire [XLEN-1:0] sepc_i;
  input wire [XLEN-1:0] scause_i;
  input wire [XLEN-1:0] stval_i;
  input wire satp_sv39_i;
  input wire [ASID_W-1:0] satp_asid_i;
  input wire [SATP_PPN_W-1:0] satp_ppn_i;
  input wire [XLEN-1:0] mcycle_i;
  input wire [XLEN-1:0] minstret_i;
  input wire [FFLAGS_W-1:0] fflags_i;
  input wire [2:0] frm_i;

  // Result
  output reg [XLEN-1:0] rdata_o;
  output wire illegal_o;
  output wire we_o;
  output reg [XLEN-1:0] wdata_o;
  output wire flush_o;
  output wire satp_o;

  // Machine status as read; sstatus shows a subset of it
  wire sd = (fs_i == FS_DIRTY);
  wire [XLEN-1:0] mstatus = {
    sd,
    27'd0,
    2'b10,
    2'b10,
    9'd0,
    tsr_i,
    tw_i,
    tvm_i,
    mxr_i,
    sum_i,
    mprv_i,
    2'd0,
    fs_i,
    mpp_i,
    2'd0,
    spp_i,
    mpie_i,
    1'b0,
    spie_i,
    1'b0,
    mie_bit_i,
    1'b0,
    sie_bit_i,
    1'b0
  };
  wire [XLEN-1:0] sstatus = {
    sd,
    29'd0,
    2'b10,
    12'd0,
    mxr_i,
    sum_i,
    3'd0,
    fs_i,
    4'd0,
    spp_i,
    2'd0,
    spie_i,
    3'd0,
    sie_bit_i,
    1'b0
  };
  wire [XLEN-1:0] satp = {
    satp_sv39_i ? SATP_MODE_SV39 : SATP_MODE_BARE, satp_asid_i, satp_ppn_i
  };

  // Decode of the instruction
  wire [XLEN-1:0] src = funct3_i[2] ? {{(XLEN - 5) {1'b0}}, field_i} : rs1_i;
  wire writes = (funct3_i[1:0] == 2'b01) || (field_i != 5'd0);
  wire fp_csr = (addr_i == CSR_FFLAGS) || (addr_i == CSR_FRM) || (addr_i == CSR_FCSR);
  wire hpm_low = (addr_i[CSR_RANGE_LSB-1:0] >= 5'd3);
  wire counter = (addr_i[CSR_W-1:CSR_RANGE_LSB] == CSR_HPM_BASE[CSR_W-1:CSR_RANGE_LSB]);
  wire mhpm = (addr_i[CSR_W-1:CSR_RANGE_LSB] == CSR_MHPM_BASE[CSR_W-1:CSR_RANGE_LSB]) && hpm_low;
  wire mhpmev = (addr_i[CSR_W-1:CSR_RANGE_LSB] == CSR_MHPMEV_BASE[CSR_W-1:CSR_RANGE_LSB]) &&
      hpm_low;
  wire pmp_cfg = (addr_i >= CSR_PMPCFG0) && (addr_i <= CSR_PMPCFG15) && !addr_i[0];
  wire pmp_addr = (addr_i >= CSR_PMPADDR0) && (addr_i <= CSR_PMPADDR63);
  wire pmp = pmp_cfg || pmp_addr;

  // Only pmpcfg0, pmpcfg2 and pmpaddr0 to 15 hold entries; the others read zero
  wire pmp_kept = (addr_i == CSR_PMPCFG0) || (addr_i == CSR_PMPCFG2) ||
      ((addr_i >= CSR_PMPADDR0) && (addr_i <= CSR_PMPADDR15));

  // Read value, and the value a set or clear starts from
  reg exists;
  reg [XLEN-1:0] base;
  always @* begin
    exists  = 1'b1;
    rdata_o = {XLEN{1'b0}};
    case (addr_i)
      CSR_FFLAGS: rdata_o = {{(XLEN - FFLAGS_W) {1'b0}}, fflags_i};
      CSR_FRM: rdata_o = {{(XLEN - 3) {1'b0}}, frm_i};
      CSR_FCSR: rdata_o = {{(XLEN - 8) {1'b0}}, frm_i, fflags_i};
      CSR_CYCLE, CSR_MCYCLE: rdata_o = mcycle_i;
      CSR_TIME: rdata_o = mtime_i;
      CSR_INSTRET, CSR_MINSTRET: rdata_o = minstret_i;
      CSR_SSTATUS: rdata_o = sstatus;
      CSR_SIE: rdata_o = {{(XLEN - IRQ_BITS_W) {1'b0}}, mie_i & mideleg_i};
      CSR_STVEC: rdata_o = stvec_i;
      CSR_SCOUNTEREN: rdata_o = {32'd0, scounteren_i};
      CSR_SSCRATCH: rdata_o = sscratch_i;
      CSR_SEPC: rdata_o = sepc_i;
      CSR_SCAUSE: rdata_o = scause_i;
      CSR_STVAL: rdata_o = stval_i;
      CSR_SIP: rdata_o = {{(XLEN - IRQ_BITS_W) {1'b0}}, mip_i & mideleg_i};
      CSR_SATP: rdata_o = satp;
      CSR_MSTATUS: rdata_o = mstatus;
      CSR_MISA: rdata_o = MISA_VALUE;
      CSR_MEDELEG: rdata_o = {{(XLEN - 16) {1'b0}}, medeleg_i};
      CSR_MIDELEG: rdata_o = {{(XLEN - IRQ_BITS_W) {1'b0}}, mideleg_i};
      CSR_MIE: rdata_o = {{(XLEN - IRQ_BITS_W) {1'b0}}, mie_i};
      CSR_MTVEC: rdata_o = mtvec_i;
      CSR_MCOUNTEREN: rdata_o = {32'd0, mcounteren_i};
      CSR_MSCRATCH: rdata_o = mscratch_i;
      CSR_MEPC: rdata_o = mepc_i;
      CSR_MCAUSE: rdata_o = mcause_i;
      CSR_MTVAL: rdata_o = mtval_i;
      CSR_MIP: rdata_o = {{(XLEN - IRQ_BITS_W) {1'b0}}, mip_i};
      CSR_MVENDORID, CSR_MARCHID, CSR_MIMPID: rdata_o = {XLEN{1'b0}};
      CSR_MHARTID: rdata_o = hart_id_i;
      CSR_MCOUNTINHIBIT: rdata_o = {{(XLEN - 3) {1'b0}}, inhibit_i};
      CSR_MENVCFG, CSR_SENVCFG, CSR_MCONFIGPTR: rdata_o = {XLEN{1'b0}};
      default: begin
        exists  = mhpm || mhpmev || pmp;
        rdata_o = pmp_kept ? pmp_i : {XLEN{1'b0}};
      end
    endcase
    if (addr_i == CSR_MIP) begin
      base = {{(XLEN - IRQ_BITS_W) {1'b0}}, mip_sw_i};
    end else if (addr_i == CSR_SIP) begin
      base = {{(XLEN - IRQ_BITS_W) {1'b0}}, mip_sw_i & mideleg_i};
    end else begin
      base = rdata_o;
    end
    case (funct3_i[1:0])
      2'b10:   wdata_o = base | src;
      2'b11:   wdata_o = base & ~src;
      default: wdata_o = src;
    endcase
  end

  // Counters below M mode need their mcounteren bit, and in U mode their scounteren bit
  wire counter_en = (priv_i == PRIV_M) ||
      (mcounteren_i[addr_i[CSR_RANGE_LSB-1:0]] &&
       ((priv_i == PRIV_S) || scounteren_i[addr_i[CSR_RANGE_LSB-1:0]]));

  wire legal = exists && (addr_i[9:8] <= priv_i) && !(writes && (addr_i[11:10] == 2'b11)) &&
      !(fp_csr && (fs_i == FS_OFF)) && !(counter && !counter_en) &&
      !((addr_i == CSR_SATP) && (priv_i == PRIV_S) && tvm_i);

  assign illegal_o = !legal;
  assign we_o = legal && writes;
  assign satp_o = (addr_i == CSR_SATP);
  assign flush_o = (addr_i == CSR_MSTATUS) || (addr_i == CSR_SSTATUS) || (addr_i == CSR_FRM) ||
      (addr_i == CSR_FCSR) || (addr_i == CSR_SATP) || pmp;

endmodule
