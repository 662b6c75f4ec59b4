`include "rpk_defs.vh"

module rpk_eccseq (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    start,
    input  wire [   `RPK_OP_W-1:0] opcode,
    input  wire [`RPK_CLASS_W-1:0] curve,
    output wire                    done,
    output wire [ `RPK_GATE_W-1:0] gate,
    output wire [ `RPK_GATE_W-1:0] gate_n,
    output wire [  `RPK_ERR_W-1:0] err,
    output wire                    ladder_step,
    // arithmetic command port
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
    input  wire [ `RPK_WORD_W-1:0] rsp_w0,
    input  wire [ `RPK_WORD_W-1:0] rsp_wtop,
    // field register file
    output wire                    frf_valid,
    output wire [   `RPK_FU_W-1:0] frf_unit,
    output wire [  `RPK_FOP_W-1:0] frf_op,
    output wire [             1:0] frf_q,
    output wire [             3:0] frf_m,
    output wire                    frf_modn,
    output wire [ `RPK_FRF_RW-1:0] frf_d,
    output wire [ `RPK_FRF_RW-1:0] frf_a,
    output wire [ `RPK_FRF_RW-1:0] frf_b,
    output wire [   `RPK_EK_W-1:0] frf_k,
    output wire [ `RPK_OPM_AW-1:0] frf_addr,
    output wire                    frf_mm,
    output wire [  `RPK_SEL_W-1:0] frf_sel,
    output wire                    frf_swap_t,
    output wire                    frf_swap_f,
    input  wire [ `RPK_FUNITS-1:0] frf_done,
    input  wire [`RPK_FFLAG_W-1:0] frf_flags,
    output wire                    cap_valid,
    output wire                    cap_mm,
    output wire [ `RPK_FRF_RW-1:0] cap_a,
    output wire [ `RPK_FRF_RW-1:0] cap_b,
    output wire [             1:0] cap_en,
    // microcode and the chain port of the constant table
    output wire [  `RPK_EPC_W-1:0] ucode_pc,
    input  wire [     `RPK_EI_W:0] ucode_word,
    output wire [ `RPK_ECNT_W-1:0] chain_round,
    input  wire [  `RPK_ECH_W-1:0] chain_data,
    input  wire [ `RPK_ECNT_W-1:0] chain_last_p,
    input  wire [ `RPK_ECNT_W-1:0] chain_last_n,
    input  wire [ `RPK_ECNT_W-1:0] chain_last_pn,
    input  wire [ `RPK_ECNT_W-1:0] fold_last,
    output wire                    fault_state,
    output wire                    fault_counter,
    output wire                    fault_parity,
    input  wire                    zeroize
);

  localparam IW = `RPK_EI_W + 1;
  localparam PC_W = `RPK_EPC_W;
  localparam CNT_W = `RPK_ECNT_W;
  localparam U_W = `RPK_EUNITS;
  localparam AW = `RPK_OPM_AW;

  localparam STATE_W = 2;
  localparam [STATE_W-1:0] S_IDLE = 2'd0;
  localparam [STATE_W-1:0] S_RUN = 2'd1;
  localparam [STATE_W-1:0] S_FINISH = 2'd2;

  localparam [PC_W-1:0] PC_ECDH = `RPK_EPC_ECDH;
  localparam [PC_W-1:0] PC_X25519 = `RPK_EPC_X25519;
  localparam [PC_W-1:0] PC_SIGN = `RPK_EPC_SIGN;
  localparam [PC_W-1:0] PC_VERIFY = `RPK_EPC_VERIFY;

  // units whose next command may issue in the cycle of their done
  localparam [U_W-1:0] FORWARD = 10'b11_1100_0011;

  // a multiplier takes no quad in the issue cycle of a product and the four
  // cycles after it, so a LOAD into it issues four cycles after the product
  localparam SINCE_W = 6;
  localparam [SINCE_W-1:0] QUAD_GAP = 6'd4;
  localparam [SINCE_W-1:0] SINCE_MAX = 6'd63;
  localparam DUE_W = 7;

  // product timing per field length
  localparam [SINCE_W-1:0] PAIR_4 = `RPK_MM_ROWS(4);
  localparam [SINCE_W-1:0] PAIR_6 = `RPK_MM_ROWS(6);
  localparam [SINCE_W-1:0] PAIR_9 = `RPK_MM_ROWS(9);
  localparam [DUE_W-1:0] MOVE_4 = `RPK_T_MM_MOVE(4) - 1;
  localparam [DUE_W-1:0] MOVE_6 = `RPK_T_MM_MOVE(6) - 1;
  localparam [DUE_W-1:0] MOVE_9 = `RPK_T_MM_MOVE(9) - 1;
  localparam [DUE_W-1:0] MUL_4 = `RPK_T_MM_MUL(4) - 1;
  localparam [DUE_W-1:0] MUL_6 = `RPK_T_MM_MUL(6) - 1;
  localparam [DUE_W-1:0] MUL_9 = `RPK_T_MM_MUL(9) - 1;
  localparam [DUE_W-1:0] LO_4 = `RPK_T_MM_MOVE(4) - 2 * `RPK_CEIL4(4);
  localparam [DUE_W-1:0] LO_6 = `RPK_T_MM_MOVE(6) - 2 * `RPK_CEIL4(6);
  localparam [DUE_W-1:0] LO_9 = `RPK_T_MM_MOVE(9) - 2 * `RPK_CEIL4(9);
  localparam [DUE_W-1:0] HI_4 = `RPK_T_MM_MOVE(4) + 2 * `RPK_CEIL4(4);
  localparam [DUE_W-1:0] HI_6 = `RPK_T_MM_MOVE(6) + 2 * `RPK_CEIL4(6);
  localparam [DUE_W-1:0] HI_9 = `RPK_T_MM_MOVE(9) + 2 * `RPK_CEIL4(9);

  // per curve: scalar words of the ladder and blinding words. The ladder's bit above its
  // top word is always set, and P-384 needs an eighth word for it.
  function [3:0] scalar_words;
    input [`RPK_CLASS_W-1:0] c;
    begin
      case (c)
        `RPK_CURVE_P384: scalar_words = 4'd8;
        `RPK_CURVE_P521: scalar_words = 4'd10;
        `RPK_CURVE_X25519: scalar_words = 4'd9;
        default: scalar_words = 4'd5;
      endcase
    end
  endfunction

  function [3:0] blind_words;
    input [`RPK_CLASS_W-1:0] c;
    begin
      case (c)
        `RPK_CURVE_P384: blind_words = 4'd6;
        `RPK_CURVE_P521: blind_words = 4'd9;
        `RPK_CURVE_X25519: blind_words = 4'd8;
        default: blind_words = 4'd4;
      endcase
    end
  endfunction

  reg  [     STATE_W-1:0] state_reg;
  reg  [     STATE_W-1:0] state_n_reg;
  reg  [     STATE_W-1:0] state_next;
  reg  [        PC_W-1:0] pc_reg;
  reg  [        PC_W-1:0] pc_n_reg;
  reg  [        PC_W-1:0] pc_next;
  reg  [          IW-1:0] ir_reg;

  // job parameters, each with its complement
  reg  [    `RPK_M_W-1:0] len_m_reg;
  reg  [             1:0] len_q_reg;
  reg  [             3:0] len_k_reg;
  reg  [             3:0] len_blind_reg;
  reg  [             1:0] blind_q_reg;
  reg  [             1:0] k_q_reg;
  reg  [       CNT_W-1:0] ladder_last_reg;
  reg  [       CNT_W-1:0] shift_last_reg;
  reg  [     SINCE_W-1:0] pair_reg;
  reg  [       DUE_W-1:0] move_due_reg;
  reg  [       DUE_W-1:0] mul_due_reg;
  reg  [       DUE_W-1:0] stream_lo_reg;
  reg  [       DUE_W-1:0] stream_hi_reg;
  reg  [    `RPK_M_W-1:0] len_m_n_reg;
  reg  [             1:0] len_q_n_reg;
  reg  [             3:0] len_k_n_reg;
  reg  [             3:0] len_blind_n_reg;
  reg  [             1:0] blind_q_n_reg;
  reg  [             1:0] k_q_n_reg;
  reg  [       CNT_W-1:0] ladder_last_n_reg;
  reg  [       CNT_W-1:0] shift_last_n_reg;
  reg  [     SINCE_W-1:0] pair_n_reg;
  reg  [       DUE_W-1:0] move_due_n_reg;
  reg  [       DUE_W-1:0] mul_due_n_reg;
  reg  [       DUE_W-1:0] stream_lo_n_reg;
  reg  [       DUE_W-1:0] stream_hi_n_reg;
  reg                     job_split_reg;

  // a call into another program, left where that program reaches the exit
  reg                     call_reg;
  reg                     call_n_reg;
  reg  [        PC_W-1:0] ret_reg;
  reg  [        PC_W-1:0] ret_n_reg;
  reg  [        PC_W-1:0] exit_reg;
  reg  [        PC_W-1:0] exit_n_reg;

  // loop counters, their sum is fixed
  reg  [       CNT_W-1:0] up_reg;
  reg  [       CNT_W-1:0] down_reg;
  reg  [       CNT_W-1:0] count_last_reg;
  reg  [        PC_W-1:0] loop_pc_reg;
  reg                     loop_ladder_reg;
  reg  [        PC_W-1:0] loop_pc_n_reg;
  reg                     loop_ladder_n_reg;
  reg  [       CNT_W-1:0] up_next;
  reg  [       CNT_W-1:0] down_next;

  reg  [         U_W-1:0] busy_reg;
  reg  [             1:0] lane_chk_reg                    [0:1];
  reg  [             1:0] lane_cond_reg                   [0:1];
  reg  [`RPK_EPCAP_W-1:0] probe_reg;
  reg  [             1:0] lane_chk_n_reg                  [0:1];
  reg  [             1:0] lane_cond_n_reg                 [0:1];
  reg  [`RPK_EPCAP_W-1:0] probe_n_reg;
  reg                     bad_reg;
  reg                     fault_state_reg;
  reg                     fault_counter_reg;
  reg                     fault_parity_reg;

  // instruction fields
  wire [             3:0] i_unit = ir_reg[`RPK_EI_UNIT];
  wire [             3:0] i_op = ir_reg[`RPK_EI_OP];
  wire [             2:0] i_len = ir_reg[`RPK_EI_LEN];
  wire [          AW-1:0] i_a = ir_reg[`RPK_EI_A];
  wire [          AW-1:0] i_b = ir_reg[`RPK_EI_B];
  wire [          AW-1:0] i_n = ir_reg[`RPK_EI_N];
  wire [          AW-1:0] i_d = ir_reg[`RPK_EI_D];
  wire [             3:0] i_k = ir_reg[`RPK_EI_K];
  wire [  `RPK_SEL_W-1:0] i_sel = ir_reg[`RPK_EI_SEL];
  wire                    i_mm = ir_reg[`RPK_EI_MM];
  wire                    i_modn = ir_reg[`RPK_EI_MODN];
  wire [             1:0] i_yone = ir_reg[`RPK_EI_YONE];
  wire [             1:0] i_imm = ir_reg[`RPK_EI_IMM];
  wire [             2:0] i_swap = ir_reg[`RPK_EI_SWAP];
  wire [             2:0] i_bit = ir_reg[`RPK_EI_BIT];
  wire                    i_shift = ir_reg[`RPK_EI_SHIFT];
  wire [             1:0] i_cap = ir_reg[`RPK_EI_CAP];
  wire [             1:0] i_chk = ir_reg[`RPK_EI_CHK];
  wire [             1:0] i_cond = ir_reg[`RPK_EI_COND];
  wire [`RPK_EPCAP_W-1:0] i_probe = ir_reg[`RPK_EI_PCAP];
  wire [             1:0] i_skip = ir_reg[`RPK_EI_SKIP];
  wire [             1:0] i_off = ir_reg[`RPK_EI_OFF];
  wire [             2:0] i_ctl = ir_reg[`RPK_EI_CTL];
  wire [         U_W-1:0] i_wait = ir_reg[`RPK_EI_WAIT];
  wire [             1:0] i_older = ir_reg[`RPK_EI_OLDER];
  wire [             1:0] i_xskip = ir_reg[`RPK_EI_XSKIP];

  wire                    state_mismatch;
  wire                    due_mismatch;
  wire                    job_mismatch;
  wire                    code_mismatch;
  wire                    counter_mismatch;
  wire                    running;
  wire                    starting;
  wire [         U_W-1:0] done_now;
  wire [         U_W-1:0] unit_mask;
  wire                    late;
  wire [         U_W-1:0] busy_seen;
  wire                    ready;
  wire                    skipped;
  wire                    end_held;
  wire                    fire;
  wire                    issue;
  wire                    to_port;
  wire                    to_file;
  wire                    product;
  wire                    jump;
  wire                    boundary;
  wire [             3:0] cur_word;
  wire                    bits_mismatch;
  wire                    same_mismatch;
  wire                    chain_active;
  wire                    chain_skip;
  wire [             4:0] chain_load_reg;
  wire [  `RPK_SEL_W-1:0] chain_load_sel;
  wire                    chain_capture;
  wire [             4:0] chain_capture_reg;
  wire                    ladder_t;
  wire                    ladder_f;
  wire [             4:0] kbit_t;
  wire [             4:0] kbit_f;
  wire                    ubit_t;
  wire                    ubit_f;

  assign state_mismatch = (state_reg != ~state_n_reg) || (pc_reg != ~pc_n_reg) ||
                          (call_reg != ~call_n_reg) || (ret_reg != ~ret_n_reg) ||
                          (exit_reg != ~exit_n_reg);
  assign counter_mismatch = (up_reg + down_reg) != count_last_reg;
  assign running = (state_reg == S_RUN);
  assign starting = (state_reg == S_IDLE) && start;

  // an instruction fires once its unit and every unit it waits for are idle
  assign done_now = {frf_done, unit_done};
  assign unit_mask = (i_unit < `RPK_EUNITS) ? ({{(U_W - 1) {1'b0}}, 1'b1} << i_unit) : {U_W{1'b0}};
  // sources set by a compare are read only after its done has been taken
  assign late = (i_swap == `RPK_ESW_POINT) || (i_swap == `RPK_ESW_REJECT) ||
                (i_swap == `RPK_ESW_SCALAR) || (i_imm == `RPK_EIMM_POINT);
  assign busy_seen = busy_reg & ~(done_now & FORWARD &{U_W{!late}});
  wire [DUE_W-1:0] due_new[0:1];
  wire [DUE_W-1:0] due_old[0:1];
  wire [SINCE_W-1:0] since[0:1];
  wire [1:0] due_split;
  wire [SINCE_W-1:0] since_load = since[i_mm];
  wire quad_wait = (i_unit == `RPK_EU_FLD) && (since_load < QUAD_GAP);

  // a chain round captures context A into its table register
  wire [1:0] product_cap = chain_active ? {1'b0, chain_capture} : i_cap;

  // A multiplier holds two products at most. A product waits for the pair period since the
  // last one and for the older one's done. The wait mask names the newer product's done of a
  // multiplier, and the OLDER field the older one's, both in the cycle of the done.
  wire [1:0] new_due = {due_new[1] != {DUE_W{1'b0}}, due_new[0] != {DUE_W{1'b0}}};
  wire [1:0] old_due = {due_old[1] != {DUE_W{1'b0}}, due_old[0] != {DUE_W{1'b0}}};
  wire own_product = product && (i_unit <= `RPK_EU_MM1);
  wire [SINCE_W-1:0] since_own = since[i_unit[0]];
  wire pair_wait = own_product && ((since_own < pair_reg) || old_due[i_unit[0]]);
  wire [U_W-1:0] own_mask = own_product ? {U_W{1'b0}} : unit_mask;
  wire [U_W-1:0] mm_due = {{(U_W - 2) {1'b0}}, new_due};
  wire older_wait = |(i_older & old_due);

  // The file takes one result stream at a time, so a moving product waits while its stream
  // would meet one of the other multiplier's, which fill the 2c cycles before their dones.
  wire [DUE_W-1:0] other_new = due_new[!i_unit[0]];
  wire [DUE_W-1:0] other_old = due_old[!i_unit[0]];
  wire stream_wait = own_product && (product_cap != 2'b00) &&
                     (((other_new > stream_lo_reg) && (other_new < stream_hi_reg)) ||
                      ((other_old > stream_lo_reg) && (other_old < stream_hi_reg)));
  assign ready = !(|(busy_seen & (i_wait | unit_mask))) && !(|(mm_due & (i_wait | own_mask))) &&
                 !quad_wait && !pair_wait && !older_wait && !stream_wait;

  // skips inside loops, by the public loop count or the round of an inversion chain
  assign cur_word = len_k_reg - 4'd1 - up_reg[9:6];
  assign skipped = ((i_skip == `RPK_ESKIP_PREF) && !((up_reg[5:0] == 6'd0) && (cur_word != 4'd0))) ||
                   ((i_skip == `RPK_ESKIP_CMP) &&
                    !((up_reg[5:0] == 6'd1) && (cur_word != len_k_reg - 4'd1))) ||
                   chain_skip;

  rpk_eccseq_chain u_chain (
      .i_unit     (i_unit),
      .i_skip     (i_skip),
      .i_xskip    (i_xskip),
      .chain_data (chain_data),
      .active     (chain_active),
      .skip       (chain_skip),
      .load_reg   (chain_load_reg),
      .load_sel   (chain_load_sel),
      .capture    (chain_capture),
      .capture_reg(chain_capture_reg)
  );

  assign fire = running && (skipped || ready) && !end_held;
  assign issue = fire && !skipped && (i_unit < `RPK_EUNITS);
  assign to_port = issue && (i_unit < `RPK_EU_FIRST_FILE);
  assign to_file = issue && (i_unit >= `RPK_EU_FIRST_FILE);
  assign product = (i_unit <= `RPK_EU_MM1) && (i_op == `RPK_MM_MUL);
  assign jump = fire && (i_ctl == `RPK_ECTL_NEXT) && (up_reg != count_last_reg);
  assign boundary = fire && (i_ctl == `RPK_ECTL_NEXT) && loop_ladder_reg && (up_reg[5:0] == 6'd63);

  // entry point of the opcode
  reg [PC_W-1:0] pc_entry;
  always @(*) begin
    case (opcode)
      `RPK_OP_X25519: pc_entry = PC_X25519;
      `RPK_OP_ECDSA_SIGN: pc_entry = PC_SIGN;
      `RPK_OP_ECDSA_VERIFY: pc_entry = PC_VERIFY;
      default: pc_entry = PC_ECDH;
    endcase
  end

  wire calling = fire && (i_ctl == `RPK_ECTL_CALL);
  wire [PC_W-1:0] pc_step = pc_reg + 1'b1;
  wire returning = fire && call_reg && !jump && (i_ctl != `RPK_ECTL_CALL) &&
                   (i_ctl != `RPK_ECTL_END) && (pc_step == exit_reg);

  // sequencing
  always @(*) begin
    state_next = state_reg;
    pc_next    = pc_reg;
    case (state_reg)
      S_IDLE: begin
        if (start) begin
          state_next = S_RUN;
          pc_next    = pc_entry;
        end
      end
      S_RUN: begin
        if (fire) begin
          if (i_ctl == `RPK_ECTL_END) begin
            state_next = S_FINISH;
          end else if (calling) begin
            pc_next = i_a[PC_W-1:0];
          end else if (jump) begin
            pc_next = loop_pc_reg;
          end else if (returning) begin
            pc_next = ret_reg;
          end else begin
            pc_next = pc_step;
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
    if (!rst_n || state_mismatch) begin
      state_reg   <= S_IDLE;
      state_n_reg <= ~S_IDLE;
      pc_reg      <= PC_ECDH;
      pc_n_reg    <= ~PC_ECDH;
    end else begin
      state_reg   <= state_next;
      state_n_reg <= ~state_next;
      pc_reg      <= pc_next;
      pc_n_reg    <= ~pc_next;
    end
  end

  // call and return
  always @(posedge clk) begin
    if (!rst_n || state_mismatch || starting) begin
      call_reg   <= 1'b0;
      call_n_reg <= 1'b1;
      ret_reg    <= {PC_W{1'b0}};
      ret_n_reg  <= {PC_W{1'b1}};
      exit_reg   <= {PC_W{1'b0}};
      exit_n_reg <= {PC_W{1'b1}};
    end else if (calling) begin
      call_reg   <= 1'b1;
      call_n_reg <= 1'b0;
      ret_reg    <= pc_step;
      ret_n_reg  <= ~pc_step;
      exit_reg   <= i_b[PC_W-1:0];
      exit_n_reg <= ~i_b[PC_W-1:0];
    end else if (returning) begin
      call_reg   <= 1'b0;
      call_n_reg <= 1'b1;
    end
  end

  // fetch
  assign ucode_pc = pc_next;

  always @(posedge clk) begin
    if (!rst_n) begin
      ir_reg <= {IW{1'b0}};
    end else if (starting || fire) begin
      ir_reg <= ucode_word;
    end
  end

  // job parameters of the curve
  wire [`RPK_M_W-1:0] job_m = `RPK_ECC_M(curve);
  wire [1:0] job_q = `RPK_ECC_Q(curve);
  wire [3:0] job_k = scalar_words(curve);
  wire [3:0] job_blind = blind_words(curve);
  wire [1:0] job_blind_q = (curve == `RPK_CURVE_P256) ? 2'd1 : (curve == `RPK_CURVE_P521) ? 2'd3 : 2'd2;
  wire [1:0] job_k_q = ((curve == `RPK_CURVE_P521) || (curve == `RPK_CURVE_X25519)) ? 2'd3 : 2'd2;
  wire [CNT_W-1:0] job_ladder_last = {job_k - 4'd1, 6'd63};
  wire [CNT_W-1:0] job_shift_last = (curve == `RPK_CURVE_P521) ? 10'd56 : 10'd63;

  // pair period, product latencies less one, and the dues of the other multiplier whose
  // stream would meet that of a moving product issued now
  reg [SINCE_W-1:0] job_pair;
  reg [DUE_W-1:0] job_move;
  reg [DUE_W-1:0] job_mul;
  reg [DUE_W-1:0] job_lo;
  reg [DUE_W-1:0] job_hi;
  always @(*) begin
    case (curve)
      `RPK_CURVE_P384: begin
        job_pair = PAIR_6;
        job_move = MOVE_6;
        job_mul  = MUL_6;
        job_lo   = LO_6;
        job_hi   = HI_6;
      end
      `RPK_CURVE_P521: begin
        job_pair = PAIR_9;
        job_move = MOVE_9;
        job_mul  = MUL_9;
        job_lo   = LO_9;
        job_hi   = HI_9;
      end
      default: begin
        job_pair = PAIR_4;
        job_move = MOVE_4;
        job_mul  = MUL_4;
        job_lo   = LO_4;
        job_hi   = HI_4;
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      len_m_reg         <= 7'd4;
      len_m_n_reg       <= ~7'd4;
      len_q_reg         <= 2'd1;
      len_q_n_reg       <= ~2'd1;
      len_k_reg         <= 4'd5;
      len_k_n_reg       <= ~4'd5;
      len_blind_reg     <= 4'd4;
      len_blind_n_reg   <= ~4'd4;
      blind_q_reg       <= 2'd1;
      blind_q_n_reg     <= ~2'd1;
      k_q_reg           <= 2'd2;
      k_q_n_reg         <= ~2'd2;
      ladder_last_reg   <= {CNT_W{1'b0}};
      ladder_last_n_reg <= {CNT_W{1'b1}};
      shift_last_reg    <= {CNT_W{1'b0}};
      shift_last_n_reg  <= {CNT_W{1'b1}};
      pair_reg          <= PAIR_4;
      pair_n_reg        <= ~PAIR_4;
      move_due_reg      <= MOVE_4;
      move_due_n_reg    <= ~MOVE_4;
      mul_due_reg       <= MUL_4;
      mul_due_n_reg     <= ~MUL_4;
      stream_lo_reg     <= LO_4;
      stream_lo_n_reg   <= ~LO_4;
      stream_hi_reg     <= HI_4;
      stream_hi_n_reg   <= ~HI_4;
    end else if (starting) begin
      len_m_reg         <= job_m;
      len_m_n_reg       <= ~job_m;
      len_q_reg         <= job_q;
      len_q_n_reg       <= ~job_q;
      len_k_reg         <= job_k;
      len_k_n_reg       <= ~job_k;
      len_blind_reg     <= job_blind;
      len_blind_n_reg   <= ~job_blind;
      blind_q_reg       <= job_blind_q;
      blind_q_n_reg     <= ~job_blind_q;
      k_q_reg           <= job_k_q;
      k_q_n_reg         <= ~job_k_q;
      ladder_last_reg   <= job_ladder_last;
      ladder_last_n_reg <= ~job_ladder_last;
      shift_last_reg    <= job_shift_last;
      shift_last_n_reg  <= ~job_shift_last;
      pair_reg          <= job_pair;
      pair_n_reg        <= ~job_pair;
      move_due_reg      <= job_move;
      move_due_n_reg    <= ~job_move;
      mul_due_reg       <= job_mul;
      mul_due_n_reg     <= ~job_mul;
      stream_lo_reg     <= job_lo;
      stream_lo_n_reg   <= ~job_lo;
      stream_hi_reg     <= job_hi;
      stream_hi_n_reg   <= ~job_hi;
    end
  end

  // the split of these, of the loop registers and of the marks of the compares and probes in
  // flight is registered before it reaches the alarm
  assign job_mismatch = (len_m_reg != ~len_m_n_reg) || (len_q_reg != ~len_q_n_reg) ||
                        (len_k_reg != ~len_k_n_reg) || (len_blind_reg != ~len_blind_n_reg) ||
                        (blind_q_reg != ~blind_q_n_reg) || (k_q_reg != ~k_q_n_reg) ||
                        (ladder_last_reg != ~ladder_last_n_reg) ||
                        (shift_last_reg != ~shift_last_n_reg) || (pair_reg != ~pair_n_reg) ||
                        (move_due_reg != ~move_due_n_reg) || (mul_due_reg != ~mul_due_n_reg) ||
                        (stream_lo_reg != ~stream_lo_n_reg) || (stream_hi_reg != ~stream_hi_n_reg) ||
                        (loop_pc_reg != ~loop_pc_n_reg) || (loop_ladder_reg != !loop_ladder_n_reg) ||
                        (lane_chk_reg[0] != ~lane_chk_n_reg[0]) ||
                        (lane_chk_reg[1] != ~lane_chk_n_reg[1]) ||
                        (lane_cond_reg[0] != ~lane_cond_n_reg[0]) ||
                        (lane_cond_reg[1] != ~lane_cond_n_reg[1]) || (probe_reg != ~probe_n_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      job_split_reg <= 1'b0;
    end else begin
      job_split_reg <= job_mismatch;
    end
  end

  // loops
  wire entering = fire && ((i_ctl == `RPK_ECTL_LADDER) || (i_ctl == `RPK_ECTL_FERMAT) ||
                            (i_ctl == `RPK_ECTL_LOOP));
  reg [CNT_W-1:0] entry_last;
  reg [CNT_W-1:0] chain_last;
  always @(*) begin
    case (i_k)
      `RPK_ECHAIN_P: chain_last = chain_last_p;
      `RPK_ECHAIN_N: chain_last = chain_last_n;
      default: chain_last = chain_last_pn;
    endcase
  end

  always @(*) begin
    case (i_ctl)
      `RPK_ECTL_LADDER: entry_last = ladder_last_reg;
      `RPK_ECTL_FERMAT: entry_last = chain_last;
      default: entry_last = (i_k == `RPK_ELOOP_FOLD) ? fold_last : shift_last_reg;
    endcase
  end

  always @(*) begin
    up_next   = up_reg;
    down_next = down_reg;
    if (entering) begin
      up_next   = {CNT_W{1'b0}};
      down_next = entry_last;
    end else if (jump) begin
      up_next   = up_reg + 1'b1;
      down_next = down_reg - 1'b1;
    end
    if (counter_mismatch) begin
      down_next = count_last_reg - up_next;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      up_reg            <= {CNT_W{1'b0}};
      down_reg          <= {CNT_W{1'b0}};
      count_last_reg    <= {CNT_W{1'b0}};
      loop_pc_reg       <= {PC_W{1'b0}};
      loop_pc_n_reg     <= {PC_W{1'b1}};
      loop_ladder_reg   <= 1'b0;
      loop_ladder_n_reg <= 1'b1;
    end else begin
      up_reg   <= up_next;
      down_reg <= down_next;
      if (starting) begin
        loop_ladder_reg   <= 1'b0;
        loop_ladder_n_reg <= 1'b1;
      end else if (entering) begin
        count_last_reg    <= entry_last;
        loop_pc_reg       <= pc_step;
        loop_pc_n_reg     <= ~pc_step;
        loop_ladder_reg   <= (i_ctl == `RPK_ECTL_LADDER);
        loop_ladder_n_reg <= (i_ctl != `RPK_ECTL_LADDER);
      end
    end
  end

  // unit occupancy from issue to done, for products by their due cycles instead
  always @(posedge clk) begin
    if (!rst_n || !running) begin
      busy_reg <= {U_W{1'b0}};
    end else begin
      busy_reg <= (busy_reg & ~done_now) | ({U_W{issue && !own_product}} & unit_mask);
    end
  end

  // Due cycles of the newer and the older product of each multiplier, with complements. Each
  // counts down to zero, which it reaches in the cycle of its product's done, and each
  // complement counts up to all ones from the complemented job parameters.
  wire [DUE_W-1:0] due_issue = (product_cap != 2'b00) ? move_due_reg : mul_due_reg;
  wire [DUE_W-1:0] due_issue_n = (product_cap != 2'b00) ? move_due_n_reg : mul_due_n_reg;

  function [DUE_W-1:0] count_down;
    input [DUE_W-1:0] due;
    begin
      count_down = (due != {DUE_W{1'b0}}) ? due - 1'b1 : due;
    end
  endfunction

  function [DUE_W-1:0] count_up;
    input [DUE_W-1:0] due_n;
    begin
      count_up = (due_n != {DUE_W{1'b1}}) ? due_n + 1'b1 : due_n;
    end
  endfunction

  genvar mm;
  generate
    for (mm = 0; mm < 2; mm = mm + 1) begin : g_due
      reg [DUE_W-1:0] due_new_reg;
      reg [DUE_W-1:0] due_new_n_reg;
      reg [DUE_W-1:0] due_old_reg;
      reg [DUE_W-1:0] due_old_n_reg;
      reg [SINCE_W-1:0] since_reg;
      wire product_issue = to_port && product && (i_unit == mm);
      wire [DUE_W-1:0] new_next = product_issue ? due_issue : count_down(due_new_reg);
      wire [DUE_W-1:0] old_next = product_issue ? count_down(due_new_reg) : count_down(due_old_reg);
      wire [DUE_W-1:0] new_n_up = count_up(due_new_n_reg);
      wire [DUE_W-1:0] new_n_next = product_issue ? due_issue_n : new_n_up;
      wire [DUE_W-1:0] old_n_next = product_issue ? new_n_up : count_up(due_old_n_reg);

      always @(posedge clk) begin
        if (!rst_n || !running) begin
          due_new_reg   <= {DUE_W{1'b0}};
          due_new_n_reg <= {DUE_W{1'b1}};
          due_old_reg   <= {DUE_W{1'b0}};
          due_old_n_reg <= {DUE_W{1'b1}};
        end else begin
          due_new_reg   <= new_next;
          due_new_n_reg <= new_n_next;
          due_old_reg   <= old_next;
          due_old_n_reg <= old_n_next;
        end
      end

      // cycles since the multiplier's last product issue
      always @(posedge clk) begin
        if (!rst_n || !running) begin
          since_reg <= SINCE_MAX;
        end else if (product_issue) begin
          since_reg <= {{(SINCE_W - 1) {1'b0}}, 1'b1};
        end else if (since_reg != SINCE_MAX) begin
          since_reg <= since_reg + 1'b1;
        end
      end

      assign due_new[mm] = due_new_reg;
      assign due_old[mm] = due_old_reg;
      assign since[mm] = since_reg;
      assign due_split[mm] = (due_new_reg != ~due_new_n_reg) || (due_old_reg != ~due_old_n_reg);
    end
  endgenerate

  assign due_mismatch = |due_split;

  // compares report with their lane's done, probes with lane 1's
  always @(posedge clk) begin
    if (!rst_n) begin
      lane_chk_reg[0]    <= `RPK_ECHK_NONE;
      lane_chk_reg[1]    <= `RPK_ECHK_NONE;
      lane_cond_reg[0]   <= `RPK_ECOND_LT;
      lane_cond_reg[1]   <= `RPK_ECOND_LT;
      probe_reg          <= `RPK_EPCAP_NONE;
      lane_chk_n_reg[0]  <= ~`RPK_ECHK_NONE;
      lane_chk_n_reg[1]  <= ~`RPK_ECHK_NONE;
      lane_cond_n_reg[0] <= ~`RPK_ECOND_LT;
      lane_cond_n_reg[1] <= ~`RPK_ECOND_LT;
      probe_n_reg        <= ~`RPK_EPCAP_NONE;
    end else begin
      if (to_file && (i_unit == `RPK_EU_FL0)) begin
        lane_chk_reg[0]    <= i_chk;
        lane_cond_reg[0]   <= i_cond;
        lane_chk_n_reg[0]  <= ~i_chk;
        lane_cond_n_reg[0] <= ~i_cond;
      end
      if (to_file && (i_unit == `RPK_EU_FL1)) begin
        lane_chk_reg[1]    <= i_chk;
        lane_cond_reg[1]   <= i_cond;
        lane_chk_n_reg[1]  <= ~i_chk;
        lane_cond_n_reg[1] <= ~i_cond;
      end
      if (to_port && (i_unit == `RPK_EU_AL1)) begin
        probe_reg   <= i_probe;
        probe_n_reg <= ~i_probe;
      end
    end
  end

  wire lane_done = frf_done[`RPK_FU_LANE0] || frf_done[`RPK_FU_LANE1];
  wire lane_one = frf_done[`RPK_FU_LANE1];
  wire [1:0] done_chk = lane_one ? lane_chk_reg[1] : lane_chk_reg[0];
  wire [1:0] done_cond = lane_one ? lane_cond_reg[1] : lane_cond_reg[0];
  wire check_ok = (done_cond == `RPK_ECOND_LT) ? frf_flags[`RPK_FFLAG_LT] :
                  (done_cond == `RPK_ECOND_EQ) ? frf_flags[`RPK_FFLAG_EQ] : !frf_flags[`RPK_FFLAG_EQ];
  wire checking = lane_done && (done_chk != `RPK_ECHK_NONE);

  // a compare of two formations of one value must find them equal
  assign same_mismatch = lane_done && (done_cond == `RPK_ECOND_SAME) && !frf_flags[`RPK_FFLAG_EQ];

  // the end waits for a compare that reports in its cycle, so the gate sees its code
  assign end_held = (i_ctl == `RPK_ECTL_END) && checking;
  wire probe_done = unit_done[`RPK_UNIT_LANE1];

  wire point_bad_t;
  wire point_bad_f;
  wire reject_t;
  wire reject_f;
  wire scalar_bad_t;
  wire scalar_bad_f;
  wire point_pass;
  wire finishing = fire && (i_ctl == `RPK_ECTL_END);

  rpk_eccseq_codes u_codes (
      .clk          (clk),
      .rst_n        (rst_n),
      .starting     (starting),
      .x25519       (opcode == `RPK_OP_X25519),
      .sign         (opcode == `RPK_OP_ECDSA_SIGN),
      .verify       (opcode == `RPK_OP_ECDSA_VERIFY),
      .checking     (checking),
      .check_group  (done_chk),
      .check_ok     (check_ok),
      .finishing    (finishing),
      .clean        (!bad_reg && !counter_mismatch),
      .gate         (gate),
      .gate_n       (gate_n),
      .err          (err),
      .point_bad_t  (point_bad_t),
      .point_bad_f  (point_bad_f),
      .reject_t     (reject_t),
      .reject_f     (reject_f),
      .scalar_bad_t (scalar_bad_t),
      .scalar_bad_f (scalar_bad_f),
      .point_pass   (point_pass),
      .code_mismatch(code_mismatch)
  );

  // scalar bits and the clamp bits
  rpk_eccseq_bits u_bits (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        ((state_reg == S_IDLE) || zeroize),
      .load_next    (fire && (i_ctl == `RPK_ECTL_LADDER)),
      .boundary     (boundary),
      .boundary_zero(cur_word == 4'd0),
      .shift        (issue && i_shift),
      .cap_next     (probe_done && (probe_reg == `RPK_EPCAP_NEXT)),
      .cap_cmp      (probe_done && (probe_reg == `RPK_EPCAP_CMP)),
      .cap_key      (probe_done && (probe_reg == `RPK_EPCAP_KEY)),
      .cap_u        (probe_done && (probe_reg == `RPK_EPCAP_U)),
      .rsp_w0       (rsp_w0),
      .rsp_wtop     (rsp_wtop),
      .ladder_t     (ladder_t),
      .ladder_f     (ladder_f),
      .kbit_t       (kbit_t),
      .kbit_f       (kbit_f),
      .ubit_t       (ubit_t),
      .ubit_f       (ubit_f),
      .mismatch     (bits_mismatch)
  );

  // clamp bits, with the unused indices as a swap of zero
  wire [7:0] kbit_t_all = {3'b000, kbit_t};
  wire [7:0] kbit_f_all = {3'b111, kbit_f};

  reg swap_t;
  reg swap_f;
  always @(*) begin
    case (i_swap)
      `RPK_ESW_LADDER: begin
        swap_t = ladder_t;
        swap_f = ladder_f;
      end
      `RPK_ESW_POINT: begin
        swap_t = point_bad_t;
        swap_f = point_bad_f;
      end
      `RPK_ESW_REJECT: begin
        swap_t = reject_t;
        swap_f = reject_f;
      end
      `RPK_ESW_KBIT: begin
        swap_t = kbit_t_all[i_bit];
        swap_f = kbit_f_all[i_bit];
      end
      `RPK_ESW_UBIT: begin
        swap_t = ubit_t;
        swap_f = ubit_f;
      end
      `RPK_ESW_SCALAR: begin
        swap_t = scalar_bad_t;
        swap_f = scalar_bad_f;
      end
      default: begin
        swap_t = 1'b0;
        swap_f = 1'b1;
      end
    endcase
  end

  // lengths
  reg [`RPK_M_W-1:0] len_words;
  always @(*) begin
    case (i_len)
      `RPK_ELEN_K: len_words = {3'd0, len_k_reg};
      `RPK_ELEN_ENT: len_words = len_m_reg + 7'd1;
      `RPK_ELEN_ONE: len_words = 7'd1;
      `RPK_ELEN_BLIND: len_words = {3'd0, len_blind_reg};
      `RPK_ELEN_BLINDED: len_words = {3'd0, len_blind_reg} + 7'd1;
      default: len_words = len_m_reg;
    endcase
  end

  // probe addresses follow the scalar word in use of the ladder. The nonce fold on the
  // constant unit takes word m of its m + 1 words through the word address (cmd_n).
  wire [3:0] offset_words = len_k_reg;
  wire [3:0] offset_word = offset_words - 4'd1 - up_reg[9:6];

  reg [AW-1:0] addr_a;
  always @(*) begin
    case (i_off)
      `RPK_EOFF_NEXT: addr_a = i_a + {7'd0, offset_word} - 11'd1;
      `RPK_EOFF_PREV: addr_a = i_a + {7'd0, offset_word} + 11'd1;
      `RPK_EOFF_TOP: addr_a = i_a + {7'd0, offset_words} - 11'd1;
      default: addr_a = i_a;
    endcase
  end

  // every fault of the job keeps its gate shut
  always @(posedge clk) begin
    if (!rst_n) begin
      bad_reg           <= 1'b1;
      fault_state_reg   <= 1'b0;
      fault_counter_reg <= 1'b0;
      fault_parity_reg  <= 1'b0;
    end else begin
      if (starting) begin
        bad_reg <= 1'b0;
      end else if (counter_mismatch || bits_mismatch || same_mismatch || fault_parity_reg ||
                   code_mismatch || due_mismatch || job_split_reg) begin
        bad_reg <= 1'b1;
      end
      fault_state_reg   <= state_mismatch || code_mismatch || due_mismatch || job_split_reg;
      fault_counter_reg <= counter_mismatch || bits_mismatch || same_mismatch;
      fault_parity_reg  <= running && !(^ir_reg);
    end
  end


  // arithmetic command port
  assign cmd_valid = to_port;
  assign cmd_unit = i_unit[`RPK_UNIT_W-1:0];
  assign cmd_op = i_op;
  assign cmd_m = len_words;
  assign cmd_a = (i_unit == `RPK_EU_CONST) ? i_a : addr_a;
  assign cmd_b = i_b;
  assign cmd_n = ((i_unit == `RPK_EU_CONST) && (i_off == `RPK_EOFF_TOP)) ?
      i_n + {4'd0, len_m_reg} : i_n;
  assign cmd_d = i_d;
  assign cmd_sel = product ? {{(`RPK_SEL_W - 1) {1'b0}}, product_cap != 2'b00} : i_sel;
  assign cmd_swap_t = swap_t;
  assign cmd_swap_f = swap_f;
  assign cmd_yone = i_yone;
  assign cmd_imm = (i_imm == `RPK_EIMM_ONE) || ((i_imm == `RPK_EIMM_POINT) && point_pass);

  // file command port and capture
  assign frf_valid = to_file;
  assign frf_unit = i_unit[`RPK_FU_W-1:0] - 2'd2;
  assign frf_op = i_op;
  assign frf_q = (i_len == `RPK_ELEN_BLIND) ? blind_q_reg :
                 ((i_len == `RPK_ELEN_K) || (i_len == `RPK_ELEN_BLINDED)) ? k_q_reg : len_q_reg;
  assign frf_m = len_words[3:0];
  assign frf_modn = i_modn;
  assign frf_d = i_d[`RPK_FRF_RW-1:0];
  assign frf_a = chain_active ? chain_load_reg : i_a[`RPK_FRF_RW-1:0];
  assign frf_b = i_b[`RPK_FRF_RW-1:0];
  assign frf_k = i_k;
  assign frf_addr = i_n;
  assign frf_mm = i_mm;
  assign frf_sel = chain_active ? chain_load_sel : i_sel;
  assign frf_swap_t = swap_t;
  assign frf_swap_f = swap_f;

  assign cap_valid = to_port && product && (product_cap != 2'b00);
  assign cap_mm = i_unit[0];
  assign cap_a = chain_active ? chain_capture_reg : i_d[`RPK_FRF_RW-1:0];
  assign cap_b = i_b[`RPK_FRF_RW-1:0];
  assign cap_en = product_cap;

  // the chain round that the loop counter holds from the next cycle
  assign chain_round = up_next;

  assign done = (state_reg == S_FINISH);
  assign ladder_step = fire && loop_ladder_reg && (pc_reg == loop_pc_reg);
  assign fault_state = fault_state_reg;
  assign fault_counter = fault_counter_reg;
  assign fault_parity = fault_parity_reg;

endmodule
