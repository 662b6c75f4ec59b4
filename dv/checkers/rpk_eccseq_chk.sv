`include "rpk_defs.vh"

module rpk_eccseq_chk (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    start,
    input logic [   `RPK_OP_W-1:0] opcode,
    input logic [`RPK_CLASS_W-1:0] curve,
    input logic                    done,
    input logic [ `RPK_GATE_W-1:0] gate,
    input logic [ `RPK_GATE_W-1:0] gate_n,
    input logic [  `RPK_ERR_W-1:0] err,
    input logic                    ladder_step,
    input logic                    cmd_valid,
    input logic [ `RPK_UNIT_W-1:0] cmd_unit,
    input logic [`RPK_CMDOP_W-1:0] cmd_op,
    input logic [  `RPK_SEL_W-1:0] cmd_sel,
    input logic [  `RPK_UNITS-1:0] unit_done,
    input logic                    frf_valid,
    input logic [   `RPK_FU_W-1:0] frf_unit,
    input logic [ `RPK_FUNITS-1:0] frf_done,
    input logic                    cap_valid,
    input logic                    cap_mm,
    input logic [             1:0] state_reg,
    input logic                    call_reg,
    input logic                    zeroize,
    input logic                    due_mismatch,
    input logic                    job_mismatch,
    input logic                    job_split_reg,
    input logic                    fault_state,
    input logic [             6:0] due_new  [0:1],
    input logic [             6:0] due_old  [0:1]
);

  localparam logic [1:0] S_IDLE = 2'd0;

  // units that take their next command in the cycle of their done
  localparam logic [`RPK_UNITS-1:0] PORT_FORWARD = 6'b000011;

  logic [  `RPK_UNITS-1:0] port_busy;
  logic [ `RPK_FUNITS-1:0] file_busy;
  int                      span;
  int                      steps;
  int                      first_span [0:3][1:4];
  logic [             1:0] job_kind;
  logic                    cmd_product;

  assign cmd_product = (cmd_unit <= 1) && (cmd_op == `RPK_MM_MUL);
  logic [             2:0] job_curve;

  initial begin
    for (int o = 0; o < 4; o++) for (int c = 1; c <= 4; c++) first_span[o][c] = 0;
  end

  // own record of the units in use, from the issues and the dones
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      port_busy <= '0;
      file_busy <= '0;
    end else begin
      port_busy <= (port_busy & ~unit_done) |
                   ({`RPK_UNITS{cmd_valid && !cmd_product}} & (`RPK_UNITS'(1) << cmd_unit));
      file_busy <= (file_busy & ~frf_done) |
                   ({`RPK_FUNITS{frf_valid}} & (`RPK_FUNITS'(1) << frf_unit));
    end
  end

  always_ff @(posedge clk) begin
    if (start && (state_reg == S_IDLE)) begin
      span       <= 0;
      steps      <= 0;
      job_kind   <= kind_of(opcode);
      job_curve  <= curve[2:0];
    end else begin
      span <= span + 1;
      if (ladder_step) steps <= steps + 1;
    end
    if (done && (first_span[job_kind][job_curve] == 0)) begin
      first_span[job_kind][job_curve] <= span + 1;
    end
  end

  // spans are kept per opcode: ecdh, x25519, ecdsa_sign, ecdsa_verify
  function automatic logic [1:0] kind_of(input logic [`RPK_OP_W-1:0] op);
    case (op)
      `RPK_OP_X25519: kind_of = 2'd1;
      `RPK_OP_ECDSA_SIGN: kind_of = 2'd2;
      `RPK_OP_ECDSA_VERIFY: kind_of = 2'd3;
      default: kind_of = 2'd0;
    endcase
  endfunction

  // ecdsa_verify runs two ladders
  function automatic int ladder_steps(input logic [2:0] c);
    case (c)
      3'd2: ladder_steps = 512;
      3'd3: ladder_steps = 640;
      3'd4: ladder_steps = 576;
      default: ladder_steps = 320;
    endcase
  endfunction

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> (state_reg == S_IDLE))
  else $error("ecc sequencer started while running");

  a_start_job :
  assert property (@(posedge clk) disable iff (!rst_n)
    start |-> (((opcode == `RPK_OP_ECDH) || (opcode == `RPK_OP_ECDSA_SIGN) ||
                (opcode == `RPK_OP_ECDSA_VERIFY)) && (curve >= `RPK_CURVE_P256) &&
               (curve <= `RPK_CURVE_P521)) ||
              ((opcode == `RPK_OP_X25519) && (curve == `RPK_CURVE_X25519)))
  else $error("ecc sequencer started for opcode %0h curve %0d", opcode, curve);

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) done |=> !done);

  a_gate_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
    done |-> (gate_n == ~gate) && ((gate == `RPK_GATE_OPEN) || (gate == `RPK_GATE_SHUT)));

  a_gate_code :
  assert property (@(posedge clk) disable iff (!rst_n)
    done |-> ((gate == `RPK_GATE_OPEN) == (err == `RPK_ERR_OK)))
  else $error("ecc gate %0h with code %0h", gate, err);

  // in-order issue, one command a cycle on one of the two ports
  a_one_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(cmd_valid && frf_valid));

  a_issue_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    (cmd_valid && !cmd_product) |->
        !port_busy[cmd_unit] || (unit_done[cmd_unit] && PORT_FORWARD[cmd_unit]))
  else $error("ecc command to busy unit %0d", cmd_unit);

  // a zeroize drops the commands in flight without their dones, and an upset due count
  // moves the cycle that the sequencer expects a done in
  logic zeroized;
  always_ff @(posedge clk) begin
    if (!rst_n) zeroized <= 1'b0;
    else if (start && (state_reg == S_IDLE)) zeroized <= 1'b0;
    else if (zeroize || due_mismatch) zeroized <= 1'b1;
  end

  // a multiplier holds two products at most, the third issues in the older one's done
  // cycle at the earliest, and any other command waits for both
  for (genvar u = 0; u < 2; u++) begin : g_products
    int held;
    always_ff @(posedge clk) begin
      if (!rst_n || zeroize) held <= 0;
      else held <= held + int'(cmd_valid && (cmd_unit == u)) - int'(unit_done[u]);
    end

    a_two_products :
    assert property (@(posedge clk) disable iff (!rst_n || zeroize || zeroized)
      (cmd_valid && (cmd_unit == u)) |-> (held - int'(unit_done[u]) < (cmd_product ? 2 : 1)))
    else $error("ecc command to multiplier %0d with %0d commands held", u, held);

    // the multiplier reports each product's done in the cycle that the sequencer counts to
    a_due_done :
    assert property (@(posedge clk) disable iff (!rst_n || zeroize || zeroized || due_mismatch)
      ((due_new[u] == 7'd1) || (due_old[u] == 7'd1)) |=> unit_done[u])
    else $error("multiplier %0d gave no done at its product's due cycle", u);
  end

  a_file_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    frf_valid |-> !file_busy[frf_unit] || frf_done[frf_unit])
  else $error("file command to busy unit %0d", frf_unit);

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    (state_reg == S_IDLE) |-> !cmd_valid && !frf_valid && !cap_valid);

  // a capture is armed by the product that streams into it
  a_capture_product :
  assert property (@(posedge clk) disable iff (!rst_n)
    cap_valid |-> cmd_valid && (cmd_op == `RPK_MM_MUL) && (cmd_unit == {2'b00, cap_mm}) &&
                  (cmd_sel == 5'd1 << `RPK_MV_FR));

  // job parameters agree with their complements outside an upset, and a split raises STATE
  a_job_pair :
  assert property (@(posedge clk) disable iff (!rst_n) !job_mismatch)
  else $error("ecc job parameters and their complements split");

  a_job_fault :
  assert property (@(posedge clk) disable iff (!rst_n) job_split_reg |=> fault_state)
  else $error("ecc job parameter split without fault_state");

  // every call of a shared program has returned by the end
  a_call_closed :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> !call_reg)
  else $error("ecc job ended inside a call");

  a_ladder_steps :
  assert property (@(posedge clk) disable iff (!rst_n)
    done |-> (steps == ladder_steps(job_curve) * ((job_kind == 2'd3) ? 2 : 1)))
  else $error("ecc job ran %0d ladder steps", steps);

  a_fixed_span :
  assert property (@(posedge clk) disable iff (!rst_n)
    (done && (first_span[job_kind][job_curve] != 0)) |->
        (span + 1 == first_span[job_kind][job_curve]))
  else $error("ecc span %0d, an earlier job of the curve took %0d", span + 1,
              first_span[job_kind][job_curve]);

endmodule

// the sequencer's data registers as after a clear, for the unit bench after zeroize
module rpk_eccseq_bits_chk (
    input logic [`RPK_WORD_W-1:0] next_reg,
    input logic [`RPK_WORD_W-1:0] word_t_reg,
    input logic [`RPK_WORD_W-1:0] word_f_reg,
    input logic [`RPK_WORD_W-1:0] used_reg,
    input logic [`RPK_WORD_W-1:0] spent_reg,
    input logic [            4:0] kbit_t_reg,
    input logic [            4:0] kbit_f_reg,
    input logic                   prev_t_reg,
    input logic                   ubit_t_reg
);

  logic seq_data_zero  /* verilator public */;

  assign seq_data_zero = (next_reg == '0) && (word_t_reg == '0) && (word_f_reg == '1) &&
                         (used_reg == '0) && (spent_reg == '0) && (kbit_t_reg == '0) &&
                         (kbit_f_reg == '1) && !prev_t_reg && !ubit_t_reg;

endmodule

bind rpk_eccseq rpk_eccseq_chk u_eccseq_chk (.*);
bind rpk_eccseq_bits rpk_eccseq_bits_chk u_bits_chk (.*);
