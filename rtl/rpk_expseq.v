`include "rpk_defs.vh"

module rpk_expseq (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    start,
    input  wire [   `RPK_OP_W-1:0] opcode,
    // the class is 1 to 8, and e is below 2^17
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`RPK_CLASS_W-1:0] job_class,
    input  wire [ `RPK_WORD_W-1:0] exp_word,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                    done,
    output wire [ `RPK_GATE_W-1:0] gate,
    output wire [ `RPK_GATE_W-1:0] gate_n,
    output wire                    fault_state,
    output wire                    fault_counter,
    output wire                    fault_bits,
    output wire                    cmd_valid,
    output wire [ `RPK_UNIT_W-1:0] cmd_unit,
    output wire [`RPK_CMDOP_W-1:0] cmd_op,
    output wire [    `RPK_M_W-1:0] cmd_m,
    output wire [ `RPK_OPM_AW-1:0] cmd_a,
    output wire [ `RPK_OPM_AW-1:0] cmd_b,
    output wire [ `RPK_OPM_AW-1:0] cmd_n,
    output wire [ `RPK_OPM_AW-1:0] cmd_d,
    output wire [  `RPK_SEL_W-1:0] cmd_sel,
    output wire                    cmd_swap_t,
    output wire                    cmd_swap_f,
    output wire [             1:0] cmd_yone,
    output wire                    cmd_imm,
    input  wire [  `RPK_UNITS-1:0] unit_done,
    input  wire [`RPK_LFLAG_W-1:0] rsp_flags,
    input  wire [ `RPK_WORD_W-1:0] rsp_w0,
    input  wire [ `RPK_WORD_W-1:0] rsp_wtop
);

  localparam STATE_W = 2;
  localparam [STATE_W-1:0] S_IDLE = 2'd0;
  localparam [STATE_W-1:0] S_ISSUE = 2'd1;
  localparam [STATE_W-1:0] S_WAIT = 2'd2;
  localparam [STATE_W-1:0] S_FINISH = 2'd3;

  localparam STEP_W = 3;
  localparam [STEP_W-1:0] STEP_CONST_W = 3'd0;
  localparam [STEP_W-1:0] STEP_LOAD_N = 3'd1;
  localparam [STEP_W-1:0] STEP_LOAD_W = 3'd2;
  localparam [STEP_W-1:0] STEP_R2 = 3'd3;
  localparam [STEP_W-1:0] STEP_LOAD_MSG = 3'd4;
  localparam [STEP_W-1:0] STEP_LADDER = 3'd5;
  localparam [STEP_W-1:0] STEP_OUT = 3'd6;

  // one conversion step ahead of the exponent bits
  localparam integer E_BITS = `RPK_PUB_E_BITS;
  localparam integer LADDERS = E_BITS + 1;
  localparam COUNT_W = 5;
  localparam integer LADDER_LAST = LADDERS - 1;
  localparam [COUNT_W-1:0] COUNT_LAST = LADDER_LAST[COUNT_W-1:0];
  localparam integer BITS_W = E_BITS + 2;

  localparam [`RPK_SEL_W-1:0] SEL_MOD = 1 << `RPK_SEL_N;
  localparam [`RPK_SEL_W-1:0] SEL_MSG = 1 << `RPK_SEL_XA;

  reg  [     STATE_W-1:0] state_reg;
  reg  [     STATE_W-1:0] state_n_reg;
  reg  [     STATE_W-1:0] state_next;
  reg  [      STEP_W-1:0] step_reg;
  reg  [      STEP_W-1:0] step_n_reg;
  reg  [      STEP_W-1:0] step_next;
  reg  [     COUNT_W-1:0] up_reg;
  reg  [     COUNT_W-1:0] down_reg;
  reg  [     COUNT_W-1:0] up_next;
  reg  [     COUNT_W-1:0] down_next;
  reg  [    `RPK_M_W-1:0] m_reg;
  reg  [    `RPK_M_W-1:0] m_n_reg;
  reg  [      BITS_W-1:0] bits_t_reg;
  reg  [      BITS_W-1:0] bits_f_reg;
  reg                     job_fault_reg;
  reg                     job_clean_reg;
  reg  [ `RPK_GATE_W-1:0] gate_reg;
  reg  [ `RPK_GATE_W-1:0] gate_n_reg;
  reg                     fault_state_reg;
  reg                     fault_counter_reg;

  reg  [ `RPK_UNIT_W-1:0] step_unit;
  reg  [`RPK_CMDOP_W-1:0] step_op;
  reg  [ `RPK_OPM_AW-1:0] step_a;
  reg  [ `RPK_OPM_AW-1:0] step_d;
  reg  [  `RPK_SEL_W-1:0] step_sel;
  reg  [             1:0] step_yone;

  wire                    state_mismatch;
  wire                    job_mismatch;
  wire                    counter_mismatch;
  wire [  `RPK_UNITS-1:0] step_mask;
  wire                    step_done;
  wire                    last_ladder;
  wire                    ladder;
  wire                    issue;
  wire                    swap_t;
  wire                    swap_f;
  wire                    private_op;
  wire                    start_public;
  wire                    start_private;
  wire                    private_done;
  wire                    private_finishing;
  wire                    private_active;
  wire                    private_pass;
  wire                    private_fault_state;
  wire                    private_fault_counter;
  wire                    private_valid;
  wire [ `RPK_UNIT_W-1:0] private_unit;
  wire [`RPK_CMDOP_W-1:0] private_op_code;
  wire [    `RPK_M_W-1:0] private_m;
  wire [ `RPK_OPM_AW-1:0] private_a;
  wire [ `RPK_OPM_AW-1:0] private_b;
  wire [ `RPK_OPM_AW-1:0] private_n;
  wire [ `RPK_OPM_AW-1:0] private_d;
  wire [  `RPK_SEL_W-1:0] private_sel;
  wire                    private_swap_t;
  wire                    private_swap_f;
  wire [             1:0] private_yone;
  wire                    private_imm;


  // the private operations run their own program, every other opcode the public one
  assign private_op = (opcode == `RPK_OP_RSA_CRT) || (opcode == `RPK_OP_DH_MODEXP);
  assign start_public = start && !private_op;
  assign start_private = start && private_op;

  assign state_mismatch = (state_reg != ~state_n_reg) || (step_reg != ~step_n_reg);
  assign job_mismatch = (m_reg != ~m_n_reg);
  assign counter_mismatch = (up_reg + down_reg) != COUNT_LAST;

  assign step_mask = {{(`RPK_UNITS - 1) {1'b0}}, 1'b1} << step_unit;
  assign step_done = |(unit_done & step_mask);
  assign last_ladder = (up_reg == COUNT_LAST);
  assign ladder = (step_reg == STEP_LADDER);
  assign issue = (state_reg == S_ISSUE);

  // sequencing
  always @(*) begin
    state_next = state_reg;
    step_next  = step_reg;
    case (state_reg)
      S_IDLE: begin
        if (start_public) begin
          state_next = S_ISSUE;
          step_next  = STEP_CONST_W;
        end
      end
      S_ISSUE: begin
        state_next = S_WAIT;
      end
      S_WAIT: begin
        if (step_done) begin
          if (step_reg == STEP_OUT) begin
            state_next = S_FINISH;
          end else if (ladder && !last_ladder) begin
            state_next = S_ISSUE;
          end else begin
            state_next = S_ISSUE;
            step_next  = step_reg + 1'b1;
          end
        end
      end
      default: begin
        state_next = S_IDLE;
      end
    endcase
  end

  // a broken pair drops the job, the fault monitor raises the alarm
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg   <= S_IDLE;
      state_n_reg <= ~S_IDLE;
      step_reg    <= STEP_CONST_W;
      step_n_reg  <= ~STEP_CONST_W;
    end else if (state_mismatch) begin
      state_reg   <= S_IDLE;
      state_n_reg <= ~S_IDLE;
      step_reg    <= STEP_CONST_W;
      step_n_reg  <= ~STEP_CONST_W;
    end else begin
      state_reg   <= state_next;
      state_n_reg <= ~state_next;
      step_reg    <= step_next;
      step_n_reg  <= ~step_next;
    end
  end

  // ladder counters, the down-counter is rebuilt from the up-counter after a mismatch
  always @(*) begin
    up_next   = up_reg;
    down_next = down_reg;
    if ((state_reg == S_IDLE) && start_public) begin
      up_next   = {COUNT_W{1'b0}};
      down_next = COUNT_LAST;
    end else if ((state_reg == S_WAIT) && ladder && step_done && !last_ladder) begin
      up_next   = up_reg + 1'b1;
      down_next = down_reg - 1'b1;
    end
    if (counter_mismatch) begin
      down_next = COUNT_LAST - up_next;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      up_reg   <= {COUNT_W{1'b0}};
      down_reg <= COUNT_LAST;
    end else begin
      up_reg   <= up_next;
      down_reg <= down_next;
    end
  end

  // exponent bits e[17] to e[-1], each rail shifted on its own
  always @(posedge clk) begin
    if (!rst_n) begin
      bits_t_reg <= {BITS_W{1'b0}};
      bits_f_reg <= {BITS_W{1'b1}};
    end else if ((state_reg == S_IDLE) && start_public) begin
      bits_t_reg <= {1'b0, exp_word[E_BITS-1:0], 1'b0};
      bits_f_reg <= ~{1'b0, exp_word[E_BITS-1:0], 1'b0};
    end else if ((state_reg == S_WAIT) && ladder && step_done) begin
      bits_t_reg <= {bits_t_reg[BITS_W-2:0], 1'b0};
      bits_f_reg <= {bits_f_reg[BITS_W-2:0], 1'b1};
    end
  end

  // swap of a step is e[j] ^ e[j-1]
  assign swap_t = ladder && (bits_t_reg[BITS_W-1] ^ bits_t_reg[BITS_W-2]);
  assign swap_f = !ladder || (bits_f_reg[BITS_W-1] ~^ bits_f_reg[BITS_W-2]);

  // job parameters, with complements
  always @(posedge clk) begin
    if (!rst_n) begin
      m_reg   <= {`RPK_M_W{1'b0}};
      m_n_reg <= {`RPK_M_W{1'b1}};
    end else if ((state_reg == S_IDLE) && start_public) begin
      m_reg   <= {job_class[3:0], 3'b000};
      m_n_reg <= ~{job_class[3:0], 3'b000};
    end
  end

  // release gate, both halves from their own flag
  always @(posedge clk) begin
    if (!rst_n) begin
      job_fault_reg <= 1'b1;
      job_clean_reg <= 1'b0;
    end else if ((state_reg == S_IDLE) && start_public) begin
      job_fault_reg <= (opcode != `RPK_OP_RSA_PUBLIC);
      job_clean_reg <= (opcode == `RPK_OP_RSA_PUBLIC);
    end else if (state_mismatch || counter_mismatch || job_mismatch) begin
      job_fault_reg <= 1'b1;
      job_clean_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      gate_reg   <= `RPK_GATE_SHUT;
      gate_n_reg <= ~`RPK_GATE_SHUT;
    end else if (start) begin
      gate_reg   <= `RPK_GATE_SHUT;
      gate_n_reg <= ~`RPK_GATE_SHUT;
    end else if (private_finishing) begin
      gate_reg   <= private_pass ? `RPK_GATE_OPEN : `RPK_GATE_SHUT;
      gate_n_reg <= private_pass ? ~`RPK_GATE_OPEN : ~`RPK_GATE_SHUT;
    end else if ((state_reg == S_WAIT) && (step_reg == STEP_OUT) && step_done) begin
      gate_reg   <= (job_fault_reg || state_mismatch || counter_mismatch || job_mismatch) ?
                    `RPK_GATE_SHUT : `RPK_GATE_OPEN;
      gate_n_reg <= (job_clean_reg && !state_mismatch && !counter_mismatch && !job_mismatch) ?
                    ~`RPK_GATE_OPEN : ~`RPK_GATE_SHUT;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      fault_state_reg   <= 1'b0;
      fault_counter_reg <= 1'b0;
    end else begin
      fault_state_reg   <= state_mismatch || job_mismatch;
      fault_counter_reg <= counter_mismatch;
    end
  end

  // private operations
  rpk_expseq_run u_run (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (start_private),
      .crt          (opcode == `RPK_OP_RSA_CRT),
      .job_class    (job_class),
      .done         (private_done),
      .finishing    (private_finishing),
      .active       (private_active),
      .pass         (private_pass),
      .fault_state  (private_fault_state),
      .fault_counter(private_fault_counter),
      .fault_bits   (fault_bits),
      .cmd_valid    (private_valid),
      .cmd_unit     (private_unit),
      .cmd_op       (private_op_code),
      .cmd_m        (private_m),
      .cmd_a        (private_a),
      .cmd_b        (private_b),
      .cmd_n        (private_n),
      .cmd_d        (private_d),
      .cmd_sel      (private_sel),
      .cmd_swap_t   (private_swap_t),
      .cmd_swap_f   (private_swap_f),
      .cmd_yone     (private_yone),
      .cmd_imm      (private_imm),
      .unit_done    (unit_done),
      .rsp_flags    (rsp_flags),
      .rsp_w0       (rsp_w0),
      .rsp_wtop     (rsp_wtop)
  );

  // schedule
  always @(*) begin
    step_unit = `RPK_UNIT_MM0;
    step_op   = `RPK_MM_LOAD;
    step_a    = `RPK_LAY_PUB_N;
    step_d    = `RPK_LAY_PUB_W;
    step_sel  = {`RPK_SEL_W{1'b0}};
    step_yone = 2'b00;
    case (step_reg)
      STEP_CONST_W: begin
        step_unit = `RPK_UNIT_CONST;
        step_op   = `RPK_CONST_W;
      end
      STEP_LOAD_N: begin
        step_sel = SEL_MOD;
      end
      STEP_LOAD_W: begin
        step_op = `RPK_MM_LOADW;
        step_a  = `RPK_LAY_PUB_W;
      end
      STEP_R2: begin
        step_unit = `RPK_UNIT_CONST;
        step_op   = `RPK_CONST_R2;
        step_d    = `RPK_LAY_PUB_SCR;
      end
      STEP_LOAD_MSG: begin
        step_a   = `RPK_LAY_PUB_MSG;
        step_sel = SEL_MSG;
      end
      STEP_LADDER: begin
        step_op   = `RPK_MM_LADDER;
        // context b forms R mod N on the conversion step
        step_yone = (up_reg == {COUNT_W{1'b0}}) ? 2'b10 : 2'b00;
      end
      default: begin
        step_op   = `RPK_MM_MUL_OUT;
        step_d    = `RPK_LAY_PUB_RES;
        step_yone = 2'b01;
      end
    endcase
  end

  assign cmd_valid = issue || private_valid;
  assign cmd_unit = private_active ? private_unit : step_unit;
  assign cmd_op = private_active ? private_op_code : step_op;
  assign cmd_m = private_active ? private_m : m_reg;
  assign cmd_a = private_active ? private_a : step_a;
  assign cmd_b = private_active ? private_b : `RPK_LAY_PUB_SCR;
  assign cmd_n = private_active ? private_n : `RPK_LAY_PUB_N;
  assign cmd_d = private_active ? private_d : step_d;
  assign cmd_sel = private_active ? private_sel : step_sel;
  assign cmd_swap_t = private_active ? private_swap_t : swap_t;
  assign cmd_swap_f = private_active ? private_swap_f : swap_f;
  assign cmd_yone = private_active ? private_yone : step_yone;
  assign cmd_imm = private_active && private_imm;

  assign done = (state_reg == S_FINISH) || private_done;
  assign gate = gate_reg;
  assign gate_n = gate_n_reg;
  assign fault_state = fault_state_reg || private_fault_state;
  assign fault_counter = fault_counter_reg || private_fault_counter;

endmodule
