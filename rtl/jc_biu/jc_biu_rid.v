// Read ID order queues

module jc_biu_rid (
    clk_i,
    rst_ni,
    push_i,
    push_src_i,
    push_id_o,
    push_ok_o,
    look_id_i,
    look_src_o,
    look_valid_o,
    pop_i
);

  `include "jc_params.vh"
  `include "jc_biu_defs.vh"

  input wire clk_i;
  input wire rst_ni;

  // Issue side
  input wire push_i;
  input wire [BIU_SRC_W-1:0] push_src_i;
  output wire [AXI_ID_W-1:0] push_id_o;
  output wire push_ok_o;

  // Return side
  input wire [AXI_ID_W-1:0] look_id_i;
  output wire [BIU_SRC_W-1:0] look_src_o;
  output wire look_valid_o;
  input wire pop_i;

  wire    [BIU_RID_N*BIU_RIDQ_CNT_W-1:0] count_all;
  wire    [     BIU_RID_N*BIU_SRC_W-1:0] head_all;

  // Pick an idle ID, else one with a single read
  reg     [                AXI_ID_W-1:0] idle_id;
  reg                                    idle_found;
  reg     [                AXI_ID_W-1:0] single_id;
  reg                                    single_found;
  integer                                k;

  always @(*) begin
    idle_id = {AXI_ID_W{1'b0}};
    idle_found = 1'b0;
    single_id = {AXI_ID_W{1'b0}};
    single_found = 1'b0;
    for (k = BIU_RID_N - 1; k >= 0; k = k - 1) begin
      if (count_all[k*BIU_RIDQ_CNT_W+:BIU_RIDQ_CNT_W] == 2'd0) begin
        idle_id = k[AXI_ID_W-1:0];
        idle_found = 1'b1;
      end
      if (count_all[k*BIU_RIDQ_CNT_W+:BIU_RIDQ_CNT_W] == 2'd1) begin
        single_id = k[AXI_ID_W-1:0];
        single_found = 1'b1;
      end
    end
  end

  assign push_id_o = idle_found ? idle_id : single_id;
  assign push_ok_o = idle_found || single_found;

  assign look_src_o = head_all[look_id_i*BIU_SRC_W+:BIU_SRC_W];
  assign look_valid_o = (count_all[look_id_i*BIU_RIDQ_CNT_W+:BIU_RIDQ_CNT_W] != 2'd0);

  // One queue of two sources per ID
  genvar g;
  generate
    for (g = 0; g < BIU_RID_N; g = g + 1) begin : g_id
      reg  [BIU_RIDQ_CNT_W-1:0] count_q;
      reg  [     BIU_SRC_W-1:0] head_q;
      reg  [     BIU_SRC_W-1:0] tail_q;

      wire                      push_here = push_i && (push_id_o == g[AXI_ID_W-1:0]);
      wire                      pop_here = pop_i && (look_id_i == g[AXI_ID_W-1:0]);

      always @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          count_q <= 2'd0;
          head_q  <= {BIU_SRC_W{1'b0}};
          tail_q  <= {BIU_SRC_W{1'b0}};
        end else begin
          if (push_here && !pop_here) begin
            count_q <= count_q + 2'd1;
            if (count_q == 2'd0) begin
              head_q <= push_src_i;
            end else begin
              tail_q <= push_src_i;
            end
          end else if (pop_here && !push_here) begin
            count_q <= count_q - 2'd1;
            head_q  <= tail_q;
          end else if (pop_here && push_here) begin
            if (count_q == 2'd1) begin
              head_q <= push_src_i;
            end else begin
              head_q <= tail_q;
              tail_q <= push_src_i;
            end
          end
        end
      end

      assign count_all[g*BIU_RIDQ_CNT_W+:BIU_RIDQ_CNT_W] = count_q;
      assign head_all[g*BIU_SRC_W+:BIU_SRC_W] = head_q;
    end
  endgenerate

endmodule
