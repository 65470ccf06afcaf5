// Open reads at the AXI read ports of jc_core

`include "jc_axi_read_ports.svh"

package jc_open_read_pkg;

  localparam int LINE_W = 34;
  localparam int LINE_LSB = 6;

  // Data line reads of jc_dc, instruction line reads of the L1I, and every other read
  typedef enum logic [1:0] {
    READ_DATA,
    READ_INSN,
    READ_OTHER
  } read_kind_e;

  typedef struct packed {
    logic [3:0] id;
    logic [39:0] addr;
    read_kind_e kind;
    longint unsigned issued;
  } read_t;

  function automatic logic [LINE_W-1:0] line_of(logic [39:0] addr);
    return addr[39:LINE_LSB];
  endfunction

endpackage

// The owner instantiates the tracker on its own AXI read inputs, calls clear() in its reset
// branch and update() once in every other clocked cycle. Queries made before update() see
// the reads open before the edge, and the events of the edge are valid after it. A read is
// open from its AR handshake to its last R beat, and the last beat of an ID closes that ID's
// oldest read, as AXI returns the reads of one ID in order.
module jc_open_read_tracker (
    `JC_AXI_READ_INPUTS
);

  import jc_open_read_pkg::*;

  localparam int IDS = 16;
  localparam int KINDS = 3;

  // Edges counted since reset, which stamp each read's AR handshake
  longint unsigned cycle;

  // Open reads by ARID, oldest first, and their count by kind and line
  read_t open[IDS][$];
  int unsigned on_line[KINDS][logic [LINE_W-1:0]];

  // An AR offered and not taken before this edge
  bit ar_waiting;

  // Events of the last update: an AR offered for its first cycle, an AR handshake with the
  // reads of its ID open before it, a last beat
  bit offered;
  read_t offered_read;
  bit accepted;
  read_t accepted_read;
  int unsigned accepted_ahead;
  bit retired;
  read_t retired_read;

  function automatic read_t ar_read();
    read_t read;
    read.id = axi_arid_i;
    read.addr = axi_araddr_i;
    read.kind = axi_arcache_i != 4'b1111 ? READ_OTHER : axi_arprot_i[2] ? READ_INSN : READ_DATA;
    read.issued = cycle;
    return read;
  endfunction

  function automatic void clear();
    cycle = 0;
    for (int id = 0; id < IDS; id++) open[id].delete();
    for (int k = 0; k < KINDS; k++) on_line[k].delete();
    ar_waiting = 1'b0;
    offered = 1'b0;
    accepted = 1'b0;
    accepted_ahead = 0;
    retired = 1'b0;
  endfunction

  function automatic void update();
    cycle++;
    offered = 1'b0;
    accepted = 1'b0;
    retired = 1'b0;

    // Note the first cycle of an AR
    if (axi_arvalid_i && !ar_waiting) begin
      offered = 1'b1;
      offered_read = ar_read();
    end

    // Open a read at its AR handshake
    if (axi_arvalid_i && axi_arready_i) begin
      accepted = 1'b1;
      accepted_read = ar_read();
      accepted_ahead = open[axi_arid_i].size();
      open[axi_arid_i].push_back(accepted_read);
      on_line[accepted_read.kind][line_of(accepted_read.addr)]++;
    end
    ar_waiting = axi_arvalid_i && !axi_arready_i;

    // Close the oldest read of the ID at its last beat
    if (axi_rvalid_i && axi_rready_i && axi_rlast_i && open[axi_rid_i].size() != 0) begin
      logic [LINE_W-1:0] line;
      retired = 1'b1;
      retired_read = open[axi_rid_i].pop_front();
      line = line_of(retired_read.addr);
      if (on_line[retired_read.kind][line] <= 1) on_line[retired_read.kind].delete(line);
      else on_line[retired_read.kind][line]--;
    end
  endfunction

  // Open reads of one kind on a line
  function automatic int unsigned open_on_line(read_kind_e kind, logic [LINE_W-1:0] line);
    return on_line[kind].exists(line) ? on_line[kind][line] : 0;
  endfunction

  // Open reads of one kind whose lines lie in [lo, hi)
  function automatic int unsigned open_in(read_kind_e kind, logic [LINE_W-1:0] lo, logic [LINE_W-1:0] hi);
    int unsigned count;
    count = 0;
    for (int id = 0; id < IDS; id++)
    foreach (open[id][i])
    if (open[id][i].kind == kind && line_of(open[id][i].addr) >= lo && line_of(open[id][i].addr) < hi) count++;
    return count;
  endfunction

  // Open reads of one kind, by ID and in issue order within an ID
  function automatic void open_of_kind(read_kind_e kind, ref read_t reads[$]);
    reads.delete();
    for (int id = 0; id < IDS; id++)
    foreach (open[id][i])
    if (open[id][i].kind == kind) reads.push_back(open[id][i]);
  endfunction

  // The oldest open read of an ID
  function automatic bit oldest_of_id(logic [3:0] id, output read_t oldest);
    oldest = '0;
    if (open[id].size() == 0) return 1'b0;
    oldest = open[id][0];
    return 1'b1;
  endfunction

  // The open read of one kind on a line whose AR handshake came last
  function automatic bit newest_on_line(read_kind_e kind, logic [LINE_W-1:0] line, output read_t newest);
    bit found;
    found = 1'b0;
    newest = '0;
    for (int id = 0; id < IDS; id++)
    foreach (open[id][i])
    if (open[id][i].kind == kind && line_of(open[id][i].addr) == line && (!found || open[id][i].issued >= newest.issued)) begin
      newest = open[id][i];
      found = 1'b1;
    end
    return found;
  endfunction

endmodule
