`include "rpk_defs.vh"

module tb_faultmon (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire [             7:0] flags,
    output wire                    alarm,
    output wire [`RPK_CAUSE_W-1:0] alarm_cause,
    output wire                    zeroize,
    output wire                    clear,
    input  wire                    zeroize_busy,
    input  wire                    upset_en,
    input  wire [             3:0] upset_sel,
    input  wire [             2:0] upset_bit
);

  rpk_fault_mon u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .fault_state  (flags[7]),
      .fault_counter(flags[6]),
      .fault_swap   (flags[5]),
      .fault_ecc    (flags[4]),
      .fault_gate   (flags[3]),
      .fault_parity (flags[2]),
      .fault_cmd    (flags[1]),
      .fault_span   (flags[0]),
      .alarm        (alarm),
      .alarm_cause  (alarm_cause),
      .zeroize      (zeroize),
      .clear        (clear),
      .zeroize_busy (zeroize_busy)
  );

  // single-event upsets land between clock edges, one register bit at a time
  always @(negedge clk) begin
    if (upset_en) begin
      case (upset_sel)
        4'd0: u_dut.alarm_reg <= !u_dut.alarm_reg;
        4'd1: u_dut.alarm_n_reg <= !u_dut.alarm_n_reg;
        4'd2: u_dut.cause_reg[upset_bit] <= !u_dut.cause_reg[upset_bit];
        4'd3: u_dut.cause_n_reg[upset_bit] <= !u_dut.cause_n_reg[upset_bit];
        4'd4: u_dut.zeroize_reg <= !u_dut.zeroize_reg;
        4'd5: u_dut.zeroize_n_reg <= !u_dut.zeroize_n_reg;
        4'd6: u_dut.hold_reg[0] <= !u_dut.hold_reg[0];
        4'd7: u_dut.hold_n_reg[0] <= !u_dut.hold_n_reg[0];
        4'd8: u_dut.shown_reg <= !u_dut.shown_reg;
        default: u_dut.shown_n_reg <= !u_dut.shown_n_reg;
      endcase
    end
  end

endmodule
