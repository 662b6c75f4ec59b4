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
    input logic                    cmd_swap_t,
    input logic                    cmd_swap_f,
    input logic [             1:0] state_reg,
    input logic                    private_active,
    input logic                    job_mismatch
);

  localparam logic [1:0] S_IDLE = 2'd0;
  // constants, two loads, R^2, message load, 18 ladder steps and the output
  localparam int COMMANDS = 24;
  localparam int LADDERS = `RPK_PUB_E_BITS + 1;

  int issued;
  int ladders;
  logic public_job;

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      issued  <= 0;
      ladders <= 0;
    end else if (cmd_valid) begin
      issued <= issued + 1;
      if (cmd_unit == `RPK_UNIT_MM0 && cmd_op == `RPK_MM_LADDER) ladders <= ladders + 1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) public_job <= 1'b0;
    else if (start) public_job <= (opcode != `RPK_OP_RSA_CRT) && (opcode != `RPK_OP_DH_MODEXP);
  end

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    start |-> (state_reg == S_IDLE) && !private_active)
  else $error("sequencer started while running");

  a_start_opcode :
  assert property (@(posedge clk) disable iff (!rst_n)
    start |-> ((opcode == `RPK_OP_RSA_PUBLIC) || (opcode == `RPK_OP_RSA_CRT) ||
               (opcode == `RPK_OP_DH_MODEXP)) &&
              (job_class >= `RPK_CLASS_MIN) && (job_class <= `RPK_CLASS_MAX))
  else $error("sequencer started for opcode %0h class %0d", opcode, job_class);

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) done |=> !done);

  a_one_command :
  assert property (@(posedge clk) disable iff (!rst_n) (cmd_valid && public_job) |=> !cmd_valid);

  a_program_length :
  assert property (@(posedge clk) disable iff (!rst_n)
    (done && public_job) |-> (issued == COMMANDS) && (ladders == LADDERS))
  else $error("sequencer issued %0d commands, %0d ladder steps", issued, ladders);

  a_gate_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
    done |-> (gate_n == ~gate) && ((gate == `RPK_GATE_OPEN) || (gate == `RPK_GATE_SHUT)));

  a_job_pair :
  assert property (@(posedge clk) disable iff (!rst_n) !job_mismatch)
  else $error("public job length and its complement split");

endmodule

module rpk_expseq_run_chk (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    start,
    input logic                    crt,
    input logic [`RPK_CLASS_W-1:0] job_class,
    input logic                    done,
    input logic                    cmd_valid,
    input logic [ `RPK_UNIT_W-1:0] cmd_unit,
    input logic [`RPK_CMDOP_W-1:0] cmd_op,
    input logic [    `RPK_M_W-1:0] cmd_m,
    input logic [             6:0] busy_reg,
    input logic [             1:0] state_reg,
    input logic                    lane_done,
    input logic [ `RPK_XCAP_W-1:0] lane_cap_reg,
    input logic [`RPK_LFLAG_W-1:0] rsp_flags,
    input logic                    fault_bits,
    input logic                    finishing,
    input logic                    pass,
    input logic                    held_mismatch,
    input logic                    job_mismatch,
    input logic                    parity_split_reg,
    input logic                    fault_state
);

  int span;
  int first_span[2][16];
  logic job_crt;
  logic [3:0] job_l;

  initial begin
    for (int o = 0; o < 2; o++) for (int l = 0; l < 16; l++) first_span[o][l] = 0;
  end

  // nothing is recorded in reset, where done and the job fields are still random
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      span <= 0;
    end else if (start && (state_reg == 2'd0)) begin
      span  <= 0;
      job_crt <= crt;
      job_l <= job_class[3:0];
    end else begin
      span <= span + 1;
    end
    if (rst_n && done && first_span[job_crt][job_l] == 0) first_span[job_crt][job_l] <= span + 1;
  end

  // a unit gets a command only when the program saw its last done
  a_issue_idle :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid |-> !busy_reg[cmd_unit])
  else $error("private command to busy unit %0d", cmd_unit);

  // every command carries a length its unit takes, since a unit refuses any
  // other and never returns its done; the lanes and the constant unit take 1
  // to RPK_MAX_M words, a multiplier's product at least 4
  logic multiplier;
  logic length_free;
  logic length_legal;

  assign multiplier = (cmd_unit == `RPK_UNIT_MM0) || (cmd_unit == `RPK_UNIT_MM1);
  assign length_free = (cmd_unit == `RPK_UNIT_KEY) ||
                       ((cmd_unit == `RPK_UNIT_CONST) && (cmd_op == `RPK_CONST_W)) ||
                       (multiplier && (cmd_op == `RPK_MM_LOADW));
  assign length_legal = (cmd_m != '0) && (cmd_m <= `RPK_MAX_M) &&
                        (!multiplier || (cmd_op == `RPK_MM_LOAD) || (cmd_m >= 7'd4));

  a_cmd_length :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid |-> length_free || length_legal)
  else $error("private command to unit %0d op %0d with %0d words", cmd_unit, cmd_op, cmd_m);

  // each fetched field agrees with its complement outside an upset
  a_held_pair :
  assert property (@(posedge clk) disable iff (!rst_n) !held_mismatch)
  else $error("fetched instruction and its complement split");

  a_job_pair :
  assert property (@(posedge clk) disable iff (!rst_n) !job_mismatch)
  else $error("private job parameters and their complements split");

  // every fetched entry holds odd parity with its address outside an upset, and a failed
  // parity raises STATE and keeps the gate shut
  a_entry_parity :
  assert property (@(posedge clk) disable iff (!rst_n) !parity_split_reg)
  else $error("fetched entry fails its parity");

  a_parity_fault :
  assert property (@(posedge clk) disable iff (!rst_n) parity_split_reg |=> fault_state)
  else $error("entry parity failed without fault_state");

  a_parity_shut :
  assert property (@(posedge clk) disable iff (!rst_n) (finishing && parity_split_reg) |-> !pass)
  else $error("job passed in the cycle its entry parity failed");

  // a second formation that disagrees is a fault, and the job never passes
  logic twice_differs;
  logic twice_seen;

  assign twice_differs = lane_done && (lane_cap_reg == `RPK_XCAP_TWICE) && !rsp_flags[`RPK_LFLAG_EQ];

  always_ff @(posedge clk) begin
    if (!rst_n || (start && (state_reg == 2'd0))) twice_seen <= 1'b0;
    else if (twice_differs) twice_seen <= 1'b1;
  end

  a_twice_fault :
  assert property (@(posedge clk) disable iff (!rst_n) twice_differs |=> fault_bits)
  else $error("blinded exponent formed twice differs without fault_bits");

  a_twice_shut :
  assert property (@(posedge clk) disable iff (!rst_n) (finishing && twice_seen) |-> !pass)
  else $error("job passed after its blinded exponents differed");

  // every job of one opcode and class takes the same number of cycles
  a_fixed_span :
  assert property (@(posedge clk) disable iff (!rst_n)
    (done && (first_span[job_crt][job_l] != 0)) |-> (span + 1 == first_span[job_crt][job_l]))
  else $error("private span %0d, earlier job of the class took %0d", span + 1,
              first_span[job_crt][job_l]);

endmodule

bind rpk_expseq rpk_expseq_chk u_expseq_chk (.*);
bind rpk_expseq_run rpk_expseq_run_chk u_run_chk (.*);
