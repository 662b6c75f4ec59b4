`include "rpk_defs.vh"

module rpk_fault_mon (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    fault_state,
    input  wire                    fault_counter,
    input  wire                    fault_swap,
    input  wire                    fault_ecc,
    input  wire                    fault_gate,
    input  wire                    fault_parity,
    input  wire                    fault_cmd,
    input  wire                    fault_span,
    output wire                    alarm,
    output wire [`RPK_CAUSE_W-1:0] alarm_cause,
    output wire                    zeroize,
    output wire                    clear,
    input  wire                    zeroize_busy
);

  localparam HOLD_W = $clog2(`RPK_FM_HOLD_MIN + 1);
  localparam [HOLD_W-1:0] HOLD_LAST = `RPK_FM_HOLD_MIN - 1;
  localparam [HOLD_W-1:0] HOLD_ONE = 1;
  localparam [HOLD_W-1:0] HOLD_FIRST = 0;
  localparam [HOLD_W-1:0] HOLD_AGAIN = {HOLD_W{1'b1}};

  // every register has a complemented twin
  reg                     alarm_reg;
  reg                     alarm_n_reg;
  reg  [`RPK_CAUSE_W-1:0] cause_reg;
  reg  [`RPK_CAUSE_W-1:0] cause_n_reg;
  reg                     zeroize_reg;
  reg                     zeroize_n_reg;
  reg  [      HOLD_W-1:0] hold_reg;
  reg  [      HOLD_W-1:0] hold_n_reg;
  reg                     shown_reg;
  reg                     shown_n_reg;

  reg  [`RPK_CAUSE_W-1:0] cause_first;
  reg                     alarm_next;
  reg  [`RPK_CAUSE_W-1:0] cause_next;
  reg                     zeroize_next;
  reg  [      HOLD_W-1:0] hold_next;

  wire                    mismatch;
  wire                    flagged;
  wire                    alarm_on;
  wire                    zeroize_on;
  wire                    shown_on;
  wire                    cause_kept;
  wire                    hold_over;

  // self check
  assign mismatch = (alarm_reg == alarm_n_reg) || (cause_reg != ~cause_n_reg) ||
                    (zeroize_reg == zeroize_n_reg) || (hold_reg != ~hold_n_reg) ||
                    (shown_reg == shown_n_reg);

  // either rail raising the alarm or zeroize is enough
  assign alarm_on = alarm_reg || !alarm_n_reg;
  assign zeroize_on = zeroize_reg || !zeroize_n_reg;
  assign shown_on = shown_reg || !shown_n_reg;

  // lowest code first
  assign flagged = mismatch || fault_state || fault_counter || fault_swap || fault_ecc ||
                   fault_gate || fault_parity || fault_cmd || fault_span;

  always @(*) begin
    if (mismatch || fault_state) begin
      cause_first = `RPK_CAUSE_STATE;
    end else if (fault_counter) begin
      cause_first = `RPK_CAUSE_COUNTER;
    end else if (fault_swap) begin
      cause_first = `RPK_CAUSE_SWAP;
    end else if (fault_ecc) begin
      cause_first = `RPK_CAUSE_ECC;
    end else if (fault_gate) begin
      cause_first = `RPK_CAUSE_GATE;
    end else if (fault_parity) begin
      cause_first = `RPK_CAUSE_PARITY;
    end else if (fault_cmd) begin
      cause_first = `RPK_CAUSE_CMD;
    end else if (fault_span) begin
      cause_first = `RPK_CAUSE_SPAN;
    end else begin
      cause_first = `RPK_CAUSE_NONE;
    end
  end

  // the first cause stays; a cause upset after the alarm reads as STATE
  assign cause_kept = (cause_reg == ~cause_n_reg) && (cause_reg != `RPK_CAUSE_NONE);
  assign hold_over  = hold_reg >= HOLD_LAST;

  always @(*) begin
    alarm_next   = alarm_on || flagged;
    cause_next   = cause_reg;
    zeroize_next = zeroize_on;
    hold_next    = hold_reg;

    if (!alarm_on) begin
      cause_next = cause_first;
    end else if (!cause_kept) begin
      cause_next = `RPK_CAUSE_STATE;
    end

    // a mismatch zeroizes again, since the stores' state is no longer known
    if ((flagged && !alarm_on) || mismatch) begin
      zeroize_next = 1'b1;
      hold_next    = {HOLD_W{1'b0}};
    end else if (hold_reg == HOLD_AGAIN) begin
      zeroize_next = 1'b1;
      hold_next    = {HOLD_W{1'b0}};
    end else if (zeroize_on) begin
      if (hold_over && !zeroize_busy) begin
        zeroize_next = 1'b0;
      end else if (!hold_over) begin
        hold_next = hold_reg + HOLD_ONE;
      end
    end

    // The stores start a sweep on a rising zeroize, so a mismatch while zeroize was already
    // high drops it for one cycle before it rises again.
    if (mismatch && zeroize_on && shown_on) begin
      zeroize_next = 1'b0;
      hold_next    = HOLD_AGAIN;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      alarm_reg     <= 1'b0;
      alarm_n_reg   <= 1'b1;
      cause_reg     <= `RPK_CAUSE_NONE;
      cause_n_reg   <= ~`RPK_CAUSE_NONE;
      zeroize_reg   <= 1'b0;
      zeroize_n_reg <= 1'b1;
      hold_reg      <= {HOLD_W{1'b0}};
      hold_n_reg    <= {HOLD_W{1'b1}};
      shown_reg     <= 1'b0;
      shown_n_reg   <= 1'b1;
    end else begin
      alarm_reg     <= alarm_next;
      alarm_n_reg   <= !alarm_next;
      cause_reg     <= cause_next;
      cause_n_reg   <= ~cause_next;
      zeroize_reg   <= zeroize_next;
      zeroize_n_reg <= !zeroize_next;
      hold_reg      <= hold_next;
      hold_n_reg    <= ~hold_next;
      shown_reg     <= zeroize_on;
      shown_n_reg   <= !zeroize_on;
    end
  end

  // outputs are low while reset is asserted
  assign alarm = rst_n && alarm_on;
  assign alarm_cause = !alarm ? `RPK_CAUSE_NONE : cause_kept ? cause_reg : `RPK_CAUSE_STATE;
  assign zeroize = rst_n && zeroize_on;

  // Units that clear in one cycle but report busy for as long as their input is high take this
  // first cycle of each zeroization, so that their busy can join the hold without a loop. A
  // mismatch clears at once, since an upset rail may raise zeroize with the hold already counted.
  assign clear = zeroize && ((hold_reg == HOLD_FIRST) || mismatch);

endmodule
