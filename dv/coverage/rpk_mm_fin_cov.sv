module rpk_mm_fin_cov (
    input logic clk,
    input logic rst_n,
    input logic sub_valid_reg,
    input logic sub_last_reg,
    input logic final_borrow
);

  // both outcomes of the final subtraction
  c_final_keep :
  cover property (@(posedge clk) disable iff (!rst_n) sub_valid_reg && sub_last_reg && final_borrow);
  c_final_subtract :
  cover property (@(posedge clk) disable iff (!rst_n) sub_valid_reg && sub_last_reg && !final_borrow);

endmodule

bind rpk_mm_fin rpk_mm_fin_cov u_mm_fin_cov (.*);
