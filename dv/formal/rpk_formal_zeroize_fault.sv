`include "rpk_defs.vh"

module rpk_formal_zeroize_fault (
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
    input logic zeroize_busy
);

  localparam int CNT_W = 4;
  localparam logic [CNT_W-1:0] IDLE_MAX = `RPK_FM_HOLD_MIN + 1;

  logic                    init_reg = 1'b1;
  logic                    flagged_reg;
  logic [       CNT_W-1:0] idle_reg;

  logic                    alarm;
  logic [`RPK_CAUSE_W-1:0] alarm_cause;
  logic                    zeroize;
  logic                    flagged;

  always @(posedge clk) begin
    init_reg <= 1'b0;
    if (init_reg) begin
      assume (!rst_n);
    end
  end

  rpk_fault_mon u_fault_mon (
      .clk          (clk),
      .rst_n        (rst_n),
      .fault_state  (fault_state),
      .fault_counter(fault_counter),
      .fault_swap   (fault_swap),
      .fault_ecc    (fault_ecc),
      .fault_gate   (fault_gate),
      .fault_parity (fault_parity),
      .fault_cmd    (fault_cmd),
      .fault_span   (fault_span),
      .alarm        (alarm),
      .alarm_cause  (alarm_cause),
      .zeroize      (zeroize),
      .zeroize_busy (zeroize_busy)
  );

  assign flagged = fault_state || fault_counter || fault_swap || fault_ecc || fault_gate ||
      fault_parity || fault_cmd || fault_span;

  always @(posedge clk) begin
    if (!rst_n) begin
      flagged_reg <= 1'b0;
      idle_reg    <= {CNT_W{1'b0}};
    end else begin
      flagged_reg <= flagged && !alarm;
      idle_reg    <= (zeroize && !zeroize_busy) ? idle_reg + 1'b1 : {CNT_W{1'b0}};
    end
  end

  // the first fault raises the alarm and starts zeroization in the next cycle
  always @(posedge clk) begin
    if (rst_n && flagged_reg) begin
      assert (alarm && zeroize);
    end
  end

  // zeroize stays high while a store is busy and ends soon after the last one
  always @(posedge clk) begin
    if (rst_n) begin
      assert (idle_reg <= IDLE_MAX);
      assert (!alarm || (alarm_cause != `RPK_CAUSE_NONE));
    end
  end

endmodule
