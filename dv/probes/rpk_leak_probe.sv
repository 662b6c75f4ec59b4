`include "rpk_defs.vh"

module rpk_leak_probe #(
    parameter int X_W     = 1,
    parameter int Y_W     = 1,
    parameter int T_W     = 1,
    parameter int SUM_W   = 1,
    parameter int CARRY_W = 1
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    cmd_valid,
    input logic [`RPK_CMDOP_W-1:0] cmd_op,
    input logic [    `RPK_M_W-1:0] cmd_m,
    input logic                    done,
    input logic [         X_W-1:0] op_x,
    input logic [         Y_W-1:0] op_y,
    input logic [         T_W-1:0] op_t,
    input logic [       SUM_W-1:0] acc_sum,
    input logic [     CARRY_W-1:0] acc_carry
);

  import "DPI-C" context function void rpk_leak_issue(
    input int     op,
    input int     m,
    input longint total
  );
  import "DPI-C" context function void rpk_leak_done(input longint total);

  logic   [    X_W-1:0] op_x_last;
  logic   [    Y_W-1:0] op_y_last;
  logic   [    T_W-1:0] op_t_last;
  logic   [  SUM_W-1:0] acc_sum_last;
  logic   [CARRY_W-1:0] acc_carry_last;
  longint               total;
  longint               distance;
  longint               total_now;

  // hamming distance of this cycle's values against the last cycle's
  always_comb begin
    distance = longint'($countones(op_x ^ op_x_last)) + longint'($countones(op_y ^ op_y_last)) +
        longint'($countones(op_t ^ op_t_last)) + longint'($countones(acc_sum ^ acc_sum_last)) +
        longint'($countones(acc_carry ^ acc_carry_last));
    total_now = total + distance;
  end

  // the bench takes an operation's sum as the running total at its done less the total at its issue
  always_ff @(posedge clk) begin
    op_x_last      <= op_x;
    op_y_last      <= op_y;
    op_t_last      <= op_t;
    acc_sum_last   <= acc_sum;
    acc_carry_last <= acc_carry;
    if (!rst_n) begin
      total <= 0;
    end else begin
      total <= total_now;
      if (cmd_valid) rpk_leak_issue(int'(cmd_op), int'(cmd_m), total_now);
      if (done) rpk_leak_done(total_now);
    end
  end

endmodule

bind rpk_mm rpk_leak_probe #(
    .X_W    ($bits(op_x_reg)),
    .Y_W    ($bits(op_y_reg)),
    .T_W    ($bits(op_t_reg)),
    .SUM_W  ($bits(acc_sum_reg)),
    .CARRY_W($bits(acc_carry_reg))
) u_leak_probe (
    .clk      (clk),
    .rst_n    (rst_n),
    .cmd_valid(cmd_valid),
    .cmd_op   (cmd_op),
    .cmd_m    (cmd_m),
    .done     (done),
    .op_x     (op_x_reg),
    .op_y     (op_y_reg),
    .op_t     (op_t_reg),
    .acc_sum  (acc_sum_reg),
    .acc_carry(acc_carry_reg)
);
