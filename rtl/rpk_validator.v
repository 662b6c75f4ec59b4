`include "rpk_defs.vh"

module rpk_validator (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    start,
    input  wire [   `RPK_OP_W-1:0] opcode,
    // the class is 1 to 8
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`RPK_CLASS_W-1:0] job_class,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                    done,
    output wire [  `RPK_ERR_W-1:0] err,
    output wire [ `RPK_WORD_W-1:0] exp_word,
    output wire                    fault_state,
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
    // every check runs on lane 0 and reads only some response bits
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [  `RPK_UNITS-1:0] unit_done,
    input  wire [`RPK_LFLAG_W-1:0] rsp_flags,
    input  wire [ `RPK_WORD_W-1:0] rsp_w0,
    input  wire [ `RPK_WORD_W-1:0] rsp_wtop
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam STATE_W = 2;
  localparam [STATE_W-1:0] S_IDLE = 2'd0;
  localparam [STATE_W-1:0] S_ISSUE = 2'd1;
  localparam [STATE_W-1:0] S_WAIT = 2'd2;
  localparam [STATE_W-1:0] S_FINISH = 2'd3;

  localparam STEP_W = 2;
  localparam [STEP_W-1:0] STEP_MODULUS = 2'd0;
  localparam [STEP_W-1:0] STEP_OPERAND = 2'd1;
  localparam [STEP_W-1:0] STEP_EXPONENT = 2'd2;
  localparam [STEP_W-1:0] STEP_LAST = STEP_EXPONENT;

  localparam integer E_WORDS = `RPK_PUB_E_WORDS;
  localparam integer E_BITS = `RPK_PUB_E_BITS;
  localparam [`RPK_M_W-1:0] E_M = E_WORDS[`RPK_M_W-1:0];

  reg  [     STATE_W-1:0] state_reg;
  reg  [     STATE_W-1:0] state_n_reg;
  reg  [     STATE_W-1:0] state_next;
  reg  [      STEP_W-1:0] step_reg;
  reg  [      STEP_W-1:0] step_n_reg;
  reg  [      STEP_W-1:0] step_next;
  reg  [    `RPK_M_W-1:0] m_reg;
  reg                     public_reg;
  reg                     bad_modulus_reg;
  reg                     bad_operand_reg;
  reg                     bad_exponent_reg;
  reg  [ `RPK_WORD_W-1:0] exp_word_reg;
  reg                     fault_state_reg;

  reg  [`RPK_CMDOP_W-1:0] step_op;
  reg  [    `RPK_M_W-1:0] step_m;
  reg  [ `RPK_OPM_AW-1:0] step_a;

  wire                    mismatch;
  wire                    lane_done;
  wire                    modulus_fail;
  wire                    operand_fail;
  wire                    exponent_fail;

  // state pair check
  assign mismatch  = (state_reg != ~state_n_reg) || (step_reg != ~step_n_reg);

  assign lane_done = unit_done[`RPK_UNIT_LANE0];

  // sequencing
  always @(*) begin
    state_next = state_reg;
    step_next  = step_reg;
    case (state_reg)
      S_IDLE: begin
        if (start) begin
          state_next = S_ISSUE;
          step_next  = STEP_MODULUS;
        end
      end
      S_ISSUE: begin
        state_next = S_WAIT;
      end
      S_WAIT: begin
        if (lane_done) begin
          if (step_reg == STEP_LAST) begin
            state_next = S_FINISH;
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
      step_reg    <= STEP_MODULUS;
      step_n_reg  <= ~STEP_MODULUS;
    end else if (mismatch) begin
      state_reg   <= S_IDLE;
      state_n_reg <= ~S_IDLE;
      step_reg    <= STEP_MODULUS;
      step_n_reg  <= ~STEP_MODULUS;
    end else begin
      state_reg   <= state_next;
      state_n_reg <= ~state_next;
      step_reg    <= step_next;
      step_n_reg  <= ~step_next;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      fault_state_reg <= 1'b0;
    end else begin
      fault_state_reg <= mismatch;
    end
  end

  // job parameters
  always @(posedge clk) begin
    if (!rst_n) begin
      m_reg      <= {`RPK_M_W{1'b0}};
      public_reg <= 1'b0;
    end else if (start && (state_reg == S_IDLE)) begin
      m_reg      <= {job_class[3:0], 3'b000};
      public_reg <= (opcode == `RPK_OP_RSA_PUBLIC);
    end
  end

  // check results
  assign modulus_fail = !rsp_w0[0] || !(rsp_wtop[`RPK_WORD_W-1] || rsp_wtop[`RPK_WORD_W-2]);
  assign operand_fail = !rsp_flags[`RPK_LFLAG_LT];
  assign exponent_fail = !rsp_w0[0] || (|rsp_w0[`RPK_WORD_W-1:E_BITS]) ||
                         rsp_flags[`RPK_LFLAG_REST_NZ] || !(|rsp_w0[E_BITS-1:1]);

  always @(posedge clk) begin
    if (!rst_n) begin
      bad_modulus_reg  <= 1'b0;
      bad_operand_reg  <= 1'b0;
      bad_exponent_reg <= 1'b0;
      exp_word_reg     <= {`RPK_WORD_W{1'b0}};
    end else if (start && (state_reg == S_IDLE)) begin
      bad_modulus_reg  <= 1'b0;
      bad_operand_reg  <= 1'b0;
      bad_exponent_reg <= 1'b0;
    end else if ((state_reg == S_WAIT) && lane_done) begin
      case (step_reg)
        STEP_MODULUS: bad_modulus_reg <= modulus_fail;
        STEP_OPERAND: bad_operand_reg <= operand_fail;
        default: begin
          bad_exponent_reg <= exponent_fail;
          exp_word_reg     <= rsp_w0;
        end
      endcase
    end
  end

  // check program
  always @(*) begin
    case (step_reg)
      STEP_MODULUS: begin
        step_op = `RPK_LANE_PROBE;
        step_m  = m_reg;
        step_a  = `RPK_LAY_PUB_N;
      end
      STEP_OPERAND: begin
        step_op = `RPK_LANE_CMP;
        step_m  = m_reg;
        step_a  = `RPK_LAY_PUB_MSG;
      end
      default: begin
        step_op = `RPK_LANE_PROBE;
        step_m  = E_M;
        step_a  = `RPK_LAY_PUB_E;
      end
    endcase
  end

  assign cmd_valid = (state_reg == S_ISSUE);
  assign cmd_unit = `RPK_UNIT_LANE0;
  assign cmd_op = step_op;
  assign cmd_m = step_m;
  assign cmd_a = step_a;
  assign cmd_b = `RPK_LAY_PUB_N;
  assign cmd_n = `RPK_LAY_PUB_N;
  assign cmd_d = `RPK_LAY_PUB_SCR;
  assign cmd_sel = {`RPK_SEL_W{1'b0}};
  assign cmd_swap_t = 1'b0;
  assign cmd_swap_f = 1'b1;
  assign cmd_yone = 2'b00;
  assign cmd_imm = 1'b0;

  // first failing check in the order of the error table
  assign done = (state_reg == S_FINISH);
  assign err = !public_reg ? `RPK_ERR_UNSUPPORTED :
               bad_modulus_reg ? `RPK_ERR_BAD_MODULUS :
               bad_operand_reg ? `RPK_ERR_BAD_OPERAND :
               bad_exponent_reg ? `RPK_ERR_BAD_EXPONENT : `RPK_ERR_OK;
  assign exp_word = exp_word_reg;
  assign fault_state = fault_state_reg;

endmodule
