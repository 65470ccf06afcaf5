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
    ex_pmp_i,
    ex_rdata_o,
    ex_illegal_o,
    ex_we_o,
    ex_wdata_o,
    ex_flush_o,
    ex_satp_o,
    cm_count_i,
    cm_fflags_i,
    cm_fs_dirty_i,
    wr_valid_i,
    wr_addr_i,
    wr_data_i,
    satp_wr_i,
    mret_i,
    sret_i,
    trap_i,
    trap_s_i,
    trap_intr_i,
    trap_cause_i,
    trap_epc_i,
    trap_tval_i,
    priv_o,
    mprv_o,
    mpp_o,
    sum_o,
    mxr_o,
    tvm_o,
    tw_o,
    tsr_o,
    satp_sv39_o,
    satp_asid_o,
    satp_ppn_o,
    medeleg_o,
    mideleg_o,
    fs_off_o,
    frm_o,
    fflags_o,
    frm_bad_o,
    mtvec_o,
    mepc_o,
    stvec_o,
    sepc_o,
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
  input wire [XLEN-1:0] ex_pmp_i;
  output wire [XLEN-1:0] ex_rdata_o;
  output wire ex_illegal_o;
  output wire ex_we_o;
  output wire [XLEN-1:0] ex_wdata_o;
  output wire ex_flush_o;
  output wire ex_satp_o;

  // Commit-time updates
  input wire [ROB_LANE_CNT_W-1:0] cm_count_i;
  input wire [FFLAGS_W-1:0] cm_fflags_i;
  input wire cm_fs_dirty_i;
  input wire wr_valid_i;
  input wire [CSR_W-1:0] wr_addr_i;
  input wire [XLEN-1:0] wr_data_i;
  input wire satp_wr_i;
  input wire mret_i;
  input wire sret_i;

  // Trap entry
  input wire trap_i;
  input wire trap_s_i;
  input wire trap_intr_i;
  input wire [CAUSE_W-1:0] trap_cause_i;
  input wire [XLEN-1:0] trap_epc_i;
  input wire [XLEN-1:0] trap_tval_i;

  // Privilege and translation state
  output wire [1:0] priv_o;
  output wire mprv_o;
  output wire [1:0] mpp_o;
  output wire sum_o;
  output wire mxr_o;
  output wire tvm_o;
  output wire tw_o;
  output wire tsr_o;
  output wire satp_sv39_o;
  output wire [ASID_W-1:0] satp_asid_o;
  output wire [SATP_PPN_W-1:0] satp_ppn_o;

  // State used by the commit logic
  output wire [15:0] medeleg_o;
  output wire [IRQ_BITS_W-1:0] mideleg_o;
  output wire fs_off_o;
  output wire [2:0] frm_o;
  output wire [FFLAGS_W-1:0] fflags_o;
  output wire frm_bad_o;
  output wire [XLEN-1:0] mtvec_o;
  output wire [XLEN-1:0] mepc_o;
  output wire [XLEN-1:0] stvec_o;
  output wire [XLEN-1:0] sepc_o;
  output wire irq_take_o;
  output reg [CAUSE_W-1:0] irq_cause_o;
  output wire wake_o;

  // Privilege and status
  reg [1:0] priv_q;
  reg [1:0] mpp_q;
  reg spp_q;
  reg mie_bit_q;
  reg mpie_q;
  reg sie_bit_q;
  reg spie_q;
  reg mprv_q;
  reg sum_q;
  reg mxr_q;
  reg tvm_q;
  reg tw_q;
  reg tsr_q;
  reg [1:0] fs_q;

  // Trap setup and handling
  reg [15:0] medeleg_q;
  reg [IRQ_BITS_W-1:0] mideleg_q;
  reg [IRQ_BITS_W-1:0] mie_q;
  reg [IRQ_BITS_W-1:0] mip_sw_q;
  reg [XLEN-1:0] mtvec_q;
  reg [31:0] mcounteren_q;
  reg [2:0] inhibit_q;
  reg [XLEN-1:0] mscratch_q;
  reg [XLEN-1:0] mepc_q;
  reg [XLEN-1:0] mcause_q;
  reg [XLEN-1:0] mtval_q;
  reg [XLEN-1:0] stvec_q;
  reg [31:0] scounteren_q;
  reg [XLEN-1:0] sscratch_q;
  reg [XLEN-1:0] sepc_q;
  reg [XLEN-1:0] scause_q;
  reg [XLEN-1:0] stval_q;

  // Translation
  reg satp_sv39_q;
  reg [ASID_W-1:0] satp_asid_q;
  reg [SATP_PPN_W-1:0] satp_ppn_q;

  // Counters and FP state
  reg [XLEN-1:0] mcycle_q;
  reg [XLEN-1:0] minstret_q;
  reg [FFLAGS_W-1:0] fflags_q;
  reg [2:0] frm_q;

  // Pending interrupts: lines and software bits
  wire [IRQ_BITS_W-1:0] mip_lines = {
    irq_meip_i, 1'b0, irq_seip_i, 1'b0, irq_mtip_i, 1'b0, 1'b0, 1'b0, irq_msip_i, 3'd0
  };
  wire [IRQ_BITS_W-1:0] mip = mip_lines | mip_sw_q;

  // Reads, access checks and write values of the head instruction
  jc_rob_csr_rd u_rd (
      .addr_i        (ex_addr_i),
      .funct3_i      (ex_funct3_i),
      .field_i       (ex_field_i),
      .rs1_i         (ex_rs1_i),
      .pmp_i         (ex_pmp_i),
      .hart_id_i     (hart_id_i),
      .mtime_i       (mtime_i),
      .priv_i        (priv_q),
      .mpp_i         (mpp_q),
      .spp_i         (spp_q),
      .mie_bit_i     (mie_bit_q),
      .mpie_i        (mpie_q),
      .sie_bit_i     (sie_bit_q),
      .spie_i        (spie_q),
      .mprv_i        (mprv_q),
      .sum_i         (sum_q),
      .mxr_i         (mxr_q),
      .tvm_i         (tvm_q),
      .tw_i          (tw_q),
      .tsr_i         (tsr_q),
      .fs_i          (fs_q),
      .medeleg_i     (medeleg_q),
      .mideleg_i     (mideleg_q),
      .mie_i         (mie_q),
      .mip_i         (mip),
      .mip_sw_i      (mip_sw_q),
      .mtvec_i       (mtvec_q),
      .mcounteren_i  (mcounteren_q),
      .inhibit_i     (inhibit_q),
      .mscratch_i    (mscratch_q),
      .mepc_i        (mepc_q),
      .mcause_i      (mcause_q),
      .mtval_i       (mtval_q),
      .stvec_i       (stvec_q),
      .scounteren_i  (scounteren_q),
      .sscratch_i    (sscratch_q),
      .sepc_i        (sepc_q),
      .scause_i      (scause_q),
      .stval_i       (stval_q),
      .satp_sv39_i   (satp_sv39_q),
      .satp_asid_i   (satp_asid_q),
      .satp_ppn_i    (satp_ppn_q),
      .mcycle_i      (mcycle_q),
      .minstret_i    (minstret_q),
      .fflags_i      (fflags_q),
      .frm_i         (frm_q),
      .rdata_o       (ex_rdata_o),
      .illegal_o     (ex_illegal_o),
      .we_o          (ex_we_o),
      .wdata_o       (ex_wdata_o),
      .flush_o       (ex_flush_o),
      .satp_o        (ex_satp_o)
  );

  // Commit-time writes
  wire wr_fflags = wr_valid_i && ((wr_addr_i == CSR_FFLAGS) || (wr_addr_i == CSR_FCSR));
  wire wr_frm = wr_valid_i && ((wr_addr_i == CSR_FRM) || (wr_addr_i == CSR_FCSR));
  wire wr_fp = wr_valid_i && ((wr_addr_i == CSR_FFLAGS) || (wr_addr_i == CSR_FRM) ||
                              (wr_addr_i == CSR_FCSR));
  wire wr_status = wr_valid_i && ((wr_addr_i == CSR_MSTATUS) || (wr_addr_i == CSR_SSTATUS));
  wire [FFLAGS_W-1:0] wr_fflags_value = wr_data_i[FFLAGS_W-1:0];
  wire [2:0] wr_frm_value = (wr_addr_i == CSR_FCSR) ? wr_data_i[7:5] : wr_data_i[2:0];

  // Keep MPP when a write names the reserved mode
  wire [1:0] wr_mpp = wr_data_i[MS_MPP_LSB+:2];
  wire wr_mpp_ok = (wr_mpp != PRIV_RESERVED);

  // Keep satp when a write names a translation mode that is not built
  wire [3:0] wr_satp_mode = wr_data_i[SATP_MODE_LSB+:4];
  wire wr_satp_ok = (wr_satp_mode == SATP_MODE_BARE) || (wr_satp_mode == SATP_MODE_SV39);

  // Interrupt enables writable through sie
  wire [IRQ_BITS_W-1:0] sie_mask = mideleg_q & MIE_MASK;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      priv_q <= PRIV_M;
      mpp_q <= PRIV_U;
      spp_q <= 1'b0;
      mie_bit_q <= 1'b0;
      mpie_q <= 1'b0;
      sie_bit_q <= 1'b0;
      spie_q <= 1'b0;
      mprv_q <= 1'b0;
      sum_q <= 1'b0;
      mxr_q <= 1'b0;
      tvm_q <= 1'b0;
      tw_q <= 1'b0;
      tsr_q <= 1'b0;
      fs_q <= FS_OFF;
      medeleg_q <= 16'd0;
      mideleg_q <= {IRQ_BITS_W{1'b0}};
      mie_q <= {IRQ_BITS_W{1'b0}};
      mip_sw_q <= {IRQ_BITS_W{1'b0}};
      mtvec_q <= {XLEN{1'b0}};
      mcounteren_q <= 32'd0;
      inhibit_q <= 3'd0;
      mscratch_q <= {XLEN{1'b0}};
      mepc_q <= {XLEN{1'b0}};
      mcause_q <= {XLEN{1'b0}};
      mtval_q <= {XLEN{1'b0}};
      stvec_q <= {XLEN{1'b0}};
      scounteren_q <= 32'd0;
      sscratch_q <= {XLEN{1'b0}};
      sepc_q <= {XLEN{1'b0}};
      scause_q <= {XLEN{1'b0}};
      stval_q <= {XLEN{1'b0}};
      satp_sv39_q <= 1'b0;
      satp_asid_q <= {ASID_W{1'b0}};
      satp_ppn_q <= {SATP_PPN_W{1'b0}};
      mcycle_q <= {XLEN{1'b0}};
      minstret_q <= {XLEN{1'b0}};
      fflags_q <= {FFLAGS_W{1'b0}};
      frm_q <= 3'd0;
    end else begin
      // Counters; a write wins over the increment of its cycle
      if (wr_valid_i && (wr_addr_i == CSR_MCYCLE)) begin
        mcycle_q <= wr_data_i;
      end else if (!inhibit_q[0]) begin
        mcycle_q <= mcycle_q + 1'b1;
      end
      if (wr_valid_i && (wr_addr_i == CSR_MINSTRET)) begin
        minstret_q <= wr_data_i;
      end else if (!inhibit_q[2]) begin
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
      if (wr_status) begin
        fs_q <= wr_data_i[MS_FS_LSB+:2];
      end else if (wr_fp || cm_fs_dirty_i) begin
        fs_q <= FS_DIRTY;
      end

      // Early satp write of the fence sequencer, after the hart's stores drained
      if (satp_wr_i && wr_satp_ok) begin
        satp_sv39_q <= (wr_satp_mode == SATP_MODE_SV39);
        satp_asid_q <= wr_data_i[SATP_ASID_LSB+:ASID_W];
        satp_ppn_q  <= wr_data_i[SATP_PPN_W-1:0];
      end

      // Trap entry, returns and plain writes
      if (trap_i && trap_s_i) begin
        priv_q <= PRIV_S;
        spp_q <= priv_q[0];
        spie_q <= sie_bit_q;
        sie_bit_q <= 1'b0;
        sepc_q <= trap_epc_i;
        scause_q <= {trap_intr_i, {(XLEN - 1 - CAUSE_W) {1'b0}}, trap_cause_i};
        stval_q <= trap_tval_i;
      end else if (trap_i) begin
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
        if (mpp_q != PRIV_M) begin
          mprv_q <= 1'b0;
        end
      end else if (sret_i) begin
        priv_q <= {1'b0, spp_q};
        spp_q <= 1'b0;
        sie_bit_q <= spie_q;
        spie_q <= 1'b1;
        mprv_q <= 1'b0;
      end else if (wr_valid_i) begin
        case (wr_addr_i)
          CSR_MSTATUS: begin
            sie_bit_q <= wr_data_i[MS_SIE];
            mie_bit_q <= wr_data_i[MS_MIE];
            spie_q <= wr_data_i[MS_SPIE];
            mpie_q <= wr_data_i[MS_MPIE];
            spp_q <= wr_data_i[MS_SPP];
            if (wr_mpp_ok) begin
              mpp_q <= wr_mpp;
            end
            mprv_q <= wr_data_i[MS_MPRV];
            sum_q <= wr_data_i[MS_SUM];
            mxr_q <= wr_data_i[MS_MXR];
            tvm_q <= wr_data_i[MS_TVM];
            tw_q <= wr_data_i[MS_TW];
            tsr_q <= wr_data_i[MS_TSR];
          end
          CSR_SSTATUS: begin
            sie_bit_q <= wr_data_i[MS_SIE];
            spie_q <= wr_data_i[MS_SPIE];
            spp_q <= wr_data_i[MS_SPP];
            sum_q <= wr_data_i[MS_SUM];
            mxr_q <= wr_data_i[MS_MXR];
          end
          CSR_MEDELEG: medeleg_q <= wr_data_i[15:0] & MEDELEG_MASK;
          CSR_MIDELEG: mideleg_q <= wr_data_i[IRQ_BITS_W-1:0] & MIDELEG_MASK;
          CSR_MIE: mie_q <= wr_data_i[IRQ_BITS_W-1:0] & MIE_MASK;
          CSR_SIE: mie_q <= (mie_q & ~sie_mask) | (wr_data_i[IRQ_BITS_W-1:0] & sie_mask);
          CSR_MTVEC: mtvec_q <= {wr_data_i[XLEN-1:2], 1'b0, wr_data_i[0]};
          CSR_STVEC: stvec_q <= {wr_data_i[XLEN-1:2], 1'b0, wr_data_i[0]};
          CSR_MCOUNTEREN: mcounteren_q <= wr_data_i[31:0] & COUNTEREN_MASK;
          CSR_SCOUNTEREN: scounteren_q <= wr_data_i[31:0] & COUNTEREN_MASK;
          CSR_MCOUNTINHIBIT: inhibit_q <= wr_data_i[2:0] & INHIBIT_MASK;
          CSR_MSCRATCH: mscratch_q <= wr_data_i;
          CSR_SSCRATCH: sscratch_q <= wr_data_i;
          CSR_MEPC: mepc_q <= {wr_data_i[XLEN-1:1], 1'b0};
          CSR_SEPC: sepc_q <= {wr_data_i[XLEN-1:1], 1'b0};
          CSR_MCAUSE: mcause_q <= wr_data_i;
          CSR_SCAUSE: scause_q <= wr_data_i;
          CSR_MTVAL: mtval_q <= wr_data_i;
          CSR_STVAL: stval_q <= wr_data_i;
          CSR_MIP: mip_sw_q <= wr_data_i[IRQ_BITS_W-1:0] & MIP_SW_MASK;
          CSR_SIP: begin
            if (mideleg_q[IRQ_SSI_BIT]) begin
              mip_sw_q[IRQ_SSI_BIT] <= wr_data_i[IRQ_SSI_BIT];
            end
          end
          default: ;
        endcase
      end
    end
  end

  // Machine-level interrupts first, then those delegated to S mode
  wire [IRQ_BITS_W-1:0] pending = mip & mie_q;
  wire [IRQ_BITS_W-1:0] to_m = pending & ~mideleg_q;
  wire [IRQ_BITS_W-1:0] to_s = pending & mideleg_q;
  wire m_enabled = (priv_q != PRIV_M) || mie_bit_q;
  wire s_enabled = (priv_q == PRIV_U) || ((priv_q == PRIV_S) && sie_bit_q);
  wire take_m = m_enabled && (to_m != {IRQ_BITS_W{1'b0}});
  wire take_s = s_enabled && (to_s != {IRQ_BITS_W{1'b0}});
  wire [IRQ_BITS_W-1:0] chosen = take_m ? to_m : to_s;

  // Highest priority first
  always @* begin
    if (chosen[IRQ_MEI[3:0]]) irq_cause_o = IRQ_MEI;
    else if (chosen[IRQ_MSI[3:0]]) irq_cause_o = IRQ_MSI;
    else if (chosen[IRQ_MTI[3:0]]) irq_cause_o = IRQ_MTI;
    else if (chosen[IRQ_SEI[3:0]]) irq_cause_o = IRQ_SEI;
    else if (chosen[IRQ_SSI[3:0]]) irq_cause_o = IRQ_SSI;
    else irq_cause_o = IRQ_STI;
  end

  assign irq_take_o = take_m || take_s;
  assign wake_o = (pending != {IRQ_BITS_W{1'b0}});

  assign priv_o = priv_q;
  assign mprv_o = mprv_q;
  assign mpp_o = mpp_q;
  assign sum_o = sum_q;
  assign mxr_o = mxr_q;
  assign tvm_o = tvm_q;
  assign tw_o = tw_q;
  assign tsr_o = tsr_q;
  assign satp_sv39_o = satp_sv39_q;
  assign satp_asid_o = satp_asid_q;
  assign satp_ppn_o = satp_ppn_q;
  assign medeleg_o = medeleg_q;
  assign mideleg_o = mideleg_q;
  assign fs_off_o = (fs_q == FS_OFF);
  assign frm_o = frm_q;
  assign fflags_o = fflags_q;
  assign frm_bad_o = (frm_q == 3'd5) || (frm_q == 3'd6) || (frm_q == 3'd7);
  assign mtvec_o = mtvec_q;
  assign mepc_o = mepc_q;
  assign stvec_o = stvec_q;
  assign sepc_o = sepc_q;

endmodule
