`include "rpk_defs.vh"

module rpk_fault_zeroize_chk (
    input logic clk,
    input logic rst_n,
    input logic fault_state,
    input logic fault_counter,
    input logic fault_swap,
    input logic fault_ecc,
    input logic fault_gate,
    input logic fault_parity,
    input logic fault_cmd,
    input logic fault_span,
    input logic alarm,
    input logic zeroize,
    input logic zeroize_busy
);

  localparam int IDLE_MAX = `RPK_FM_HOLD_MIN + 1;

  logic flagged;
  int   idle_reg;

  assign flagged = fault_state || fault_counter || fault_swap || fault_ecc || fault_gate ||
      fault_parity || fault_cmd || fault_span;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      idle_reg <= 0;
    end else begin
      idle_reg <= (zeroize && !zeroize_busy) ? idle_reg + 1 : 0;
    end
  end

  a_fault_starts_zeroize :
  assert property (@(posedge clk) disable iff (!rst_n) flagged && !alarm |=> alarm && zeroize)
  else $error("fault without alarm and zeroize in the next cycle");

  a_zeroize_ends :
  assert property (@(posedge clk) disable iff (!rst_n) idle_reg <= IDLE_MAX)
  else $error("zeroize held after the stores finished");

endmodule

bind rpk_fault_mon rpk_fault_zeroize_chk u_fault_zeroize_chk (.*);
