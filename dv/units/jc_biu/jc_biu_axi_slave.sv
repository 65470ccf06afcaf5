// AXI4 slave model of the L2 for the unit test

module jc_biu_axi_slave
  import jc_biu_tb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input longint unsigned seed_i,

    // Timing knobs
    input int unsigned lat_min_i,
    input int unsigned lat_max_i,
    input int unsigned bp_pct_i,
    input int unsigned gap_pct_i,

    input  logic [  3:0] axi_awid_i,
    input  logic [ 39:0] axi_awaddr_i,
    input  logic [  7:0] axi_awlen_i,
    input  logic [  2:0] axi_awsize_i,
    input  logic [  1:0] axi_awburst_i,
    input  logic         axi_awvalid_i,
    output logic         axi_awready_o,
    input  logic [127:0] axi_wdata_i,
    input  logic [ 15:0] axi_wstrb_i,
    input  logic         axi_wlast_i,
    input  logic         axi_wvalid_i,
    output logic         axi_wready_o,
    output logic [  3:0] axi_bid_o,
    output logic [  1:0] axi_bresp_o,
    output logic         axi_bvalid_o,
    input  logic         axi_bready_i,
    input  logic [  3:0] axi_arid_i,
    input  logic [ 39:0] axi_araddr_i,
    input  logic [  7:0] axi_arlen_i,
    input  logic [  2:0] axi_arsize_i,
    input  logic [  1:0] axi_arburst_i,
    input  logic         axi_arvalid_i,
    output logic         axi_arready_o,
    output logic [  3:0] axi_rid_o,
    output logic [127:0] axi_rdata_o,
    output logic [  1:0] axi_rresp_o,
    output logic         axi_rlast_o,
    output logic         axi_rvalid_o,
    input  logic         axi_rready_i,

    output int unsigned errors_o
);

  typedef struct {
    logic [39:0] addr;
    int beats;
    int beat;
    longint unsigned ready_at;
  } rd_t;

  typedef struct {
    logic [3:0]  id;
    logic [39:0] addr;
    logic [7:0]  len;
  } aw_t;

  typedef struct {
    logic [1:0] resp;
    longint unsigned ready_at;
  } b_t;

  rd_t rd_q[16][$];
  aw_t aw_q[$];
  int unsigned w_beats;
  int unsigned w_done_q[$];
  b_t b_q[16][$];
  jc_biu_rng rng;
  longint unsigned cycle;
  int unsigned errors;

  initial rng = new(seed_i ^ 64'h51AE);

  function automatic int unsigned latency();
    return lat_min_i + rng.below(lat_max_i - lat_min_i + 1);
  endfunction

  function automatic bit is_mem(logic [39:0] addr);
    return addr >= 40'h00_8000_0000;
  endfunction

  function automatic void fail(string msg);
    errors++;
    $display("jc_biu_axi_slave: FAIL %s", msg);
  endfunction

  // Pick an ID whose oldest read or write response is due
  function automatic int pick_read();
    int ready_ids[$];
    for (int id = 0; id < 16; id++) begin
      if (rd_q[id].size() != 0 && rd_q[id][0].ready_at <= cycle) ready_ids.push_back(id);
    end
    if (ready_ids.size() == 0) return -1;
    return ready_ids[rng.below(ready_ids.size())];
  endfunction

  function automatic int pick_write();
    int ready_ids[$];
    for (int id = 0; id < 16; id++) begin
      if (b_q[id].size() != 0 && b_q[id][0].ready_at <= cycle) ready_ids.push_back(id);
    end
    if (ready_ids.size() == 0) return -1;
    return ready_ids[rng.below(ready_ids.size())];
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int id = 0; id < 16; id++) begin
        rd_q[id].delete();
        b_q[id].delete();
      end
      aw_q.delete();
      w_done_q.delete();
      w_beats = 0;
      cycle   = 0;
      axi_awready_o <= 1'b0;
      axi_wready_o <= 1'b0;
      axi_arready_o <= 1'b0;
      axi_bvalid_o <= 1'b0;
      axi_bid_o <= '0;
      axi_bresp_o <= '0;
      axi_rvalid_o <= 1'b0;
      axi_rid_o <= '0;
      axi_rdata_o <= '0;
      axi_rresp_o <= '0;
      axi_rlast_o <= 1'b0;
    end else begin
      automatic bit r_busy = axi_rvalid_o && !axi_rready_i;
      automatic bit b_busy = axi_bvalid_o && !axi_bready_i;
      cycle++;

      // Read requests
      if (axi_arvalid_i && axi_arready_o) begin
        rd_t t;
        if (axi_arburst_i != 2'b01) fail("ARBURST is not INCR");
        t.addr = axi_araddr_i;
        t.beats = int'(axi_arlen_i) + 1;
        t.beat = 0;
        t.ready_at = cycle + latency();
        rd_q[axi_arid_i].push_back(t);
      end

      // Read data, one beat a cycle, IDs interleaved at random
      if (axi_rvalid_o && axi_rready_i) begin
        automatic int id = int'(axi_rid_o);
        rd_q[id][0].beat++;
        if (rd_q[id][0].beat == rd_q[id][0].beats) void'(rd_q[id].pop_front());
      end
      if (!r_busy) begin
        automatic int id = rng.chance(gap_pct_i) ? -1 : pick_read();
        if (id >= 0) begin
          automatic rd_t t = rd_q[id][0];
          automatic logic [1:0] resp;
          if (is_mem(t.addr)) begin
            automatic logic [33:0] line = t.addr[39:6];
            resp = (rd_err_beat(line) == t.beat) ? rd_err_resp(line) : 2'b00;
            axi_rdata_o <= beat_data({line, 6'd0}, t.beat);
          end else begin
            resp = io_resp(t.addr);
            axi_rdata_o <= beat_data({t.addr[39:4], 4'd0}, 0);
          end
          axi_rvalid_o <= 1'b1;
          axi_rid_o <= 4'(id);
          axi_rresp_o <= resp;
          axi_rlast_o <= (t.beat == t.beats - 1);
        end else begin
          axi_rvalid_o <= 1'b0;
        end
      end

      // Write addresses and data, joined in order
      if (axi_awvalid_i && axi_awready_o) begin
        aw_t a;
        if (axi_awburst_i != 2'b01) fail("AWBURST is not INCR");
        a.id   = axi_awid_i;
        a.addr = axi_awaddr_i;
        a.len  = axi_awlen_i;
        aw_q.push_back(a);
      end
      if (axi_wvalid_i && axi_wready_o) begin
        w_beats++;
        if (axi_wlast_i) begin
          w_done_q.push_back(w_beats);
          w_beats = 0;
        end
      end
      // A W burst may complete before its AW is taken
      while (aw_q.size() != 0 && w_done_q.size() != 0) begin
        automatic aw_t a = aw_q.pop_front();
        automatic int unsigned beats = w_done_q.pop_front();
        automatic b_t b;
        if (beats != int'(a.len) + 1) fail("W burst length differs from AWLEN");
        b.resp = is_mem(a.addr) ? wb_resp(a.addr[39:6]) : io_resp(a.addr);
        b.ready_at = cycle + latency() / 2;
        b_q[a.id].push_back(b);
      end

      // Write responses
      if (axi_bvalid_o && axi_bready_i) void'(b_q[axi_bid_o].pop_front());
      if (!b_busy) begin
        automatic int id = rng.chance(gap_pct_i) ? -1 : pick_write();
        if (id >= 0) begin
          axi_bvalid_o <= 1'b1;
          axi_bid_o <= 4'(id);
          axi_bresp_o <= b_q[id][0].resp;
        end else begin
          axi_bvalid_o <= 1'b0;
        end
      end

      // Backpressure
      axi_arready_o <= !rng.chance(bp_pct_i);
      axi_awready_o <= !rng.chance(bp_pct_i);
      axi_wready_o  <= !rng.chance(bp_pct_i);
    end
  end

  assign errors_o = errors;

endmodule
