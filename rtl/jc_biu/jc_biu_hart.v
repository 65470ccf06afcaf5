// Per-hart control registers and counters

module jc_biu_hart #(
    parameter NUM_HARTS = 2
) (
    clk_i,
    rst_ni,
    ofs_i,
    we_i,
    wdata_i,
    stage_i,
    mapped_o,
    cnt_lo_o,
    rdata_o,
    cnt_hi_o,
    cnt_hi_sel_o,
    ra_active_i,
    evt_instret_i,
    evt_ra_entered_i,
    evt_ra_flt_short_i,
    evt_ra_flt_overlap_i,
    evt_ra_flt_useless_i,
    evt_pf_issued_i,
    evt_pf_dropped_i,
    ra_en_o,
    ra_short_en_o,
    ra_overlap_en_o,
    ra_useless_en_o,
    ra_threshold_o,
    ra_short_limit_o,
    cap_rob_o,
    cap_lq_o,
    cap_sq_o,
    cap_snap_o,
    cap_iq_a_o,
    cap_iq_b_o,
    cap_iq_mem_o,
    cap_iq_fp_o,
    cap_commit_o
);

  `include "jc_params.vh"
  `include "jc_apb.vh"
  `include "jc_biu_defs.vh"

  localparam CNT_N = 9;
  localparam CNT_INC_W = BIU_INSTRET_W;
  localparam OFS_W = 8;

  input wire clk_i;
  input wire rst_ni;

  // Register access within the hart block
  input wire [OFS_W-1:0] ofs_i;
  input wire we_i;
  input wire [APB_DATA_W-1:0] wdata_i;
  input wire [APB_DATA_W-1:0] stage_i;
  output wire mapped_o;
  output wire cnt_lo_o;
  output wire [APB_DATA_W-1:0] rdata_o;
  output wire [APB_DATA_W-1:0] cnt_hi_o;
  output wire cnt_hi_sel_o;

  // Events of the hart
  input wire ra_active_i;
  input wire [BIU_INSTRET_W-1:0] evt_instret_i;
  input wire evt_ra_entered_i;
  input wire evt_ra_flt_short_i;
  input wire evt_ra_flt_overlap_i;
  input wire evt_ra_flt_useless_i;
  input wire [BIU_PF_CNT_W-1:0] evt_pf_issued_i;
  input wire [BIU_PF_CNT_W-1:0] evt_pf_dropped_i;

  // Control fields
  output wire ra_en_o;
  output wire ra_short_en_o;
  output wire ra_overlap_en_o;
  output wire ra_useless_en_o;
  output wire [APB_RA_LIMIT_W-1:0] ra_threshold_o;
  output wire [APB_RA_LIMIT_W-1:0] ra_short_limit_o;
  output wire [APB_CAP_A_ROB_W-1:0] cap_rob_o;
  output wire [APB_CAP_A_LQ_W-1:0] cap_lq_o;
  output wire [APB_CAP_A_SQ_W-1:0] cap_sq_o;
  output wire [APB_CAP_A_SNAP_W-1:0] cap_snap_o;
  output wire [APB_CAP_B_IQ_W-1:0] cap_iq_a_o;
  output wire [APB_CAP_B_IQ_W-1:0] cap_iq_b_o;
  output wire [APB_CAP_B_IQ_W-1:0] cap_iq_mem_o;
  output wire [APB_CAP_B_IQ_W-1:0] cap_iq_fp_o;
  output wire [APB_CAP_C_COMMIT_W-1:0] cap_commit_o;

  localparam ST1 = (NUM_HARTS == 1);
  localparam [APB_DATA_W-1:0] CAP_A_RST = ST1 ? APB_CAP_A_RST_ST1 : APB_CAP_A_RST_SMT2;
  localparam [APB_DATA_W-1:0] CAP_B_RST = ST1 ? APB_CAP_B_RST_ST1 : APB_CAP_B_RST_SMT2;
  localparam [APB_DATA_W-1:0] CAP_C_RST = ST1 ? APB_CAP_C_RST_ST1 : APB_CAP_C_RST_SMT2;

  // Counter offsets in map order
  function [OFS_W-1:0] cnt_lo_ofs;
    input integer index;
    begin
      case (index)
        0: cnt_lo_ofs = APB_CYCLE_LO_OFS[OFS_W-1:0];
        1: cnt_lo_ofs = APB_INSTRET_LO_OFS[OFS_W-1:0];
        2: cnt_lo_ofs = APB_RA_ENTERED_LO_OFS[OFS_W-1:0];
        3: cnt_lo_ofs = APB_RA_FLT_SHORT_LO_OFS[OFS_W-1:0];
        4: cnt_lo_ofs = APB_RA_FLT_OVERLAP_LO_OFS[OFS_W-1:0];
        5: cnt_lo_ofs = APB_RA_FLT_USELESS_LO_OFS[OFS_W-1:0];
        6: cnt_lo_ofs = APB_RA_CYCLES_LO_OFS[OFS_W-1:0];
        7: cnt_lo_ofs = APB_PF_ISSUED_LO_OFS[OFS_W-1:0];
        default: cnt_lo_ofs = APB_PF_DROPPED_LO_OFS[OFS_W-1:0];
      endcase
    end
  endfunction

  function [OFS_W-1:0] cnt_hi_ofs;
    input integer index;
    begin
      case (index)
        0: cnt_hi_ofs = APB_CYCLE_HI_OFS[OFS_W-1:0];
        1: cnt_hi_ofs = APB_INSTRET_HI_OFS[OFS_W-1:0];
        2: cnt_hi_ofs = APB_RA_ENTERED_HI_OFS[OFS_W-1:0];
        3: cnt_hi_ofs = APB_RA_FLT_SHORT_HI_OFS[OFS_W-1:0];
        4: cnt_hi_ofs = APB_RA_FLT_OVERLAP_HI_OFS[OFS_W-1:0];
        5: cnt_hi_ofs = APB_RA_FLT_USELESS_HI_OFS[OFS_W-1:0];
        6: cnt_hi_ofs = APB_RA_CYCLES_HI_OFS[OFS_W-1:0];
        7: cnt_hi_ofs = APB_PF_ISSUED_HI_OFS[OFS_W-1:0];
        default: cnt_hi_ofs = APB_PF_DROPPED_HI_OFS[OFS_W-1:0];
      endcase
    end
  endfunction

  // A cap of zero or above the structure acts as the whole structure
  function [5:0] cap_eff6;
    input [5:0] value;
    input [5:0] size;
    begin
      cap_eff6 = ((value == 6'd0) || (value > size)) ? size : value;
    end
  endfunction

  function [4:0] cap_eff5;
    input [4:0] value;
    input [4:0] size;
    begin
      cap_eff5 = ((value == 5'd0) || (value > size)) ? size : value;
    end
  endfunction

  function [2:0] cap_eff3;
    input [2:0] value;
    input [2:0] size;
    begin
      cap_eff3 = ((value == 3'd0) || (value > size)) ? size : value;
    end
  endfunction

  localparam [5:0] ROB_SIZE = ROB_ROWS;
  localparam [5:0] LQ_SIZE = LQ_N;
  localparam [4:0] SQ_SIZE = SQ_N;
  localparam [4:0] SNAP_SIZE = BR_SNAP_N;
  localparam [4:0] IQ_INT_SIZE = IQ_INT_N;
  localparam [4:0] IQ_MEM_SIZE = IQ_MEM_N;
  localparam [4:0] IQ_FP_SIZE = IQ_FP_N;
  localparam [2:0] COMMIT_SIZE = COMMIT_W;

  // Register selects
  wire sel_ra_ctrl = (ofs_i == APB_RA_CTRL_OFS[OFS_W-1:0]);
  wire sel_ra_entry = (ofs_i == APB_RA_ENTRY_OFS[OFS_W-1:0]);
  wire sel_ra_short = (ofs_i == APB_RA_SHORT_OFS[OFS_W-1:0]);
  wire sel_cap_a = (ofs_i == APB_CAP_A_OFS[OFS_W-1:0]);
  wire sel_cap_b = (ofs_i == APB_CAP_B_OFS[OFS_W-1:0]);
  wire sel_cap_c = (ofs_i == APB_CAP_C_OFS[OFS_W-1:0]);

  reg [APB_DATA_W-1:0] ra_ctrl_q;
  reg [APB_DATA_W-1:0] ra_entry_q;
  reg [APB_DATA_W-1:0] ra_short_q;
  reg [APB_DATA_W-1:0] cap_a_q;
  reg [APB_DATA_W-1:0] cap_b_q;
  reg [APB_DATA_W-1:0] cap_c_q;

  // Caps as the units use them, updated at the same edge
  reg [APB_CAP_A_ROB_W-1:0] rob_eff_q;
  reg [APB_CAP_A_LQ_W-1:0] lq_eff_q;
  reg [APB_CAP_A_SQ_W-1:0] sq_eff_q;
  reg [APB_CAP_A_SNAP_W-1:0] snap_eff_q;
  reg [APB_CAP_B_IQ_W-1:0] iq_a_eff_q;
  reg [APB_CAP_B_IQ_W-1:0] iq_b_eff_q;
  reg [APB_CAP_B_IQ_W-1:0] iq_mem_eff_q;
  reg [APB_CAP_B_IQ_W-1:0] iq_fp_eff_q;
  reg [APB_CAP_C_COMMIT_W-1:0] commit_eff_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ra_ctrl_q    <= APB_RA_CTRL_RST;
      ra_entry_q   <= APB_RA_ENTRY_RST;
      ra_short_q   <= APB_RA_SHORT_RST;
      cap_a_q      <= CAP_A_RST;
      cap_b_q      <= CAP_B_RST;
      cap_c_q      <= CAP_C_RST;
      rob_eff_q    <= cap_eff6(CAP_A_RST[APB_CAP_A_ROB_LSB+:6], ROB_SIZE);
      lq_eff_q     <= cap_eff6(CAP_A_RST[APB_CAP_A_LQ_LSB+:6], LQ_SIZE);
      sq_eff_q     <= cap_eff5(CAP_A_RST[APB_CAP_A_SQ_LSB+:5], SQ_SIZE);
      snap_eff_q   <= cap_eff5(CAP_A_RST[APB_CAP_A_SNAP_LSB+:5], SNAP_SIZE);
      iq_a_eff_q   <= cap_eff5(CAP_B_RST[APB_CAP_B_IQ_A_LSB+:5], IQ_INT_SIZE);
      iq_b_eff_q   <= cap_eff5(CAP_B_RST[APB_CAP_B_IQ_B_LSB+:5], IQ_INT_SIZE);
      iq_mem_eff_q <= cap_eff5(CAP_B_RST[APB_CAP_B_IQ_MEM_LSB+:5], IQ_MEM_SIZE);
      iq_fp_eff_q  <= cap_eff5(CAP_B_RST[APB_CAP_B_IQ_FP_LSB+:5], IQ_FP_SIZE);
      commit_eff_q <= cap_eff3(CAP_C_RST[APB_CAP_C_COMMIT_LSB+:3], COMMIT_SIZE);
    end else if (we_i) begin
      if (sel_ra_ctrl) begin
        ra_ctrl_q <= wdata_i & APB_RA_CTRL_WMASK;
      end
      if (sel_ra_entry) begin
        ra_entry_q <= wdata_i & APB_RA_ENTRY_WMASK;
      end
      if (sel_ra_short) begin
        ra_short_q <= wdata_i & APB_RA_SHORT_WMASK;
      end
      if (sel_cap_a) begin
        cap_a_q    <= wdata_i & APB_CAP_A_WMASK;
        rob_eff_q  <= cap_eff6(wdata_i[APB_CAP_A_ROB_LSB+:6], ROB_SIZE);
        lq_eff_q   <= cap_eff6(wdata_i[APB_CAP_A_LQ_LSB+:6], LQ_SIZE);
        sq_eff_q   <= cap_eff5(wdata_i[APB_CAP_A_SQ_LSB+:5], SQ_SIZE);
        snap_eff_q <= cap_eff5(wdata_i[APB_CAP_A_SNAP_LSB+:5], SNAP_SIZE);
      end
      if (sel_cap_b) begin
        cap_b_q      <= wdata_i & APB_CAP_B_WMASK;
        iq_a_eff_q   <= cap_eff5(wdata_i[APB_CAP_B_IQ_A_LSB+:5], IQ_INT_SIZE);
        iq_b_eff_q   <= cap_eff5(wdata_i[APB_CAP_B_IQ_B_LSB+:5], IQ_INT_SIZE);
        iq_mem_eff_q <= cap_eff5(wdata_i[APB_CAP_B_IQ_MEM_LSB+:5], IQ_MEM_SIZE);
        iq_fp_eff_q  <= cap_eff5(wdata_i[APB_CAP_B_IQ_FP_LSB+:5], IQ_FP_SIZE);
      end
      if (sel_cap_c) begin
        cap_c_q      <= wdata_i & APB_CAP_C_WMASK;
        commit_eff_q <= cap_eff3(wdata_i[APB_CAP_C_COMMIT_LSB+:3], COMMIT_SIZE);
      end
    end
  end

  // Event counts, registered once
  reg [CNT_N*CNT_INC_W-1:0] inc_q;
  wire [CNT_N*CNT_INC_W-1:0] inc_d = {
    {1'b0, evt_pf_dropped_i},
    {1'b0, evt_pf_issued_i},
    {2'b00, ra_active_i},
    {2'b00, evt_ra_flt_useless_i},
    {2'b00, evt_ra_flt_overlap_i},
    {2'b00, evt_ra_flt_short_i},
    {2'b00, evt_ra_entered_i},
    evt_instret_i,
    3'd1
  };

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inc_q <= {(CNT_N * CNT_INC_W) {1'b0}};
    end else begin
      inc_q <= inc_d;
    end
  end

  // Counters
  wire [CNT_N*64-1:0] cnt_value;
  reg [APB_DATA_W-1:0] cnt_rdata;
  reg [APB_DATA_W-1:0] cnt_hi;
  reg cnt_lo_hit;
  reg cnt_hi_hit;
  integer c;

  genvar g;
  generate
    for (g = 0; g < CNT_N; g = g + 1) begin : g_cnt
      wire load = we_i && (ofs_i == cnt_lo_ofs(g));

      jc_biu_cnt64 #(
          .INC_W(CNT_INC_W)
      ) u_cnt (
          .clk_i       (clk_i),
          .rst_ni      (rst_ni),
          .inc_i       (inc_q[g*CNT_INC_W+:CNT_INC_W]),
          .load_i      (load),
          .load_value_i({stage_i, wdata_i}),
          .value_o     (cnt_value[g*64+:64])
      );
    end
  endgenerate

  always @(*) begin
    cnt_rdata = {APB_DATA_W{1'b0}};
    cnt_hi = {APB_DATA_W{1'b0}};
    cnt_lo_hit = 1'b0;
    cnt_hi_hit = 1'b0;
    for (c = 0; c < CNT_N; c = c + 1) begin
      if (ofs_i == cnt_lo_ofs(c)) begin
        cnt_lo_hit = 1'b1;
        cnt_rdata = cnt_rdata | cnt_value[c*64+:APB_DATA_W];
        cnt_hi = cnt_hi | cnt_value[c*64+APB_DATA_W+:APB_DATA_W];
      end
      if (ofs_i == cnt_hi_ofs(c)) begin
        cnt_hi_hit = 1'b1;
      end
    end
  end

  // Read value of the selected register, high words come from the snapshot in jc_biu_apb
  wire [APB_DATA_W-1:0] ra_ctrl_read = ra_ctrl_q | ({{(APB_DATA_W - 1) {1'b0}}, ra_active_i}
      << APB_RA_CTRL_ACTIVE_BIT);

  assign rdata_o = ({APB_DATA_W{sel_ra_ctrl}} & ra_ctrl_read)
      | ({APB_DATA_W{sel_ra_entry}} & ra_entry_q)
      | ({APB_DATA_W{sel_ra_short}} & ra_short_q)
      | ({APB_DATA_W{sel_cap_a}} & cap_a_q)
      | ({APB_DATA_W{sel_cap_b}} & cap_b_q)
      | ({APB_DATA_W{sel_cap_c}} & cap_c_q)
      | cnt_rdata;
  assign mapped_o = sel_ra_ctrl || sel_ra_entry || sel_ra_short || sel_cap_a || sel_cap_b
      || sel_cap_c || cnt_lo_hit || cnt_hi_hit;
  assign cnt_lo_o = cnt_lo_hit;
  assign cnt_hi_o = cnt_hi;
  assign cnt_hi_sel_o = cnt_hi_hit;

  assign ra_en_o = ra_ctrl_q[APB_RA_CTRL_EN_BIT];
  assign ra_short_en_o = ra_ctrl_q[APB_RA_CTRL_SHORT_EN_BIT];
  assign ra_overlap_en_o = ra_ctrl_q[APB_RA_CTRL_OVERLAP_EN_BIT];
  assign ra_useless_en_o = ra_ctrl_q[APB_RA_CTRL_USELESS_EN_BIT];
  assign ra_threshold_o = ra_entry_q[APB_RA_LIMIT_W-1:0];
  assign ra_short_limit_o = ra_short_q[APB_RA_LIMIT_W-1:0];
  assign cap_rob_o = rob_eff_q;
  assign cap_lq_o = lq_eff_q;
  assign cap_sq_o = sq_eff_q;
  assign cap_snap_o = snap_eff_q;
  assign cap_iq_a_o = iq_a_eff_q;
  assign cap_iq_b_o = iq_b_eff_q;
  assign cap_iq_mem_o = iq_mem_eff_q;
  assign cap_iq_fp_o = iq_fp_eff_q;
  assign cap_commit_o = commit_eff_q;

endmodule
