`include "rpk_defs.vh"

module rpk_validator_chk (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    start,
    input logic [   `RPK_OP_W-1:0] opcode,
    input logic [`RPK_CLASS_W-1:0] job_class,
    input logic                    done,
    input logic [  `RPK_ERR_W-1:0] err,
    input logic                    cmd_valid,
    input logic [             1:0] state_reg
);

  localparam logic [1:0] S_IDLE = 2'd0;
  localparam int COMMANDS = 3;

  int issued;

  always_ff @(posedge clk) begin
    if (!rst_n || start) issued <= 0;
    else if (cmd_valid) issued <= issued + 1;
  end

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> (state_reg == S_IDLE))
  else $error("validator started while running");

  // the decoder ends every other opcode with UNSUPPORTED
  a_start_public :
  assert property (@(posedge clk) disable iff (!rst_n)
    start |-> (opcode == `RPK_OP_RSA_PUBLIC) &&
              (job_class >= `RPK_CLASS_MIN) && (job_class <= `RPK_CLASS_MAX))
  else $error("validator started for opcode %0h class %0d", opcode, job_class);

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) done |=> !done);

  a_one_command :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid |=> !cmd_valid);

  a_program_length :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> (issued == COMMANDS))
  else $error("validator issued %0d commands", issued);

  a_err_code :
  assert property (@(posedge clk) disable iff (!rst_n)
    done |-> (err == `RPK_ERR_OK) || (err == `RPK_ERR_BAD_MODULUS) ||
             (err == `RPK_ERR_BAD_OPERAND) || (err == `RPK_ERR_BAD_EXPONENT));

endmodule

bind rpk_validator rpk_validator_chk u_validator_chk (.*);
