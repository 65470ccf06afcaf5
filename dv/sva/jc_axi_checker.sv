// AXI4 master port checker

module jc_axi_checker #(
    parameter int ID_W   = 4,
    parameter int ADDR_W = 40,
    parameter int DATA_W = 128,
    parameter int LEN_W  = 8
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [ID_W-1:0] axi_awid_o,
    input logic [ADDR_W-1:0] axi_awaddr_o,
    input logic [LEN_W-1:0] axi_awlen_o,
    input logic [2:0] axi_awsize_o,
    input logic [1:0] axi_awburst_o,
    input logic axi_awlock_o,
    input logic [3:0] axi_awcache_o,
    input logic [2:0] axi_awprot_o,
    input logic axi_awvalid_o,
    input logic axi_awready_i,
    input logic [DATA_W-1:0] axi_wdata_o,
    input logic [DATA_W/8-1:0] axi_wstrb_o,
    input logic axi_wlast_o,
    input logic axi_wvalid_o,
    input logic axi_wready_i,
    input logic [ID_W-1:0] axi_bid_i,
    input logic [1:0] axi_bresp_i,
    input logic axi_bvalid_i,
    input logic axi_bready_o,
    input logic [ID_W-1:0] axi_arid_o,
    input logic [ADDR_W-1:0] axi_araddr_o,
    input logic [LEN_W-1:0] axi_arlen_o,
    input logic [2:0] axi_arsize_o,
    input logic [1:0] axi_arburst_o,
    input logic axi_arlock_o,
    input logic [3:0] axi_arcache_o,
    input logic [2:0] axi_arprot_o,
    input logic axi_arvalid_o,
    input logic axi_arready_i,
    input logic [ID_W-1:0] axi_rid_i,
    input logic [DATA_W-1:0] axi_rdata_i,
    input logic [1:0] axi_rresp_i,
    input logic axi_rlast_i,
    input logic axi_rvalid_i,
    input logic axi_rready_o
);

  localparam int IDS = 1 << ID_W;

  wire aw_fire = axi_awvalid_o && axi_awready_i;
  wire w_fire = axi_wvalid_o && axi_wready_i;
  wire b_fire = axi_bvalid_i && axi_bready_o;
  wire ar_fire = axi_arvalid_o && axi_arready_i;
  wire r_fire = axi_rvalid_i && axi_rready_o;

  wire [ID_W+ADDR_W+LEN_W+3+2+1+4+3-1:0] aw_payload = {
    axi_awid_o,
    axi_awaddr_o,
    axi_awlen_o,
    axi_awsize_o,
    axi_awburst_o,
    axi_awlock_o,
    axi_awcache_o,
    axi_awprot_o
  };
  wire [ID_W+ADDR_W+LEN_W+3+2+1+4+3-1:0] ar_payload = {
    axi_arid_o,
    axi_araddr_o,
    axi_arlen_o,
    axi_arsize_o,
    axi_arburst_o,
    axi_arlock_o,
    axi_arcache_o,
    axi_arprot_o
  };
  wire [DATA_W+DATA_W/8:0] w_payload = {axi_wdata_o, axi_wstrb_o, axi_wlast_o};
  wire [ID_W+DATA_W+2:0] r_payload = {axi_rid_i, axi_rdata_i, axi_rresp_i, axi_rlast_i};
  wire [ID_W+1:0] b_payload = {axi_bid_i, axi_bresp_i};

  // Valid held until ready, payload stable meanwhile
  a_aw_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_awvalid_o && !axi_awready_i |=> axi_awvalid_o && $stable(
      aw_payload
  ))
  else begin
    jc_sva_pkg::failures++;
    $error("jc_axi_checker: AW dropped or changed before AWREADY");
  end

  a_w_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_wvalid_o && !axi_wready_i |=> axi_wvalid_o && $stable(
      w_payload
  ))
  else begin
    jc_sva_pkg::failures++;
    $error("jc_axi_checker: W dropped or changed before WREADY");
  end

  a_ar_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_arvalid_o && !axi_arready_i |=> axi_arvalid_o && $stable(
      ar_payload
  ))
  else begin
    jc_sva_pkg::failures++;
    $error("jc_axi_checker: AR dropped or changed before ARREADY");
  end

  a_r_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_rvalid_i && !axi_rready_o |=> axi_rvalid_i && $stable(
      r_payload
  ))
  else begin
    jc_sva_pkg::failures++;
    $error("jc_axi_checker: R dropped or changed before RREADY");
  end

  a_b_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_bvalid_i && !axi_bready_o |=> axi_bvalid_i && $stable(
      b_payload
  ))
  else begin
    jc_sva_pkg::failures++;
    $error("jc_axi_checker: B dropped or changed before BREADY");
  end

  // Outputs keep their reset values in reset and until the third edge that samples rst_ni high
  int released;
  always @(posedge clk_i or negedge rst_ni)
    if (!rst_ni) released <= 0;
    else if (released < 3) released <= released + 1;
  wire in_reset = !rst_ni || released < 3;

  // High in the first cycle after reset
  logic first_cycle;
  always @(posedge clk_i or negedge rst_ni)
    if (!rst_ni) first_cycle <= 1'b0;
    else first_cycle <= released == 2;

  // Flops that start from random state and see no reset edge take their reset values at the
  // first clock edge, so the reset values are checked from the second edge of the simulation
  logic started = 1'b0;
  always @(posedge clk_i) started <= 1'b1;

  a_reset_values :
  assert property (@(posedge clk_i) started && in_reset |-> aw_payload == 0 && w_payload == 0 &&
      ar_payload == 0 && !axi_awvalid_o && !axi_wvalid_o && !axi_arvalid_o && !axi_rready_o &&
      !axi_bready_o)
  else begin
    jc_sva_pkg::failures++;
    $error("jc_axi_checker: output not at its reset value in reset");
  end

  a_reset_no_response :
  assert property (@(posedge clk_i) !rst_ni |-> !axi_rvalid_i && !axi_bvalid_i)
  else begin
    jc_sva_pkg::failures++;
    $error("jc_axi_checker: response valid in reset");
  end

  // Known controls and payloads
  a_known_controls :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {axi_awvalid_o, axi_wvalid_o, axi_arvalid_o, axi_rready_o, axi_bready_o}
  ))
  else begin
    jc_sva_pkg::failures++;
    $error("jc_axi_checker: unknown valid or ready");
  end

  a_known_aw :
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_awvalid_o |-> !$isunknown(aw_payload))
  else begin
    jc_sva_pkg::failures++;
    $error("jc_axi_checker: unknown AW payload");
  end

  a_known_w :
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_wvalid_o |-> !$isunknown(
      {axi_wstrb_o, axi_wlast_o}
  ))
  else begin
    jc_sva_pkg::failures++;
    $error("jc_axi_checker: unknown W strobes or WLAST");
  end

  a_known_ar :
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_arvalid_o |-> !$isunknown(ar_payload))
  else begin
    jc_sva_pkg::failures++;
    $error("jc_axi_checker: unknown AR payload");
  end

  // Transaction bookkeeping: WLAST, R beats per ID, RLAST and responses only to requests
  longint unsigned aw_done;
  longint unsigned w_bursts_done;
  int aw_open_len[$];
  int aw_open_id[$];
  int w_done_beats[$];
  int w_beats;
  int b_owed[IDS];
  int r_len[IDS][$];
  int r_beat[IDS];
  logic err_w_early;
  logic err_wlast;
  logic err_w_extra;
  logic err_b_unasked;
  logic err_r_unasked;
  logic err_rlast;
  logic cov_arid_shared;
  logic cov_r_interleave;
  int reads_open = 0;
  int writes_open = 0;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_open_len.delete();
      aw_open_id.delete();
      w_done_beats.delete();
      w_beats = 0;
      aw_done = 0;
      w_bursts_done = 0;
      for (int i = 0; i < IDS; i++) begin
        b_owed[i] = 0;
        r_len[i].delete();
        r_beat[i] = 0;
      end
      err_w_early <= 1'b0;
      err_wlast <= 1'b0;
      err_w_extra <= 1'b0;
      err_b_unasked <= 1'b0;
      err_r_unasked <= 1'b0;
      err_rlast <= 1'b0;
      cov_arid_shared <= 1'b0;
      cov_r_interleave <= 1'b0;
    end else begin
      logic w_early;
      logic wlast_bad;
      logic w_extra;
      logic b_bad;
      logic r_bad;
      logic rlast_bad;
      logic r_interleave;
      int r_open;
      int w_open;
      wlast_bad = 1'b0;
      w_extra = 1'b0;
      b_bad = 1'b0;

      // W data never comes before the cycle in which its write's AWVALID goes high
      w_early = axi_wvalid_o && w_beats == 0 && w_bursts_done >= aw_done + 64'(axi_awvalid_o);
      r_bad = 1'b0;
      rlast_bad = 1'b0;

      // Responses are matched against requests before this edge
      if (b_fire) begin
        if (b_owed[axi_bid_i] == 0) b_bad = 1'b1;
        else b_owed[axi_bid_i]--;
      end
      if (r_fire) begin
        if (r_len[axi_rid_i].size() == 0) begin
          r_bad = 1'b1;
        end else begin
          r_beat[axi_rid_i]++;
          if (axi_rlast_i != (r_beat[axi_rid_i] == r_len[axi_rid_i][0] + 1)) rlast_bad = 1'b1;
          if (axi_rlast_i || r_beat[axi_rid_i] > r_len[axi_rid_i][0]) begin
            void'(r_len[axi_rid_i].pop_front());
            r_beat[axi_rid_i] = 0;
          end
        end
      end
      if (ar_fire) r_len[axi_arid_o].push_back(int'(axi_arlen_o));

      // Note R beats that arrive while another ID is part way through its burst
      r_interleave = 1'b0;
      if (r_fire)
        for (int i = 0; i < IDS; i++)
        if (i != int'(axi_rid_i) && r_beat[i] != 0) r_interleave = 1'b1;

      // W bursts follow the AW order
      if (aw_fire) begin
        aw_done++;
        if (w_done_beats.size() != 0) begin
          if (w_done_beats.pop_front() != int'(axi_awlen_o) + 1) wlast_bad = 1'b1;
          b_owed[axi_awid_o]++;
        end else begin
          aw_open_len.push_back(int'(axi_awlen_o));
          aw_open_id.push_back(int'(axi_awid_o));
        end
      end
      if (w_fire) begin
        w_beats++;
        if (w_done_beats.size() == 0 && aw_open_len.size() != 0) begin
          if (axi_wlast_o != (w_beats == aw_open_len[0] + 1)) wlast_bad = 1'b1;
        end else if (w_beats > 256) begin
          w_extra = 1'b1;
        end
        if (axi_wlast_o) begin
          w_bursts_done++;
          if (w_done_beats.size() == 0 && aw_open_len.size() != 0) begin
            void'(aw_open_len.pop_front());
            b_owed[aw_open_id.pop_front()]++;
          end else begin
            w_done_beats.push_back(w_beats);
          end
          w_beats = 0;
        end
      end
      cov_arid_shared <= ar_fire && r_len[axi_arid_o].size() > 1;
      cov_r_interleave <= r_interleave;
      reads_open <= r_open;
      writes_open <= w_open;
      // Count what is open for the reset cover points
      r_open = 0;
      w_open = aw_open_len.size() + w_done_beats.size() + (w_beats != 0 ? 1 : 0);
      for (int i = 0; i < IDS; i++) begin
        r_open += r_len[i].size();
        w_open += b_owed[i];
      end
      err_w_early <= w_early;
      err_wlast <= wlast_bad;
      err_w_extra <= w_extra;
      err_b_unasked <= b_bad;
      err_r_unasked <= r_bad;
      err_rlast <= rlast_bad;
    end
  end

  a_w_after_aw :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !err_w_early)
  else begin
    jc_sva_pkg::failures++;
    $error("jc_axi_checker: W beat before its write's AWVALID");
  end

  a_wlast :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !err_wlast)
  else begin
    jc_sva_pkg::failures++;
    $error("jc_axi_checker: WLAST not on the last beat of its burst");
  end

  a_w_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !err_w_extra)
  else begin
    jc_sva_pkg::failures++;
    $error("jc_axi_checker: write burst longer than 256 beats");
  end

  a_b_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !err_b_unasked)
  else begin
    jc_sva_pkg::failures++;
    $error("jc_axi_checker: B response without a completed write of that ID");
  end

  a_r_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !err_r_unasked)
  else begin
    jc_sva_pkg::failures++;
    $error("jc_axi_checker: R beat without an open read of that ID");
  end

  a_rlast :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !err_rlast)
  else begin
    jc_sva_pkg::failures++;
    $error("jc_axi_checker: RLAST not on the last beat of its burst");
  end

  // Cover points
  cp_arid_shared :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cov_arid_shared);

  cp_r_interleave :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cov_r_interleave);

  // The open counts are those of the last edge before reset fell
  cp_rst_mid_axi :
  cover property (@(posedge clk_i) $fell(rst_ni) && reads_open != 0 && writes_open != 0);

  cp_rst_first_axi :
  cover property (@(posedge clk_i) disable iff (!rst_ni) first_cycle && (ar_fire || aw_fire || w_fire));

endmodule
