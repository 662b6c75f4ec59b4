`include "rpk_defs.vh"

module rpk_job_watchdog_chk (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   alarm,
    input wire                   start,
    input wire                   fault_span,
    input wire [            1:0] phase_reg,
    input wire [`RPK_SPAN_W-1:0] elapsed_reg,
    input wire [`RPK_SPAN_W-1:0] target_reg
);

  localparam [1:0] P_IDLE = 2'd0;

  a_due_not_passed :
  assert property (@(posedge clk) disable iff (!rst_n)
      (phase_reg != P_IDLE) |-> (elapsed_reg <= target_reg))
  else $error("job_watchdog_chk: a phase ran past its due cycle");

  a_idle_after_alarm :
  assert property (@(posedge clk) disable iff (!rst_n) alarm |=> (phase_reg == P_IDLE))
  else $error("job_watchdog_chk: expectation kept after the alarm");

  a_quiet_in_alarm :
  assert property (@(posedge clk) disable iff (!rst_n) alarm |=> !fault_span)
  else $error("job_watchdog_chk: SPAN flagged after the alarm");

  a_no_start_in_alarm :
  assert property (@(posedge clk) disable iff (!rst_n) alarm |-> !start)
  else $error("job_watchdog_chk: validator start while the alarm is high");

endmodule

bind rpk_job_watchdog rpk_job_watchdog_chk u_job_watchdog_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .alarm      (alarm),
    .start      (start),
    .fault_span (fault_span),
    .phase_reg  (phase_reg),
    .elapsed_reg(elapsed_reg),
    .target_reg (target_reg)
);
