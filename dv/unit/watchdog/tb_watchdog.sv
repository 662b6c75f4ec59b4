`include "rpk_defs.vh"

module tb_watchdog (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    alarm,
    input  wire                    start,
    input  wire [   `RPK_OP_W-1:0] start_opcode,
    input  wire [`RPK_CLASS_W-1:0] start_class,
    input  wire                    start_ecc,
    input  wire                    val_done,
    input  wire                    exp_done,
    input  wire                    ecc_done,
    output wire                    fault_span,
    output wire                    fault_state,
    input  wire [   `RPK_OP_W-1:0] table_opcode,
    input  wire [`RPK_CLASS_W-1:0] table_class,
    output wire [ `RPK_SPAN_W-1:0] table_val,
    output wire [ `RPK_SPAN_W-1:0] table_seq,
    input  wire                    upset
);

  rpk_job_watchdog u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .alarm       (alarm),
      .start       (start),
      .start_opcode(start_opcode),
      .start_class (start_class),
      .start_ecc   (start_ecc),
      .val_done    (val_done),
      .exp_done    (exp_done),
      .ecc_done    (ecc_done),
      .fault_span  (fault_span),
      .fault_state (fault_state)
  );

  rpk_job_spans u_table (
      .opcode    (table_opcode),
      .class_code(table_class),
      .t_val     (table_val),
      .t_seq     (table_seq)
  );

  // an upset lands between clock edges
  always @(negedge clk) begin
    if (upset) begin
      u_dut.phase_n_reg[0] <= !u_dut.phase_n_reg[0];
    end
  end

endmodule
