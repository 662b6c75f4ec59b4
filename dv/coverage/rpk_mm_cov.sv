`include "rpk_defs.vh"

module rpk_mm_cov (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    cmd_valid,
    input logic [`RPK_CMDOP_W-1:0] cmd_op,
    input logic                    cmd_swap_t
);

  // ladder steps with and without the swap
  c_ladder_swap :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_valid && cmd_op == `RPK_MM_LADDER && cmd_swap_t);
  c_ladder_keep :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_valid && cmd_op == `RPK_MM_LADDER && !cmd_swap_t);

endmodule

bind rpk_mm rpk_mm_cov u_mm_cov (.*);
