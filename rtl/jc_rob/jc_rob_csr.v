// CSRs and privilege of one hart

module jc_rob_csr (
    clk_i,
    rst_ni,
    hart_id_i,
    mtime_i,
    irq_meip_i,
    irq_mtip_i,
    irq_msip_i,
    irq_seip_i,
    ex_addr_i,
    ex_funct3_i,
    ex_field_i,
    ex_rs1_i,
    ex_rdata_o,
    ex_illegal_o,
    ex_we_o,
    ex_wdata_o,
    ex_flush_o,
    cm_count_i,
    cm_fflags_i,
    cm_fs_dirty_i,
    wr_valid_i,
    wr_addr_i,
    wr_data_i,
    mret_i,
    trap_i,
    trap_intr_i,
    trap_cause_i,
    trap_epc_i,
    trap_tval_i,
    priv_o,
    mpp_o,
    fs_off_o,
    frm_o,
    frm_bad_o,
    mtvec_o,
    mepc_o,
    irq_take_o,
    irq_cause_o,
    wake_o
);

  `include "jc_params.vh"
  `include "jc_isa.vh"
  `include "jc_uop.vh"
  `include "jc_rob_defs.vh"

  input wire clk_i;
  input wire rst_ni;
  input wire [XLEN-1:0] hart_id_i;
  input wire [XLEN-1:0] mtime_i;

  // Registered interrupt lines
  input wire irq_meip_i;
  input wire irq_mtip_i;
  input wire irq_msip_i;
  input wire irq_seip_i;

  // CSR instruction at the head
  input wire [CSR_W-1:0] ex_addr_i;
  input wire [2:0] ex_funct3_i;
  input wire [4:0] ex_field_i;
  input wire [XLEN-1:0] ex_rs1_i;
  output reg [XLEN-1:0] ex_rdata_o;
  output wire ex_illegal_o;
  output wire ex_we_o;
  output reg [XLEN-1:0] ex_wdata_o;
  output wire ex_flush_o;

  // Commit-time updates
  input wire [ROB_LANE_CNT_W-1:0] cm_count_i;
  input wire [FFLAGS_W-1:0] cm_fflags_i;
  input wire cm_fs_dirty_i;
  input wire wr_valid_i;
  input wire [CSR_W-1:0] wr_addr_i;
  input wire [XLEN-1:0] wr_data_i;
  input wire mret_i;

  // Trap entry
  input wire trap_i;
  input wire trap_intr_i;
  input wire [CAUSE_W-1:0] trap_cause_i;
  input wire [XLEN-1:0] trap_epc_i;
  input wire [XLEN-1:0] trap_tval_i;

  // State used by the commit logic
  output wire [1:0] priv_o;
  output wire [1:0] mpp_o;
  output wire fs_off_o;
  output wire [2:0] frm_o;
  output wire frm_bad_o;
  output wire [XLEN-1:0] mtvec_o;
  output wire [XLEN-1:0] mepc_o;
  output wire irq_take_o;
  output reg [CAUSE_W-1:0] irq_cause_o;
  output wire wake_o;

  reg [1:0] priv_q;
  reg [1:0] mpp_q;
  reg mie_bit_q;
  reg mpie_q;
  reg [1:0] fs_q;
  reg [15:0] medeleg_q;
  reg [IRQ_BITS_W-1:0] mideleg_q;
  reg [IRQ_BITS_W-1:0] mie_q;
  reg [IRQ_BITS_W-1:0] mip_sw_q;
  reg [XLEN-1:0] mtvec_q;
  reg [31:0] mcounteren_q;
  reg [XLEN-1:0] mscratch_q;
  reg [XLEN-1:0] mepc_q;
  reg [XLEN-1:0] mcause_q;
  reg [XLEN-1:0] mtval_q;
  reg [XLEN-1:0] mcycle_q;
  reg [XLEN-1:0] minstret_q;
  reg [FFLAGS_W-1:0] fflags_q;
  reg [2:0] frm_q;

  // Machine status as read
  wire [XLEN-1:0] mstatus = {
    (fs_q == FS_DIRTY),
    27'd0,
    2'b10,
    2'b10,
    17'd0,
    fs_q,
    mpp_q,
    3'd0,
    mpie_q,
    3'd0,
    mie_bit_q,
    3'd0
  };

  // Pending interrupts: lines and software bits
  wire [IRQ_BITS_W-1:0] mip_lines = {
    irq_meip_i, 1'b0, irq_seip_i, 1'b0, irq_mtip_i, 1'b0, 1'b0, 1'b0, irq_msip_i, 3'd0
  };
  wire [IRQ_BITS_W-1:0] mip = mip_lines | mip_sw_q;

  // Decode of the instruction at the head
  wire [CSR_W-1:0] addr = ex_addr_i;
  wire [2:0] funct3 = ex_funct3_i;
  wire [4:0] src_field = ex_field_i;
  wire [XLEN-1:0] src = funct3[2] ? {{(XLEN - 5) {1'b0}}, src_field} : ex_rs1_i;
  wire writes = (funct3[1:0] == 2'b01) || (src_field != 5'd0);
  wire fp_csr = (addr == CSR_FFLAGS) || (addr == CSR_FRM) || (addr == CSR_FCSR);
  wire hpm_low = (addr[CSR_RANGE_LSB-1:0] >= 5'd3);
  wire hpm = (addr[CSR_W-1:CSR_RANGE_LSB] == CSR_HPM_BASE[CSR_W-1:CSR_RANGE_LSB]) && hpm_low;
  wire mhpm = (addr[CSR_W-1:CSR_RANGE_LSB] == CSR_MHPM_BASE[CSR_W-1:CSR_RANGE_LSB]) && hpm_low;
  wire mhpmev = (addr[CSR_W-1:CSR_RANGE_LSB] == CSR_MHPMEV_BASE[CSR_W-1:CSR_RANGE_LSB]) && hpm_low;

  // Read value, and the value a set or clear starts from
  reg exists;
  reg [XLEN-1:0] base;
  always @* begin
    exists = 1'b1;
    ex_rdata_o = {XLEN{1'b0}};
    case (addr)
      CSR_FFLAGS: ex_rdata_o = {{(XLEN - FFLAGS_W) {1'b0}}, fflags_q};
      CSR_FRM: ex_rdata_o = {{(XLEN - 3) {1'b0}}, frm_q};
      CSR_FCSR: ex_rdata_o = {{(XLEN - 8) {1'b0}}, frm_q, fflags_q};
      CSR_CYCLE, CSR_MCYCLE: ex_rdata_o = mcycle_q;
      CSR_TIME: ex_rdata_o = mtime_i;
      CSR_INSTRET, CSR_MINSTRET: ex_rdata_o = minstret_q;
      CSR_MSTATUS: ex_rdata_o = mstatus;
      CSR_MISA: ex_rdata_o = MISA_VALUE;
      CSR_MEDELEG: ex_rdata_o = {{(XLEN - 16) {1'b0}}, medeleg_q};
      CSR_MIDELEG: ex_rdata_o = {{(XLEN - IRQ_BITS_W) {1'b0}}, mideleg_q};
      CSR_MIE: ex_rdata_o = {{(XLEN - IRQ_BITS_W) {1'b0}}, mie_q};
      CSR_MTVEC: ex_rdata_o = mtvec_q;
      CSR_MCOUNTEREN: ex_rdata_o = {32'd0, mcounteren_q};
      CSR_MSCRATCH: ex_rdata_o = mscratch_q;
      CSR_MEPC: ex_rdata_o = mepc_q;
      CSR_MCAUSE: ex_rdata_o = mcause_q;
      CSR_MTVAL: ex_rdata_o = mtval_q;
      CSR_MIP: ex_rdata_o = {{(XLEN - IRQ_BITS_W) {1'b0}}, mip};
      CSR_MVENDORID, CSR_MARCHID, CSR_MIMPID: ex_rdata_o = {XLEN{1'b0}};
      CSR_MHARTID: ex_rdata_o = hart_id_i;
      default: exists = hpm || mhpm || mhpmev;
    endcase
    base = (addr == CSR_MIP) ? {{(XLEN - IRQ_BITS_W) {1'b0}}, mip_sw_q} : ex_rdata_o;
    case (funct3[1:0])
      2'b10:   ex_wdata_o = base | src;
      2'b11:   ex_wdata_o = base & ~src;
      default: ex_wdata_o = src;
    endcase
  end

  wire legal = exists && (addr[9:8] <= priv_q) && !(writes && (addr[11:10] == 2'b11)) &&
      !(fp_csr && (fs_q == FS_OFF));

  assign ex_illegal_o = !legal;
  assign ex_we_o = legal && writes;
  assign ex_flush_o = (addr == CSR_MSTATUS) || (addr == CSR_FRM) || (addr == CSR_FCSR);

  // Commit-time writes
  wire wr_fflags = wr_valid_i && ((wr_addr_i == CSR_FFLAGS) || (wr_addr_i == CSR_FCSR));
  wire wr_frm = wr_valid_i && ((wr_addr_i == CSR_FRM) || (wr_addr_i == CSR_FCSR));
  wire wr_fp = wr_valid_i && ((wr_addr_i == CSR_FFLAGS) || (wr_addr_i == CSR_FRM) ||
                              (wr_addr_i == CSR_FCSR));
  wire wr_mstatus = wr_valid_i && (wr_addr_i == CSR_MSTATUS);
  wire [FFLAGS_W-1:0] wr_fflags_value = wr_data_i[FFLAGS_W-1:0];
  wire [2:0] wr_frm_value = (wr_addr_i == CSR_FCSR) ? wr_data_i[7:5] : wr_data_i[2:0];

  // Keep MPP when a write names the reserved mode
  wire [1:0] wr_mpp = wr_data_i[MS_MPP_LSB+:2];
  wire wr_mpp_ok = (wr_mpp != PRIV_RESERVED);

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      priv_q <= PRIV_M;
      mpp_q <= PRIV_U;
      mie_bit_q <= 1'b0;
      mpie_q <= 1'b0;
      fs_q <= FS_OFF;
      medeleg_q <= 16'd0;
      mideleg_q <= {IRQ_BITS_W{1'b0}};
      mie_q <= {IRQ_BITS_W{1'b0}};
      mip_sw_q <= {IRQ_BITS_W{1'b0}};
      mtvec_q <= {XLEN{1'b0}};
      mcounteren_q <= 32'd0;
      mscratch_q <= {XLEN{1'b0}};
      mepc_q <= {XLEN{1'b0}};
      mcause_q <= {XLEN{1'b0}};
      mtval_q <= {XLEN{1'b0}};
      mcycle_q <= {XLEN{1'b0}};
      minstret_q <= {XLEN{1'b0}};
      fflags_q <= {FFLAGS_W{1'b0}};
      frm_q <= 3'd0;
    end else begin
      // Counters; a write wins over the increment of its cycle
      if (wr_valid_i && (wr_addr_i == CSR_MCYCLE)) begin
        mcycle_q <= wr_data_i;
      end else begin
        mcycle_q <= mcycle_q + 1'b1;
      end
      if (wr_valid_i && (wr_addr_i == CSR_MINSTRET)) begin
        minstret_q <= wr_data_i;
      end else begin
        minstret_q <= minstret_q + {{(XLEN - ROB_LANE_CNT_W) {1'b0}}, cm_count_i};
      end

      // FP state
      if (wr_fflags) begin
        fflags_q <= wr_fflags_value;
      end else begin
        fflags_q <= fflags_q | cm_fflags_i;
      end
      if (wr_frm) begin
        frm_q <= wr_frm_value;
      end
      if (wr_mstatus) begin
        fs_q <= wr_data_i[MS_FS_LSB+:2];
      end else if (wr_fp || cm_fs_dirty_i) begin
        fs_q <= FS_DIRTY;
      end

      // Trap entry, return and plain writes
      if (trap_i) begin
        priv_q <= PRIV_M;
        mpp_q <= priv_q;
        mpie_q <= mie_bit_q;
        mie_bit_q <= 1'b0;
        mepc_q <= trap_epc_i;
        mcause_q <= {trap_intr_i, {(XLEN - 1 - CAUSE_W) {1'b0}}, trap_cause_i};
        mtval_q <= trap_tval_i;
      end else if (mret_i) begin
        priv_q <= mpp_q;
        mpp_q <= PRIV_U;
        mie_bit_q <= mpie_q;
        mpie_q <= 1'b1;
      end else if (wr_valid_i) begin
        case (wr_addr_i)
          CSR_MSTATUS: begin
            mie_bit_q <= wr_data_i[MS_MIE];
            mpie_q <= wr_data_i[MS_MPIE];
            if (wr_mpp_ok) begin
              mpp_q <= wr_mpp;
            end
          end
          CSR_MEDELEG: medeleg_q <= wr_data_i[15:0] & MEDELEG_MASK;
          CSR_MIDELEG: mideleg_q <= wr_data_i[IRQ_BITS_W-1:0] & MIDELEG_MASK;
          CSR_MIE: mie_q <= wr_data_i[IRQ_BITS_W-1:0] & MIE_MASK;
          CSR_MTVEC: mtvec_q <= {wr_data_i[XLEN-1:2], 1'b0, wr_data_i[0]};
          CSR_MCOUNTEREN: mcounteren_q <= wr_data_i[31:0];
          CSR_MSCRATCH: mscratch_q <= wr_data_i;
          CSR_MEPC: mepc_q <= {wr_data_i[XLEN-1:1], 1'b0};
          CSR_MCAUSE: mcause_q <= wr_data_i;
          CSR_MTVAL: mtval_q <= wr_data_i;
          CSR_MIP: mip_sw_q <= wr_data_i[IRQ_BITS_W-1:0] & MIP_SW_MASK;
          default: ;
        endcase
      end
    end
  end

  // Interrupts taken in machine mode, highest priority first
  wire [IRQ_BITS_W-1:0] pending = mip & mie_q;
  wire [IRQ_BITS_W-1:0] to_m = pending & ~mideleg_q;
  wire m_enabled = (priv_q != PRIV_M) || mie_bit_q;
  always @* begin
    if (to_m[IRQ_MEI[3:0]]) irq_cause_o = IRQ_MEI;
    else if (to_m[IRQ_MSI[3:0]]) irq_cause_o = IRQ_MSI;
    else if (to_m[IRQ_MTI[3:0]]) irq_cause_o = IRQ_MTI;
    else if (to_m[IRQ_SEI[3:0]]) irq_cause_o = IRQ_SEI;
    else if (to_m[IRQ_SSI[3:0]]) irq_cause_o = IRQ_SSI;
    else irq_cause_o = IRQ_STI;
  end

  assign irq_take_o = m_enabled && (to_m != {IRQ_BITS_W{1'b0}});
  assign wake_o = (pending != {IRQ_BITS_W{1'b0}});
  assign priv_o = priv_q;
  assign mpp_o = mpp_q;
  assign fs_off_o = (fs_q == FS_OFF);
  assign frm_o = frm_q;
  assign frm_bad_o = (frm_q == 3'd5) || (frm_q == 3'd6) || (frm_q == 3'd7);
  assign mtvec_o = mtvec_q;
  assign mepc_o = mepc_q;

endmodule
