// Cover points of back-invalidates that meet a waiting access

`include "jc_axi_read_ports.svh"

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
    `JC_AXI_READ_INPUTS,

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

  import jc_open_read_pkg::*;

  wire bi_fire = bi_req_valid_i && bi_req_ready_i;

  longint unsigned cycle;

  // Reads open at the ports
  jc_open_read_tracker u_reads (.*);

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
      u_reads.clear();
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
        bit data_open;
        data_open = u_reads.open_on_line(READ_DATA, bi_req_line_i) != 0;
        if (!data_open && fill_line == bi_req_line_i && fill_end != NEVER && cycle - fill_end <= FILL_WINDOW &&
            fill_served)
          cov_fill_served = 1'b1;
        if (data_open) begin
          cov_store = store_seen.exists(bi_req_line_i) && cycle - store_seen[bi_req_line_i] <= RECENT;
          cov_amo = amo_seen.exists(bi_req_line_i) && cycle - amo_seen[bi_req_line_i] <= RECENT;
          cov_lrsc = lrsc_seen.exists(bi_req_line_i) && cycle - lrsc_seen[bi_req_line_i] <= RECENT;
          cov_walk = walk_busy != 0;
        end
      end

      // Track the reads and the last data fill. A fill response in the cycle of the fill's
      // last beat does not count as serving it.
      u_reads.update();
      if (fl_valid_i && fl_ready_i) fill_served = 1'b1;
      if (u_reads.retired && u_reads.retired_read.kind == READ_DATA) begin
        fill_line = line_of(u_reads.retired_read.addr);
        fill_end = cycle;
        fill_served = 1'b0;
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
