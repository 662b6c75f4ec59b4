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
    input  wire                    key_inline,
    output wire                    done,
    output wire [  `RPK_ERR_W-1:0] err,
    output wire                    poison,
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
    // checks run on lane 0 and the key store, and read only some response bits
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

  localparam STEP_W = 5;
  localparam [STEP_W-1:0] STEP_FIRST = 5'd0;

  localparam PROG_W = 3;
  localparam [PROG_W-1:0] PROG_PUB = 3'd0;
  localparam [PROG_W-1:0] PROG_CRT = 3'd1;
  localparam [PROG_W-1:0] PROG_DH = 3'd2;
  localparam [PROG_W-1:0] PROG_ECC = 3'd3;
  localparam [PROG_W-1:0] PROG_NONE = 3'd4;

  localparam [STEP_W-1:0] LAST_PUB = 5'd2;
  localparam [STEP_W-1:0] LAST_CRT = 5'd26;
  localparam [STEP_W-1:0] LAST_DH = 5'd16;

  // vector lengths of a step
  localparam [1:0] LEN_FULL = 2'd0;
  localparam [1:0] LEN_HALF = 2'd1;
  localparam [1:0] LEN_ONE = 2'd2;
  localparam [1:0] LEN_TWO = 2'd3;

  // what a step's response decides
  localparam CHECK_W = 4;
  localparam [CHECK_W-1:0] CK_NONE = 4'd0;
  localparam [CHECK_W-1:0] CK_MODULUS = 4'd1;
  localparam [CHECK_W-1:0] CK_BELOW = 4'd2;
  localparam [CHECK_W-1:0] CK_EXPONENT = 4'd3;
  localparam [CHECK_W-1:0] CK_AT_LEAST2 = 4'd4;
  localparam [CHECK_W-1:0] CK_NO_BORROW = 4'd5;
  localparam [CHECK_W-1:0] CK_PRIME = 4'd6;
  localparam [CHECK_W-1:0] CK_NONZERO = 4'd7;
  localparam [CHECK_W-1:0] CK_SEC_AT_LEAST2 = 4'd8;
  localparam [CHECK_W-1:0] CK_SEC_NO_BORROW = 4'd9;
  localparam [CHECK_W-1:0] CK_SEC_BELOW = 4'd10;

  localparam integer E_BITS = `RPK_PUB_E_BITS;
  localparam [`RPK_OPM_AW-1:0] DUMMY = `RPK_LAY_PRV_SCR;
  localparam [`RPK_OPM_AW-1:0] DIFF = `RPK_LAY_PRV_SCR + `RPK_VEC_WORDS;

  reg  [     STATE_W-1:0] state_reg;
  reg  [     STATE_W-1:0] state_n_reg;
  reg  [     STATE_W-1:0] state_next;
  reg  [      STEP_W-1:0] step_reg;
  reg  [      STEP_W-1:0] step_n_reg;
  reg  [      STEP_W-1:0] step_next;
  reg  [      PROG_W-1:0] prog_reg;
  reg                     wide_e_reg;
  reg  [    `RPK_M_W-1:0] m_reg;
  reg  [    `RPK_M_W-1:0] half_reg;
  reg                     bad_modulus_reg;
  reg                     bad_operand_reg;
  reg                     bad_exponent_reg;
  reg                     clean_reg;
  reg                     poison_reg;
  reg  [ `RPK_WORD_W-1:0] exp_word_reg;
  reg                     fault_state_reg;

  // step decode
  reg  [ `RPK_UNIT_W-1:0] step_unit;
  reg  [`RPK_CMDOP_W-1:0] step_op;
  reg  [             1:0] step_len;
  reg  [ `RPK_OPM_AW-1:0] step_a;
  reg  [ `RPK_OPM_AW-1:0] step_b;
  reg  [ `RPK_OPM_AW-1:0] step_d;
  reg  [     CHECK_W-1:0] step_check;
  reg  [      STEP_W-1:0] step_last;

  wire                    mismatch;
  wire                    step_done;
  wire                    public_fail;
  wire                    start_ecc;

  // state pair check
  assign mismatch = (state_reg != ~state_n_reg) || (step_reg != ~step_n_reg);

  // every step runs on lane 0 or the key store
  assign step_done = (step_unit == `RPK_UNIT_KEY) ? unit_done[`RPK_UNIT_KEY] :
                                                   unit_done[`RPK_UNIT_LANE0];
  // the ecc sequencer runs every check of its own jobs
  assign start_ecc = (opcode == `RPK_OP_ECDSA_SIGN) || (opcode == `RPK_OP_ECDSA_VERIFY) ||
                     (opcode == `RPK_OP_ECDH) || (opcode == `RPK_OP_X25519);
  assign public_fail = bad_modulus_reg || bad_operand_reg || bad_exponent_reg;

  // sequencing
  always @(*) begin
    state_next = state_reg;
    step_next  = step_reg;
    case (state_reg)
      S_IDLE: begin
        if (start) begin
          state_next = start_ecc ? S_FINISH : S_ISSUE;
          step_next  = STEP_FIRST;
        end
      end
      S_ISSUE: begin
        state_next = S_WAIT;
      end
      S_WAIT: begin
        if (step_done) begin
          if (step_reg == step_last) begin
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
      step_reg    <= STEP_FIRST;
      step_n_reg  <= ~STEP_FIRST;
    end else if (mismatch) begin
      state_reg   <= S_IDLE;
      state_n_reg <= ~S_IDLE;
      step_reg    <= STEP_FIRST;
      step_n_reg  <= ~STEP_FIRST;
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
      m_reg    <= {`RPK_M_W{1'b0}};
      half_reg <= {`RPK_M_W{1'b0}};
      prog_reg <= PROG_NONE;
    end else if (start && (state_reg == S_IDLE)) begin
      m_reg    <= {job_class[3:0], 3'b000};
      half_reg <= {1'b0, job_class[3:0], 2'b00};
      case (opcode)
        `RPK_OP_RSA_PUBLIC: prog_reg <= PROG_PUB;
        `RPK_OP_RSA_CRT:    prog_reg <= PROG_CRT;
        `RPK_OP_DH_MODEXP:  prog_reg <= PROG_DH;
        default:            prog_reg <= start_ecc ? PROG_ECC : PROG_NONE;
      endcase
    end
  end

  // the job's key source is known from its first command on
  always @(posedge clk) begin
    if (!rst_n) begin
      wide_e_reg <= 1'b0;
    end else if ((state_reg == S_ISSUE) && (step_reg == STEP_FIRST)) begin
      wide_e_reg <= (prog_reg == PROG_PUB) || key_inline;
    end
  end

  // check results
  wire low_at_least2;
  wire nonzero;
  wire full_length;
  wire modulus_fail;
  wire below_fail;
  wire exponent_fail;
  wire at_least2_fail;
  wire borrow_fail;
  wire check_public;
  wire check_secret;
  wire check_fail;

  assign low_at_least2 = |rsp_w0[`RPK_WORD_W-1:1];
  assign nonzero = (rsp_w0 != {`RPK_WORD_W{1'b0}}) || rsp_flags[`RPK_LFLAG_REST_NZ];
  assign full_length = rsp_wtop[`RPK_WORD_W-1] || rsp_wtop[`RPK_WORD_W-2];
  assign modulus_fail = !rsp_w0[0] || !full_length;
  assign below_fail = !rsp_flags[`RPK_LFLAG_LT];
  // A slot holds e in one word, so the probe's second word is not part of it. Both key sources
  // probe two words to keep the span.
  assign exponent_fail = !rsp_w0[0] || (|rsp_w0[`RPK_WORD_W-1:E_BITS]) ||
                         (wide_e_reg && rsp_flags[`RPK_LFLAG_REST_NZ]) || !(|rsp_w0[E_BITS-1:1]);
  assign at_least2_fail = !low_at_least2 && !rsp_flags[`RPK_LFLAG_REST_NZ];
  assign borrow_fail = rsp_flags[`RPK_LFLAG_CARRY];

  reg step_fail;

  always @(*) begin
    case (step_check)
      CK_MODULUS, CK_PRIME: step_fail = modulus_fail;
      CK_BELOW, CK_SEC_BELOW: step_fail = below_fail;
      CK_EXPONENT: step_fail = exponent_fail;
      CK_AT_LEAST2, CK_SEC_AT_LEAST2: step_fail = at_least2_fail;
      CK_NO_BORROW, CK_SEC_NO_BORROW: step_fail = borrow_fail;
      CK_NONZERO: step_fail = !nonzero;
      default: step_fail = 1'b0;
    endcase
  end

  assign check_public = (step_check >= CK_MODULUS) && (step_check <= CK_NO_BORROW);
  assign check_secret = (step_check >= CK_PRIME);
  assign check_fail   = (state_reg == S_WAIT) && step_done && step_fail;

  always @(posedge clk) begin
    if (!rst_n || (start && (state_reg == S_IDLE))) begin
      bad_modulus_reg  <= 1'b0;
      bad_operand_reg  <= 1'b0;
      bad_exponent_reg <= 1'b0;
      exp_word_reg     <= {`RPK_WORD_W{1'b0}};
    end else if ((state_reg == S_WAIT) && step_done) begin
      if (step_check == CK_MODULUS) begin
        bad_modulus_reg <= modulus_fail;
      end
      if (check_public && (step_check != CK_MODULUS) && (step_check != CK_EXPONENT)) begin
        bad_operand_reg <= bad_operand_reg || step_fail;
      end
      if (step_check == CK_EXPONENT) begin
        bad_exponent_reg <= exponent_fail;
        exp_word_reg     <= rsp_w0;
      end
    end
  end

  // the second rail of the public outcome, for the swap of the dummy selects
  always @(posedge clk) begin
    if (!rst_n || (start && (state_reg == S_IDLE))) begin
      clean_reg  <= 1'b1;
      poison_reg <= 1'b0;
    end else if (check_fail) begin
      clean_reg  <= clean_reg && !check_public;
      poison_reg <= poison_reg || check_secret;
    end
  end

  // check programs, in the order of the operand table
  always @(*) begin
    step_unit  = `RPK_UNIT_LANE0;
    step_op    = `RPK_LANE_PROBE;
    step_len   = LEN_FULL;
    step_a     = `RPK_LAY_PRV_N;
    step_b     = `RPK_LAY_PRV_N;
    step_d     = DIFF;
    step_check = CK_NONE;
    case (prog_reg)
      PROG_CRT: begin
        step_last = LAST_CRT;
        case (step_reg)
          5'd0: begin
            step_unit = `RPK_UNIT_KEY;
            step_op   = `RPK_KEY_PUB;
          end
          5'd1: step_check = CK_MODULUS;
          5'd2: begin
            step_op    = `RPK_LANE_CMP;
            step_a     = `RPK_LAY_PRV_MSG;
            step_check = CK_BELOW;
          end
          5'd3: begin
            step_len   = LEN_TWO;
            step_a     = `RPK_LAY_PRV_E;
            step_check = CK_EXPONENT;
          end
          5'd4: begin
            step_unit = `RPK_UNIT_KEY;
            step_op   = `RPK_KEY_SEC;
          end
          5'd5: begin
            step_op = `RPK_LANE_CONST;
            step_d  = DUMMY;
          end
          5'd6, 5'd7, 5'd8, 5'd9, 5'd10: begin
            step_op  = `RPK_LANE_SEL;
            step_len = LEN_HALF;
            step_a   = `RPK_LAY_PRV_P + {step_reg - 5'd6, 6'd0};
            step_b   = DUMMY;
            step_d   = `RPK_LAY_PRV_P + {step_reg - 5'd6, 6'd0};
          end
          5'd11, 5'd12: begin
            step_op = `RPK_LANE_SEL;
            step_a  = `RPK_LAY_PRV_AM + {step_reg - 5'd11, 6'd0};
            step_b  = DUMMY;
            step_d  = `RPK_LAY_PRV_AM + {step_reg - 5'd11, 6'd0};
          end
          5'd13, 5'd14: begin
            step_len   = LEN_HALF;
            step_a     = `RPK_LAY_PRV_P + {step_reg - 5'd13, 6'd0};
            step_check = CK_PRIME;
          end
          5'd15, 5'd18: begin
            step_len   = LEN_HALF;
            step_a     = (step_reg == 5'd15) ? `RPK_LAY_PRV_DP : `RPK_LAY_PRV_DQ;
            step_check = CK_NONZERO;
          end
          5'd16, 5'd19: begin
            step_op    = `RPK_LANE_SUB;
            step_len   = LEN_HALF;
            step_a     = (step_reg == 5'd16) ? `RPK_LAY_PRV_P : `RPK_LAY_PRV_Q;
            step_b     = (step_reg == 5'd16) ? `RPK_LAY_PRV_DP : `RPK_LAY_PRV_DQ;
            step_check = CK_SEC_NO_BORROW;
          end
          5'd17, 5'd20: begin
            step_len   = LEN_HALF;
            step_a     = DIFF;
            step_check = CK_SEC_AT_LEAST2;
          end
          5'd21: begin
            step_len   = LEN_HALF;
            step_a     = `RPK_LAY_PRV_QINV;
            step_check = CK_NONZERO;
          end
          5'd22: begin
            step_op    = `RPK_LANE_CMP;
            step_len   = LEN_HALF;
            step_a     = `RPK_LAY_PRV_QINV;
            step_b     = `RPK_LAY_PRV_P;
            step_check = CK_SEC_BELOW;
          end
          5'd23, 5'd25: begin
            step_a     = (step_reg == 5'd23) ? `RPK_LAY_PRV_AM : `RPK_LAY_PRV_BM;
            step_check = CK_NONZERO;
          end
          default: begin
            step_op    = `RPK_LANE_CMP;
            step_a     = (step_reg == 5'd24) ? `RPK_LAY_PRV_AM : `RPK_LAY_PRV_BM;
            step_check = CK_SEC_BELOW;
          end
        endcase
      end
      PROG_DH: begin
        step_last = LAST_DH;
        case (step_reg)
          5'd0: begin
            step_unit = `RPK_UNIT_KEY;
            step_op   = `RPK_KEY_PUB;
          end
          5'd1: step_check = CK_MODULUS;
          5'd2, 5'd4: begin
            step_a     = (step_reg == 5'd2) ? `RPK_LAY_PRV_MSG : DIFF;
            step_check = CK_AT_LEAST2;
          end
          5'd3: begin
            step_op    = `RPK_LANE_SUB;
            step_b     = `RPK_LAY_PRV_MSG;
            step_check = CK_NO_BORROW;
          end
          5'd5: begin
            step_unit = `RPK_UNIT_KEY;
            step_op   = `RPK_KEY_SEC;
          end
          5'd6: begin
            step_op = `RPK_LANE_CONST;
            step_d  = DUMMY;
          end
          5'd7, 5'd8, 5'd9: begin
            step_op = `RPK_LANE_SEL;
            step_a  = (step_reg == 5'd7) ? `RPK_LAY_PRV_E :
                      `RPK_LAY_PRV_AM + {step_reg - 5'd8, 6'd0};
            step_b = DUMMY;
            step_d = step_a;
          end
          5'd10, 5'd13, 5'd15: begin
            step_a     = (step_reg == 5'd10) ? `RPK_LAY_PRV_E :
                         (step_reg == 5'd13) ? `RPK_LAY_PRV_AM : `RPK_LAY_PRV_BM;
            step_check = CK_NONZERO;
          end
          5'd11: begin
            step_op    = `RPK_LANE_SUB;
            step_b     = `RPK_LAY_PRV_E;
            step_check = CK_SEC_NO_BORROW;
          end
          5'd12: begin
            step_a     = DIFF;
            step_check = CK_SEC_AT_LEAST2;
          end
          default: begin
            step_op    = `RPK_LANE_CMP;
            step_a     = (step_reg == 5'd14) ? `RPK_LAY_PRV_AM : `RPK_LAY_PRV_BM;
            step_check = CK_SEC_BELOW;
          end
        endcase
      end
      default: begin
        step_last = LAST_PUB;
        step_b    = `RPK_LAY_PUB_N;
        step_d    = `RPK_LAY_PUB_SCR;
        case (step_reg)
          5'd0: begin
            step_a     = `RPK_LAY_PUB_N;
            step_check = CK_MODULUS;
          end
          5'd1: begin
            step_op    = `RPK_LANE_CMP;
            step_a     = `RPK_LAY_PUB_MSG;
            step_check = CK_BELOW;
          end
          default: begin
            step_len   = LEN_TWO;
            step_a     = `RPK_LAY_PUB_E;
            step_check = CK_EXPONENT;
          end
        endcase
      end
    endcase
  end

  // the dummy selects swap on a public failure, true and false rails apart
  wire step_sel;

  assign step_sel = (step_op == `RPK_LANE_SEL) && (step_unit == `RPK_UNIT_LANE0);

  assign cmd_valid = (state_reg == S_ISSUE);
  assign cmd_unit = step_unit;
  assign cmd_op = step_op;
  assign cmd_m = (step_len == LEN_HALF) ? half_reg :
                 (step_len == LEN_ONE) ? 7'd1 : (step_len == LEN_TWO) ? 7'd2 : m_reg;
  assign cmd_a = step_a;
  assign cmd_b = step_b;
  assign cmd_n = (prog_reg == PROG_PUB) ? `RPK_LAY_PUB_N : `RPK_LAY_PRV_N;
  assign cmd_d = step_d;
  assign cmd_sel = {`RPK_SEL_W{1'b0}};
  assign cmd_swap_t = step_sel && public_fail;
  assign cmd_swap_f = !step_sel || clean_reg;
  assign cmd_yone = 2'b00;
  // KEY_SEC copies the key only after every public check passed, and
  // LANE_CONST writes the dummy value 1
  assign cmd_imm = (step_unit == `RPK_UNIT_KEY) ? ((step_op == `RPK_KEY_SEC) && !public_fail) :
                   (step_op == `RPK_LANE_CONST);

  // first failing check in the order of the error table
  assign done = (state_reg == S_FINISH);
  assign err = (prog_reg == PROG_NONE) ? `RPK_ERR_UNSUPPORTED :
               bad_modulus_reg ? `RPK_ERR_BAD_MODULUS :
               bad_operand_reg ? `RPK_ERR_BAD_OPERAND :
               bad_exponent_reg ? `RPK_ERR_BAD_EXPONENT : `RPK_ERR_OK;
  assign poison = poison_reg;
  assign exp_word = exp_word_reg;
  assign fault_state = fault_state_reg;

endmodule
