// Ready and INV bits of one register file

module jc_ren_busy #(
    parameter PREG_N = 192,
    parameter PREG_W = 8,
    parameter FIRST_PREG = 1,
    parameter WB_N = 6,
    parameter SET_N = 6,
    parameter CLR_N = 4
) (
    input  wire                    clk_i,
    input  wire                    rst_ni,
    input  wire [        WB_N-1:0] wb_valid_i,
    input  wire [ WB_N*PREG_W-1:0] wb_preg_i,
    input  wire [        WB_N-1:0] wb_inv_i,
    input  wire [       SET_N-1:0] set_valid_i,
    input  wire [SET_N*PREG_W-1:0] set_preg_i,
    input  wire [       CLR_N-1:0] clr_valid_i,
    input  wire [CLR_N*PREG_W-1:0] clr_preg_i,
    output wire [      PREG_N-1:0] ready_o,
    output wire [      PREG_N-1:0] inv_o
);

  function [PREG_N-1:0] onehot;
    input [PREG_W-1:0] preg;
    integer p;
    begin
      for (p = 0; p < PREG_N; p = p + 1) begin
        onehot[p] = (preg == p[PREG_W-1:0]);
      end
    end
  endfunction

  // Physical registers below FIRST_PREG read as ready and valid
  function [PREG_N-1:0] fixed_regs;
    input integer unused;
    integer p;
    begin
      fixed_regs = {PREG_N{1'b0}};
      for (p = 0; p < FIRST_PREG; p = p + 1) begin
        fixed_regs[p] = 1'b1;
      end
    end
  endfunction

  localparam [PREG_N-1:0] FIXED = fixed_regs(0);

  reg [PREG_N-1:0] ready_q;
  reg [PREG_N-1:0] inv_q;

  // Decode writebacks
  reg [PREG_N-1:0] wb_vec;
  reg [PREG_N-1:0] wb_inv_vec;
  integer i;
  always @* begin
    wb_vec     = {PREG_N{1'b0}};
    wb_inv_vec = {PREG_N{1'b0}};
    for (i = 0; i < WB_N; i = i + 1) begin
      if (wb_valid_i[i]) begin
        wb_vec = wb_vec | onehot(wb_preg_i[i*PREG_W+:PREG_W]);
        if (wb_inv_i[i]) begin
          wb_inv_vec = wb_inv_vec | onehot(wb_preg_i[i*PREG_W+:PREG_W]);
        end
      end
    end
  end

  // Decode INV completions and allocations
  reg [PREG_N-1:0] set_vec;
  reg [PREG_N-1:0] clr_vec;
  integer j;
  always @* begin
    set_vec = {PREG_N{1'b0}};
    clr_vec = {PREG_N{1'b0}};
    for (j = 0; j < SET_N; j = j + 1) begin
      if (set_valid_i[j]) begin
        set_vec = set_vec | onehot(set_preg_i[j*PREG_W+:PREG_W]);
      end
    end
    for (j = 0; j < CLR_N; j = j + 1) begin
      if (clr_valid_i[j]) begin
        clr_vec = clr_vec | onehot(clr_preg_i[j*PREG_W+:PREG_W]);
      end
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= {PREG_N{1'b1}};
      inv_q   <= {PREG_N{1'b0}};
    end else begin
      ready_q <= (ready_q & ~clr_vec) | wb_vec | set_vec;
      inv_q   <= (inv_q & ~clr_vec) | wb_inv_vec | set_vec;
    end
  end

  // Leave this cycle's writebacks to the readers, which compare register numbers instead
  assign ready_o = ready_q | FIXED;
  assign inv_o   = inv_q & ~FIXED;

endmodule
