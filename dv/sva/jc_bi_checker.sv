// Back-invalidate port checker

module jc_bi_checker #(
    parameter int LINE_W = 34,
    parameter int MAX_OPEN = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input logic bi_req_valid_i,
    input logic [LINE_W-1:0] bi_req_addr_i,
    input logic bi_req_ready_o,
    input logic bi_rsp_valid_o,
    input logic [LINE_W-1:0] bi_rsp_addr_o,
    input logic bi_rsp_ready_i
);

  wire req_fire = bi_req_valid_i && bi_req_ready_o;
  wire rsp_fire = bi_rsp_valid_o && bi_rsp_ready_i;

  // Requests and responses held until taken
  a_req_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bi_req_valid_i && !bi_req_ready_o |=> bi_req_valid_i && $stable(
      bi_req_addr_i
  ))
  else begin
    jc_sva_pkg::failures++;
    $error("jc_bi_checker: request dropped or changed before ready");
  end

  a_rsp_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bi_rsp_valid_o && !bi_rsp_ready_i |=> bi_rsp_valid_o && $stable(
      bi_rsp_addr_o
  ))
  else begin
    jc_sva_pkg::failures++;
    $error("jc_bi_checker: response dropped or changed before ready");
  end

  // No transfer is accepted or offered in reset and until the third edge that samples rst_ni high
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
  assert property (@(posedge clk_i) started && in_reset |-> !bi_req_ready_o && !bi_rsp_valid_o &&
      bi_rsp_addr_o == 0)
  else begin
    jc_sva_pkg::failures++;
    $error("jc_bi_checker: output not at its reset value in reset");
  end

  // Known values
  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {bi_req_ready_o, bi_rsp_valid_o}
  ) && (!bi_rsp_valid_o || !$isunknown(
      bi_rsp_addr_o
  )))
  else begin
    jc_sva_pkg::failures++;
    $error("jc_bi_checker: unknown ready, valid or response line");
  end

  // One request per line at a time, and responses only for open lines
  bit open_line[longint unsigned];
  longint unsigned open_order[$];
  logic err_twice;
  logic err_unasked;
  logic cov_reordered;
  int lines_open = 0;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_line.delete();
      open_order.delete();
      err_twice <= 1'b0;
      err_unasked <= 1'b0;
      cov_reordered <= 1'b0;
    end else begin
      logic twice;
      logic unasked;
      logic reordered;
      int found;
      twice = 1'b0;
      unasked = 1'b0;
      reordered = 1'b0;
      if (rsp_fire) begin
        if (!open_line.exists(longint'(bi_rsp_addr_o))) unasked = 1'b1;
        else open_line.delete(longint'(bi_rsp_addr_o));

        // Note a response that passes an older request
        found = -1;
        foreach (open_order[i]) if (found < 0 && open_order[i] == longint'(bi_rsp_addr_o)) found = i;
        if (found > 0) reordered = 1'b1;
        if (found >= 0) open_order.delete(found);
      end
      if (req_fire) begin
        if (open_line.exists(longint'(bi_req_addr_i))) twice = 1'b1;
        open_line[longint'(bi_req_addr_i)] = 1'b1;
        open_order.push_back(longint'(bi_req_addr_i));
      end
      err_twice <= twice;
      err_unasked <= unasked;
      cov_reordered <= reordered;
      lines_open <= open_line.num();
    end
  end

  a_one_per_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !err_twice)
  else begin
    jc_sva_pkg::failures++;
    $error("jc_bi_checker: second request for a line with one open");
  end

  a_open_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) open_line.num() <= MAX_OPEN)
  else begin
    jc_sva_pkg::failures++;
    $error("jc_bi_checker: more than %0d requests accepted and not answered", MAX_OPEN);
  end

  a_rsp_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !err_unasked)
  else begin
    jc_sva_pkg::failures++;
    $error("jc_bi_checker: response for a line without an open request");
  end

  // Cover points
  cp_bi_four :
  cover property (@(posedge clk_i) disable iff (!rst_ni) lines_open == MAX_OPEN && bi_req_valid_i &&
      !bi_req_ready_o);

  cp_bi_rsp_reordered :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cov_reordered);

  // The open count is that of the last edge before reset fell
  cp_rst_mid_bi :
  cover property (@(posedge clk_i) $fell(rst_ni) && lines_open != 0);

  cp_rst_first_bi :
  cover property (@(posedge clk_i) disable iff (!rst_ni) first_cycle && req_fire);

endmodule
