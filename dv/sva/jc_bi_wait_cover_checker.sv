// Cover points of back-invalidates that meet a waiting access

// Bound inside jc_core on its ports and on the nets between jc_lsu, jc_dc and jc_mmu. A
// request is looked at in its acceptance cycle against the state before that edge.
module jc_bi_wait_cover_checker #(
    parameter int LINE_W = 34,
    parameter int RECENT = 128,
    parameter int FILL_WINDOW = 16
) (
    input logic clk_i,
    input logic rst_ni,

    // Back-invalidate requests and AXI reads at the ports
    input logic bi_req_valid_i,
    input logic bi_req_ready_i,
    input logic [LINE_W-1:0] bi_req_line_i,
    input logic axi_arvalid_i,
    input logic axi_arready_i,
    input logic [3:0] axi_arid_i,
    input logic [39:0] axi_araddr_i,
    input logic [3:0] axi_arcache_i,
    input logic [2:0] axi_arprot_i,
    input logic axi_rvalid_i,
    input logic axi_rready_i,
    input logic axi_rlast_i,
    input logic [3:0] axi_rid_i,

    // Fill responses, committed stores and locked accesses between jc_lsu and jc_dc
    input logic fl_valid_i,
    input logic fl_ready_i,
    input logic dr_valid_i,
    input logic [36:0] dr_paddr_i,
    input logic lk_req_valid_i,
    input logic lk_req_ready_i,
    input logic [1:0] lk_req_kind_i,
    input logic [39:0] lk_req_paddr_i,

    // PTE reads of the walkers
    input logic ptw_req_valid_i,
    input logic ptw_req_ready_i,
    input logic ptw_req_id_i,
    input logic ptw_rsp_valid_i,
    input logic ptw_rsp_id_i
);

  localparam int KIND_AMO = 2;
  localparam int LINE_LSB = 6;
  localparam longint unsigned NEVER = 64'hFFFF_FFFF_FFFF_FFFF;

  wire bi_fire = bi_req_valid_i && bi_req_ready_i;
  wire ar_fire = axi_arvalid_i && axi_arready_i;
  wire data_read = axi_arcache_i == 4'b1111 && !axi_arprot_i[2];

  longint unsigned cycle;

  // Data line reads open at the ports, by ID
  int unsigned data_open[logic [LINE_W-1:0]];
  logic [LINE_W-1:0] read_line[16][$];
  bit read_data[16][$];

  // The last data fill that ended, and whether a load took a fill response after it
  logic [LINE_W-1:0] fill_line;
  longint unsigned fill_end;
  bit fill_served;

  // Last cycle of a committed store, an AMO and an LR or SC offered to jc_dc, per line
  longint unsigned store_seen[logic [LINE_W-1:0]];
  longint unsigned amo_seen[logic [LINE_W-1:0]];
  longint unsigned lrsc_seen[logic [LINE_W-1:0]];

  // PTE reads in jc_dc, per walker
  bit [1:0] walk_busy;

  bit cov_fill_served;
  bit cov_store;
  bit cov_amo;
  bit cov_lrsc;
  bit cov_walk;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle = 0;
      data_open.delete();
      for (int id = 0; id < 16; id++) begin
        read_line[id].delete();
        read_data[id].delete();
      end
      fill_line = '0;
      fill_end = NEVER;
      fill_served = 1'b0;
      store_seen.delete();
      amo_seen.delete();
      lrsc_seen.delete();
      walk_busy = '0;
      cov_fill_served = 1'b0;
      cov_store = 1'b0;
      cov_amo = 1'b0;
      cov_lrsc = 1'b0;
      cov_walk = 1'b0;
    end else begin
      cycle++;
      cov_fill_served = 1'b0;
      cov_store = 1'b0;
      cov_amo = 1'b0;
      cov_lrsc = 1'b0;
      cov_walk = 1'b0;

      // Look at an accepted request against the state before this edge
      if (bi_fire) begin
        if (!data_open.exists(bi_req_line_i) && fill_line == bi_req_line_i && fill_end != NEVER &&
            cycle - fill_end <= FILL_WINDOW && fill_served)
          cov_fill_served = 1'b1;
        if (data_open.exists(bi_req_line_i)) begin
          cov_store = store_seen.exists(bi_req_line_i) && cycle - store_seen[bi_req_line_i] <= RECENT;
          cov_amo = amo_seen.exists(bi_req_line_i) && cycle - amo_seen[bi_req_line_i] <= RECENT;
          cov_lrsc = lrsc_seen.exists(bi_req_line_i) && cycle - lrsc_seen[bi_req_line_i] <= RECENT;
          cov_walk = walk_busy != 0;
        end
      end

      // Track data line reads and their last beats
      if (ar_fire) begin
        read_line[axi_arid_i].push_back(axi_araddr_i[39:LINE_LSB]);
        read_data[axi_arid_i].push_back(data_read);
        if (data_read) data_open[axi_araddr_i[39:LINE_LSB]]++;
      end
      if (fl_valid_i && fl_ready_i) fill_served = 1'b1;
      if (axi_rvalid_i && axi_rready_i && axi_rlast_i && read_line[axi_rid_i].size() != 0) begin
        logic [LINE_W-1:0] line;
        bit data;
        line = read_line[axi_rid_i].pop_front();
        data = read_data[axi_rid_i].pop_front();
        if (data && data_open.exists(line)) begin
          if (data_open[line] <= 1) data_open.delete(line);
          else data_open[line]--;
          fill_line = line;
          fill_end = cycle;
          fill_served = 1'b0;
        end
      end

      // Track the accesses that can wait on a line
      if (dr_valid_i) store_seen[dr_paddr_i[36:LINE_LSB-3]] = cycle;
      if (lk_req_valid_i && lk_req_ready_i) begin
        if (int'(lk_req_kind_i) == KIND_AMO) amo_seen[lk_req_paddr_i[39:LINE_LSB]] = cycle;
        else lrsc_seen[lk_req_paddr_i[39:LINE_LSB]] = cycle;
      end
      if (ptw_rsp_valid_i) walk_busy[ptw_rsp_id_i] = 1'b0;
      if (ptw_req_valid_i && ptw_req_ready_i) walk_busy[ptw_req_id_i] = 1'b1;
    end
  end

  // A back-invalidate after the last beat of a fill that served a load
  cp_bi_fill_served :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cov_fill_served);

  // A back-invalidate while the read of a committed store, an AMO, an LR or SC or a walk is open
  cp_bi_store_wait :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cov_store);

  cp_bi_amo_wait :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cov_amo);

  cp_bi_lrsc_wait :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cov_lrsc);

  cp_bi_walk_wait :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cov_walk);

endmodule
