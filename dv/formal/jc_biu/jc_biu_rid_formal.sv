// Read ID order proof harness

module jc_biu_rid_formal (
    input logic clk_i,
    input logic push_i,
    input logic [4:0] push_src_i,
    input logic [3:0] look_id_i,
    input logic pop_i,
    input logic watch_i
);

  localparam int IDS = 16;
  // Reads that can be outstanding: 16 MSHRs, one L1I read per hart and one I/O read
  localparam int READS_MAX = 19;

  // Reset for the first cycle only
  logic rst_ni = 1'b0;
  always_ff @(posedge clk_i) rst_ni <= 1'b1;

  logic [3:0] push_id;
  logic push_ok;
  logic [4:0] look_src;
  logic look_valid;

  jc_biu_rid u_rid (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_i(push_i),
      .push_src_i(push_src_i),
      .push_id_o(push_id),
      .push_ok_o(push_ok),
      .look_id_i(look_id_i),
      .look_src_o(look_src),
      .look_valid_o(look_valid),
      .pop_i(pop_i)
  );

  // Environment: the return path retires a read only when its ID has one outstanding
  // (jc_biu document, Read path), and no more than READS_MAX reads are outstanding
  logic [4:0] total_q;
  logic push;
  logic pop;
  assign push = push_i && push_ok;
  assign pop  = pop_i && look_valid;
  always_comb begin
    assume (!pop_i || look_valid);
    assume (!push_i || total_q < READS_MAX || pop);
  end
  always_ff @(posedge clk_i) begin
    if (!rst_ni) total_q <= '0;
    else total_q <= total_q + {4'd0, push} - {4'd0, pop};
  end

  // One watched read: its ID, source and the number of older reads of its ID
  logic w_valid_q;
  logic [3:0] w_id_q;
  logic [4:0] w_src_q;
  logic [1:0] w_pos_q;
  logic [1:0] count[IDS];
  logic [4:0] head[IDS];
  logic [4:0] tail[IDS];
  for (genvar g = 0; g < IDS; g++) begin : g_view
    assign count[g] = u_rid.g_id[g].count_q;
    assign head[g]  = u_rid.g_id[g].head_q;
    assign tail[g]  = u_rid.g_id[g].tail_q;
  end
  logic w_pop;
  always_comb begin
    w_pop = w_valid_q && pop && look_id_i == w_id_q;
  end
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      w_valid_q <= 1'b0;
      w_id_q <= '0;
      w_src_q <= '0;
      w_pos_q <= '0;
    end else if (w_pop && w_pos_q == 2'd0) begin
      w_valid_q <= 1'b0;
    end else if (w_pop) begin
      w_pos_q <= w_pos_q - 2'd1;
    end else if (!w_valid_q && watch_i && push) begin
      w_valid_q <= 1'b1;
      w_id_q <= push_id;
      w_src_q <= push_src_i;
      w_pos_q <= count[push_id] - {1'b0, pop && look_id_i == push_id};
    end
  end

  logic [5:0] sum;
  always_comb begin
    sum = '0;
    for (int i = 0; i < IDS; i++) sum = sum + {4'd0, count[i]};
  end

  always_comb begin
    if (rst_ni) begin
      // No ID holds more than the two reads of its queue
      for (int i = 0; i < IDS; i++) assert (count[i] <= 2'd2);
      // Every outstanding read is held by its ID
      assert (sum == {1'b0, total_q});
      // A read finds an ID while fewer than READS_MAX are outstanding
      assert (!push_i || total_q >= READS_MAX || push_ok);
      // A read is never given an ID that holds two
      assert (!push || count[push_id] != 2'd2 || (pop && look_id_i == push_id));
      // Reads of one ID return in order: the watched read is named when its turn comes
      assert (!w_valid_q || w_pos_q < count[w_id_q]);
      assert (!(w_valid_q && w_pos_q == 2'd1) || tail[w_id_q] == w_src_q);
      assert (!(w_valid_q && w_pos_q == 2'd0) || head[w_id_q] == w_src_q);
      assert (!(w_pop && w_pos_q == 2'd0) || look_src == w_src_q);
    end
  end

endmodule
