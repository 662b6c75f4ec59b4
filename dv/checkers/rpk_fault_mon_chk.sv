`include "rpk_defs.vh"

module rpk_fault_mon_chk (
    input wire                    clk,
    input wire                    rst_n,
    input wire [             7:0] flags,
    input wire                    alarm,
    input wire [`RPK_CAUSE_W-1:0] alarm_cause,
    input wire                    zeroize,
    input wire                    clear,
    input wire                    zeroize_busy,
    input wire                    mismatch
);

  localparam CYCLE_W = 16;
  localparam [CYCLE_W-1:0] BOUND = `RPK_ZEROIZE_BOUND;
  localparam [CYCLE_W-1:0] HOLD_MIN = `RPK_FM_HOLD_MIN;

  reg [CYCLE_W-1:0] zeroize_cycles_reg;
  reg               past_mismatch_reg;
  reg               past_zeroize_reg;

  // length of the present zeroization, counting this cycle
  always @(posedge clk) begin
    past_mismatch_reg <= rst_n && mismatch;
    past_zeroize_reg  <= rst_n && zeroize;
    if (!rst_n || !zeroize || mismatch) begin
      zeroize_cycles_reg <= {CYCLE_W{1'b0}};
    end else if (zeroize_cycles_reg != {CYCLE_W{1'b1}}) begin
      zeroize_cycles_reg <= zeroize_cycles_reg + 1'b1;
    end
  end

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !alarm && (alarm_cause == `RPK_CAUSE_NONE) && !zeroize)
  else $error("fault_mon_chk: alarm or zeroize out of reset");

  a_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) alarm |=> alarm)
  else $error("fault_mon_chk: alarm fell before reset");

  a_flag_alarm :
  assert property (@(posedge clk) disable iff (!rst_n) (flags != 8'd0) |=> alarm)
  else $error("fault_mon_chk: fault flag without an alarm");

  a_cause_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      alarm |-> (alarm_cause >= `RPK_CAUSE_STATE) && (alarm_cause <= `RPK_CAUSE_SPAN))
  else $error("fault_mon_chk: alarm cause out of range");

  a_cause_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !alarm |-> (alarm_cause == `RPK_CAUSE_NONE))
  else $error("fault_mon_chk: cause without an alarm");

  a_cause_kept :
  assert property (@(posedge clk) disable iff (!rst_n) alarm && $past(
      alarm
  ) && !mismatch && !past_mismatch_reg |-> $stable(
      alarm_cause
  ))
  else $error("fault_mon_chk: alarm cause changed");

  a_zeroize_with_alarm :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(alarm) && !mismatch |-> zeroize)
  else $error("fault_mon_chk: alarm without zeroize");

  a_zeroize_cause :
  assert property (@(posedge clk) disable iff (!rst_n) zeroize && !mismatch |-> alarm)
  else $error("fault_mon_chk: zeroize without an alarm");

  a_zeroize_min :
  assert property (@(posedge clk) disable iff (!rst_n)
      zeroize && !mismatch && (zeroize_cycles_reg < HOLD_MIN - 1) |=> zeroize)
  else $error("fault_mon_chk: zeroize shorter than RPK_FM_HOLD_MIN");

  a_zeroize_busy :
  assert property (@(posedge clk) disable iff (!rst_n) zeroize && zeroize_busy && !mismatch |=> zeroize)
  else $error("fault_mon_chk: zeroize fell while a store was busy");

  // a mismatch while zeroize stays high drops it for exactly one cycle, so the stores see it rise
  a_zeroize_again_drop :
  assert property (@(posedge clk) disable iff (!rst_n)
      zeroize && past_zeroize_reg && mismatch |=> !zeroize || mismatch)
  else $error("fault_mon_chk: mismatch during a zeroization without a drop");

  a_zeroize_again_rise :
  assert property (@(posedge clk) disable iff (!rst_n)
      zeroize && past_zeroize_reg && mismatch ##1 !zeroize && !mismatch |=> zeroize)
  else $error("fault_mon_chk: zeroize did not rise again after its drop");

  a_zeroize_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      zeroize && !zeroize_busy && !mismatch && (zeroize_cycles_reg >= HOLD_MIN - 1) |=> !zeroize)
  else $error("fault_mon_chk: zeroize held after the stores were clear");

  a_clear_first :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(zeroize) |-> clear)
  else $error("fault_mon_chk: zeroization began without a clear");

  a_clear_in_zeroize :
  assert property (@(posedge clk) disable iff (!rst_n) clear |-> zeroize)
  else $error("fault_mon_chk: clear outside a zeroization");

  a_zeroize_bound :
  assert property (@(posedge clk) disable iff (!rst_n) zeroize_cycles_reg < BOUND)
  else $error("fault_mon_chk: zeroize longer than RPK_ZEROIZE_BOUND");

endmodule

bind rpk_fault_mon rpk_fault_mon_chk u_fault_mon_chk (
    .clk(clk),
    .rst_n(rst_n),
    .flags({
      fault_state, fault_counter, fault_swap, fault_ecc, fault_gate, fault_parity, fault_cmd, fault_span
    }),
    .alarm(alarm),
    .alarm_cause(alarm_cause),
    .zeroize(zeroize),
    .clear(clear),
    .zeroize_busy(zeroize_busy),
    .mismatch(mismatch)
);
