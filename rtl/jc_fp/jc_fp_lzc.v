// Leading zero count

module jc_fp_lzc #(
    parameter WIDTH = 8,
    parameter CNT_W = 4
) (
    value_i,
    count_o
);

  // Four-way tree over 256 bits; a one right below the value makes zero count WIDTH.
  // The lowest group of each level never needs its zero flag.
  localparam SIZE = 256;
  localparam FULL_W = 8;
  localparam PAD = SIZE - WIDTH - 1;
  localparam N1 = SIZE / 4;
  localparam N2 = N1 / 4;
  localparam N3 = N2 / 4;

  input wire [WIDTH-1:0] value_i;
  output wire [CNT_W-1:0] count_o;

  wire [SIZE-1:1] fp_padded = {value_i, 1'b1, {(PAD - 1) {1'b0}}};
  wire [N1-1:1] fp_zero1;
  wire [2*N1-1:0] fp_cnt1;
  wire [N2-1:1] fp_zero2;
  wire [4*N2-1:0] fp_cnt2;
  wire [N3-1:1] fp_zero3;
  wire [6*N3-1:0] fp_cnt3;
  wire [FULL_W-1:0] fp_count;

  genvar node;
  generate
    // Groups of four bits
    for (node = 0; node < N1; node = node + 1) begin : g_l1
      wire [3:1] fp_bits = fp_padded[4*node+1+:3];

      if (node > 0) begin : g_zero
        assign fp_zero1[node] = (fp_bits == 3'd0) && !fp_padded[4*node];
      end
      assign fp_cnt1[2*node+:2] = fp_bits[3] ? 2'd0 : fp_bits[2] ? 2'd1 : fp_bits[1] ? 2'd2 : 2'd3;
    end

    // Groups of sixteen
    for (node = 0; node < N2; node = node + 1) begin : g_l2
      wire [3:1] fp_z = fp_zero1[4*node+1+:3];
      wire [7:0] fp_c = fp_cnt1[8*node+:8];

      if (node > 0) begin : g_zero
        assign fp_zero2[node] = (&fp_z) && fp_zero1[4*node];
      end
      assign fp_cnt2[4*node+:4] = !fp_z[3] ? {2'd0, fp_c[7:6]} : !fp_z[2] ? {2'd1, fp_c[5:4]} :
          !fp_z[1] ? {2'd2, fp_c[3:2]} : {2'd3, fp_c[1:0]};
    end

    // Groups of sixty-four
    for (node = 0; node < N3; node = node + 1) begin : g_l3
      wire [ 3:1] fp_z = fp_zero2[4*node+1+:3];
      wire [15:0] fp_c = fp_cnt2[16*node+:16];

      if (node > 0) begin : g_zero
        assign fp_zero3[node] = (&fp_z) && fp_zero2[4*node];
      end
      assign fp_cnt3[6*node+:6] = !fp_z[3] ? {2'd0, fp_c[15:12]} : !fp_z[2] ? {2'd1, fp_c[11:8]} :
          !fp_z[1] ? {2'd2, fp_c[7:4]} : {2'd3, fp_c[3:0]};
    end
  endgenerate

  assign fp_count = !fp_zero3[3] ? {2'd0, fp_cnt3[23:18]} : !fp_zero3[2] ? {2'd1, fp_cnt3[17:12]} :
      !fp_zero3[1] ? {2'd2, fp_cnt3[11:6]} : {2'd3, fp_cnt3[5:0]};

  // The count never exceeds WIDTH, so the bits above CNT_W are zero
  generate
    if (CNT_W < FULL_W) begin : g_narrow
      wire [FULL_W-CNT_W-1:0] fp_count_top_unused = fp_count[FULL_W-1:CNT_W];
    end
  endgenerate

  assign count_o = fp_count[CNT_W-1:0];

endmodule
