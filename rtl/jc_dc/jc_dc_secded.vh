// Extended Hamming code layout

// Codeword position of data bit fn_index, skipping the powers of two
function integer secded_pos;
  input integer fn_index;
  integer fn_checks;
  integer fn_step;
  begin
    fn_checks = 2;
    secded_pos = fn_index + 1 + fn_checks;
    for (fn_step = 0; fn_step < 8; fn_step = fn_step + 1) begin
      if ((1 << fn_checks) <= secded_pos) begin
        fn_checks = fn_checks + 1;
        secded_pos = fn_index + 1 + fn_checks;
      end
    end
  end
endfunction

// Data bits covered by Hamming check bit fn_check
function [DATA_W-1:0] secded_mask;
  input integer fn_check;
  integer fn_bit;
  begin
    secded_mask = {DATA_W{1'b0}};
    for (fn_bit = 0; fn_bit < DATA_W; fn_bit = fn_bit + 1) begin
      if (((secded_pos(fn_bit) >> fn_check) & 1) != 0) begin
        secded_mask[fn_bit] = 1'b1;
      end
    end
  end
endfunction
