module rpk_entropy_cov (
    input logic clk,
    input logic rst_n,
    input logic zeroize,
    input logic reserve,
    input logic cancel,
    input logic stall
);

  c_entropy_reserve :
  cover property (@(posedge clk) disable iff (!rst_n) reserve);
  c_entropy_cancel :
  cover property (@(posedge clk) disable iff (!rst_n) cancel);
  c_entropy_stall :
  cover property (@(posedge clk) disable iff (!rst_n) stall);
  c_entropy_zeroize :
  cover property (@(posedge clk) disable iff (!rst_n) zeroize);

endmodule

bind rpk_entropy rpk_entropy_cov u_entropy_cov (.*);
