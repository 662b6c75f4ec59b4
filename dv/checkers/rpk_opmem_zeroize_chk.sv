`include "rpk_defs.vh"

module rpk_opmem_zeroize_chk (
    input logic clk,
    input logic rst_n,
    input logic zeroize,
    input logic zeroize_busy,
    input logic zeroize_seen_reg
);

  logic watch_reg;
  int   count_reg;

  // the pass after reset and after every rising zeroize is timed until it ends
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_reg <= 1'b1;
      count_reg <= 0;
    end else if (zeroize && !zeroize_seen_reg) begin
      watch_reg <= 1'b1;
      count_reg <= 1;
    end else if (watch_reg && !zeroize_busy) begin
      watch_reg <= 1'b0;
    end else if (watch_reg) begin
      count_reg <= count_reg + 1;
    end
  end

  a_zeroize_bound :
  assert property (@(posedge clk) disable iff (!rst_n) watch_reg |-> count_reg <= `RPK_ZEROIZE_BOUND)
  else $error("operand memory zeroization past its bound");

endmodule

bind rpk_opmem rpk_opmem_zeroize_chk u_opmem_zeroize_chk (.*);
