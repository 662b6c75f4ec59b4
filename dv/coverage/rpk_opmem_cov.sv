module rpk_opmem_cov (
    input logic clk,
    input logic rst_n,
    input logic scrub_req,
    input logic zeroize,
    input logic [1:0] sec_corrected,
    input logic ded_fault
);

  c_opmem_scrub :
  cover property (@(posedge clk) disable iff (!rst_n) scrub_req);
  c_opmem_zeroize :
  cover property (@(posedge clk) disable iff (!rst_n) zeroize);
  c_opmem_corrected :
  cover property (@(posedge clk) disable iff (!rst_n) sec_corrected != 2'b00);
  c_opmem_uncorrectable :
  cover property (@(posedge clk) disable iff (!rst_n) ded_fault);

endmodule

bind rpk_opmem rpk_opmem_cov u_opmem_cov (.*);
