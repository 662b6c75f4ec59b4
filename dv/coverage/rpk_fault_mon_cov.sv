module rpk_fault_mon_cov (
    input logic clk,
    input logic rst_n,
    input logic alarm,
    input logic zeroize,
    input logic fault_state,
    input logic fault_ecc,
    input logic fault_swap,
    input logic fault_span
);

  c_fault_alarm :
  cover property (@(posedge clk) disable iff (!rst_n) alarm);
  c_fault_zeroize :
  cover property (@(posedge clk) disable iff (!rst_n) zeroize);
  c_fault_state :
  cover property (@(posedge clk) disable iff (!rst_n) fault_state);
  c_fault_ecc :
  cover property (@(posedge clk) disable iff (!rst_n) fault_ecc);
  c_fault_swap :
  cover property (@(posedge clk) disable iff (!rst_n) fault_swap);
  c_fault_span :
  cover property (@(posedge clk) disable iff (!rst_n) fault_span);

endmodule

bind rpk_fault_mon rpk_fault_mon_cov u_fault_mon_cov (.*);
