`include "rpk_defs.vh"

module rpk_expseq_chk (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    start,
    input logic [   `RPK_OP_W-1:0] opcode,
    input logic [`RPK_CLASS_W-1:0] job_class,
    input logic                    done,
    input logic [ `RPK_GATE_W-1:0] gate,
    input logic [ `RPK_GATE_W-1:0] gate_n,
    input logic                    cmd_valid,
    input logic [ `RPK_UNIT_W-1:0] cmd_unit,
    input logic [`RPK_CMDOP_W-1:0] cmd_op,
    input logic [             1:0] state_reg
);

  localparam logic [1:0] S_IDLE = 2'd0;
  // constants, two loads, R^2, message load, 18 ladder steps and the output
  localparam int COMMANDS = 24;
  localparam int LADDERS = `RPK_PUB_E_BITS + 1;

  int issued;
  int ladders;

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      issued  <= 0;
      ladders <= 0;
    end else if (cmd_valid) begin
      issued <= issued + 1;
      if (cmd_unit == `RPK_UNIT_MM0 && cmd_op == `RPK_MM_LADDER) ladders <= ladders + 1;
    end
  end

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> (state_reg == S_IDLE))
  else $error("sequencer started while running");

  a_start_public :
  assert property (@(posedge clk) disable iff (!rst_n)
    start |-> (opcode == `RPK_OP_RSA_PUBLIC) &&
              (job_class >= `RPK_CLASS_MIN) && (job_class <= `RPK_CLASS_MAX))
  else $error("sequencer started for opcode %0h class %0d", opcode, job_class);

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) done |=> !done);

  a_one_command :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid |=> !cmd_valid);

  a_program_length :
  assert property (@(posedge clk) disable iff (!rst_n)
    done |-> (issued == COMMANDS) && (ladders == LADDERS))
  else $error("sequencer issued %0d commands, %0d ladder steps", issued, ladders);

  a_gate_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
    done |-> (gate_n == ~gate) && ((gate == `RPK_GATE_OPEN) || (gate == `RPK_GATE_SHUT)));

endmodule

bind rpk_expseq rpk_expseq_chk u_expseq_chk (.*);
