`include "rpk_defs.vh"

module rpk_expseq_run (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    start,
    input  wire                    crt,
    // the class is 1 to 8
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`RPK_CLASS_W-1:0] job_class,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                    done,
    output wire                    finishing,
    output wire                    active,
    output wire                    pass,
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
    // compares read only the equal flag
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`RPK_LFLAG_W-1:0] rsp_flags,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [ `RPK_WORD_W-1:0] rsp_w0,
    input  wire [ `RPK_WORD_W-1:0] rsp_wtop
);

  localparam AW = `RPK_OPM_AW;
  localparam PC_W = `RPK_XPC_W;
  localparam CNT_W = `RPK_XCNT_W;
  localparam MASK_W = `RPK_XU_MASK_W;
  localparam SLOTS = `RPK_XCHK_SLOTS;
  localparam CHK_W = `RPK_XCHK_W;
  localparam TIMER_W = 8;
  localparam AT_W = `RPK_XOFF_W + AW;
  localparam REST_W = `RPK_XMK_W + 4 * AT_W + 3 + `RPK_XCOND_W;
  localparam [`RPK_M_W-1:0] LANE_MAX_M = `RPK_MAX_M;

  localparam STATE_W = 2;
  localparam [STATE_W-1:0] S_IDLE = 2'd0;
  localparam [STATE_W-1:0] S_RUN = 2'd1;
  localparam [STATE_W-1:0] S_FINISH = 2'd2;

  localparam [PC_W-1:0] PC_CRT = 8'd0;
  localparam [PC_W-1:0] PC_DH = 8'd128;

  // fetched instruction
  reg  [     STATE_W-1:0] state_reg;
  reg  [     STATE_W-1:0] state_n_reg;
  reg  [     STATE_W-1:0] state_next;
  reg  [        PC_W-1:0] pc_reg;
  reg  [        PC_W-1:0] pc_n_reg;
  reg  [        PC_W-1:0] pc_next;
  reg  [ `RPK_UNIT_W-1:0] unit_reg;
  reg  [`RPK_CMDOP_W-1:0] op_reg;
  reg  [    `RPK_M_W-1:0] m_reg;
  reg  [          AW-1:0] a_reg;
  reg  [          AW-1:0] b_reg;
  reg  [          AW-1:0] n_reg;
  reg  [          AW-1:0] d_reg;
  reg  [  `RPK_SEL_W-1:0] sel_reg;
  reg  [             1:0] yone_reg;
  reg  [      MASK_W-1:0] wait_reg;
  reg                     imm_reg;
  reg                     shift_reg;
  reg                     last_reg;
  reg                     fin_reg;
  reg  [  `RPK_XSW_W-1:0] swap_reg;
  reg  [ `RPK_XCAP_W-1:0] cap_reg;
  reg  [             2:0] chk_reg;
  reg  [ `RPK_XENT_W-1:0] enter_reg;
  reg  [  `RPK_XLK_W-1:0] loop_kind_reg;
  reg  [             3:0] back_reg;
  reg                     skip_reg;

  // complement of each fetched field
  reg  [ `RPK_UNIT_W-1:0] unit_n_reg;
  reg  [`RPK_CMDOP_W-1:0] op_n_reg;
  reg  [    `RPK_M_W-1:0] m_n_reg;
  reg  [          AW-1:0] a_n_reg;
  reg  [          AW-1:0] b_n_reg;
  reg  [          AW-1:0] n_n_reg;
  reg  [          AW-1:0] d_n_reg;
  reg  [  `RPK_SEL_W-1:0] sel_n_reg;
  reg  [             1:0] yone_n_reg;
  reg  [      MASK_W-1:0] wait_n_reg;
  reg                     imm_n_reg;
  reg                     shift_n_reg;
  reg                     last_n_reg;
  reg                     fin_n_reg;
  reg  [  `RPK_XSW_W-1:0] swap_n_reg;
  reg  [ `RPK_XCAP_W-1:0] cap_n_reg;
  reg  [             2:0] chk_n_reg;
  reg  [ `RPK_XENT_W-1:0] enter_n_reg;
  reg  [  `RPK_XLK_W-1:0] loop_kind_n_reg;
  reg  [             3:0] back_n_reg;
  reg                     skip_n_reg;

  // the fields of the row that the fetch turns into lengths, addresses, y-one and the
  // skip, as fetched, and the row's parity bit with its complement
  reg  [      REST_W-1:0] rest_reg;
  reg                     parity_reg;
  reg                     parity_n_reg;
  reg                     parity_split_reg;

  // job parameters, with complements
  reg  [             3:0] class_reg;
  reg  [    `RPK_M_W-1:0] len_k_reg;
  reg  [             3:0] class_n_reg;
  reg  [    `RPK_M_W-1:0] len_k_n_reg;

  // loop counters, their sum is fixed
  reg  [       CNT_W-1:0] up_reg;
  reg  [       CNT_W-1:0] down_reg;
  reg  [       CNT_W-1:0] count_last_reg;
  reg  [  `RPK_XLK_W-1:0] running_loop_reg;
  reg  [  `RPK_XLK_W-1:0] running_loop_n_reg;
  reg  [       CNT_W-1:0] up_next;
  reg  [       CNT_W-1:0] down_next;

  reg  [      MASK_W-1:0] busy_reg;
  reg  [     TIMER_W-1:0] timer_reg;
  reg  [ `RPK_XCAP_W-1:0] lane_cap_reg;
  reg  [             2:0] lane_chk_reg;
  reg  [ `RPK_XCAP_W-1:0] lane_cap_n_reg;
  reg  [             2:0] lane_chk_n_reg;
  reg  [       CHK_W-1:0] code_reg           [0:SLOTS-1];
  reg                     bad_reg;
  reg                     twice_mismatch_reg;
  reg                     fault_state_reg;
  reg                     fault_counter_reg;

  wire                    state_mismatch;
  wire                    held_mismatch;
  wire                    job_mismatch;
  wire                    counter_mismatch;
  wire                    running;
  wire                    ready;
  wire                    fire;
  wire                    issue;
  wire                    jump;
  wire                    boundary;
  wire                    boundary_zero;
  wire [      MASK_W-1:0] unit_mask;
  wire [      MASK_W-1:0] done_mask;
  wire                    timer_done;
  wire                    lane_done;
  wire                    bits_mismatch;
  wire                    swap_p_t;
  wire                    swap_p_f;
  wire                    swap_q_t;
  wire                    swap_q_f;

  assign state_mismatch = (state_reg != ~state_n_reg) || (pc_reg != ~pc_n_reg);
  assign counter_mismatch = (up_reg + down_reg) != count_last_reg;

  // the split is registered before it reaches the alarm and the gate, off the issue path
  assign held_mismatch = (unit_reg != ~unit_n_reg) || (op_reg != ~op_n_reg) || (m_reg != ~m_n_reg) ||
                         (a_reg != ~a_n_reg) || (b_reg != ~b_n_reg) || (n_reg != ~n_n_reg) ||
                         (d_reg != ~d_n_reg) || (sel_reg != ~sel_n_reg) || (yone_reg != ~yone_n_reg) ||
                         (wait_reg != ~wait_n_reg) || (imm_reg != ~imm_n_reg) ||
                         (shift_reg != ~shift_n_reg) || (last_reg != ~last_n_reg) ||
                         (fin_reg != ~fin_n_reg) || (swap_reg != ~swap_n_reg) || (cap_reg != ~cap_n_reg) ||
                         (chk_reg != ~chk_n_reg) || (enter_reg != ~enter_n_reg) ||
                         (loop_kind_reg != ~loop_kind_n_reg) || (back_reg != ~back_n_reg) ||
                         (skip_reg != ~skip_n_reg) || (parity_reg != !parity_n_reg);
  assign job_mismatch = (class_reg != ~class_n_reg) || (len_k_reg != ~len_k_n_reg) ||
                        (running_loop_reg != ~running_loop_n_reg) ||
                        (lane_cap_reg != ~lane_cap_n_reg) || (lane_chk_reg != ~lane_chk_n_reg);
  assign running = (state_reg == S_RUN);

  // an instruction fires once every unit it waits for is idle
  assign unit_mask = (unit_reg == `RPK_XU_NONE) ? {MASK_W{1'b0}} :
                     {{(MASK_W - 1) {1'b0}}, 1'b1} << unit_reg;
  assign ready = !(|(busy_reg & (wait_reg | unit_mask)));
  assign fire = running && (skip_reg || ready);
  assign issue = fire && !skip_reg && (unit_reg < `RPK_UNITS);
  assign jump = fire && last_reg && (up_reg != count_last_reg);
  assign boundary = fire && last_reg && (running_loop_reg == `RPK_XLK_MAIN) && (up_reg[5:0] == 6'd63);
  assign boundary_zero = ((up_reg + 1'b1) >> 6) == ({{(CNT_W - `RPK_M_W) {1'b0}}, len_k_reg} + 1'b1);

  // sequencing
  always @(*) begin
    state_next = state_reg;
    pc_next    = pc_reg;
    case (state_reg)
      S_IDLE: begin
        if (start) begin
          state_next = S_RUN;
          pc_next    = crt ? PC_CRT : PC_DH;
        end
      end
      S_RUN: begin
        if (fire) begin
          if (fin_reg) begin
            state_next = S_FINISH;
          end else if (jump) begin
            pc_next = pc_reg - {{(PC_W - 4) {1'b0}}, back_reg};
          end else begin
            pc_next = pc_reg + 1'b1;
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
      pc_reg      <= PC_CRT;
      pc_n_reg    <= ~PC_CRT;
    end else begin
      state_reg   <= state_next;
      state_n_reg <= ~state_next;
      pc_reg      <= pc_next;
      pc_n_reg    <= ~pc_next;
    end
  end

  // job parameters
  wire [`RPK_M_W-1:0] job_k = crt ? {1'b0, job_class[3:0], 2'b00} : {job_class[3:0], 3'b000};

  always @(posedge clk) begin
    if (!rst_n) begin
      class_reg   <= 4'd0;
      class_n_reg <= 4'hf;
      len_k_reg   <= {`RPK_M_W{1'b0}};
      len_k_n_reg <= {`RPK_M_W{1'b1}};
    end else if ((state_reg == S_IDLE) && start) begin
      class_reg   <= job_class[3:0];
      class_n_reg <= ~job_class[3:0];
      len_k_reg   <= job_k;
      len_k_n_reg <= ~job_k;
    end
  end

  // fetch
  wire [ `RPK_UNIT_W-1:0] row_unit;
  wire [`RPK_CMDOP_W-1:0] row_op;
  wire [  `RPK_XMK_W-1:0] row_mk;
  wire [ `RPK_XOFF_W-1:0] row_a_off;
  wire [          AW-1:0] row_a_base;
  wire [ `RPK_XOFF_W-1:0] row_b_off;
  wire [          AW-1:0] row_b_base;
  wire [ `RPK_XOFF_W-1:0] row_n_off;
  wire [          AW-1:0] row_n_base;
  wire [ `RPK_XOFF_W-1:0] row_d_off;
  wire [          AW-1:0] row_d_base;
  wire [  `RPK_SEL_W-1:0] row_sel;
  wire [             1:0] row_yone;
  wire [      MASK_W-1:0] row_wait;
  wire                    row_yone_first;
  wire                    row_imm;
  wire                    row_shift;
  wire                    row_last;
  wire                    row_fin;
  wire [  `RPK_XSW_W-1:0] row_swap;
  wire [ `RPK_XCAP_W-1:0] row_cap;
  wire [             2:0] row_chk;
  wire [`RPK_XCOND_W-1:0] row_cond;
  wire [ `RPK_XENT_W-1:0] row_enter;
  wire [  `RPK_XLK_W-1:0] row_loop;
  wire [             3:0] row_back;
  wire                    row_parity;

  rpk_expseq_prog u_prog (
      .pc        (pc_next),
      .unit      (row_unit),
      .op        (row_op),
      .mk        (row_mk),
      .a_off     (row_a_off),
      .a_base    (row_a_base),
      .b_off     (row_b_off),
      .b_base    (row_b_base),
      .n_off     (row_n_off),
      .n_base    (row_n_base),
      .d_off     (row_d_off),
      .d_base    (row_d_base),
      .sel       (row_sel),
      .yone      (row_yone),
      .wait_mask (row_wait),
      .yone_first(row_yone_first),
      .imm       (row_imm),
      .shift     (row_shift),
      .last      (row_last),
      .fin       (row_fin),
      .swap      (row_swap),
      .cap       (row_cap),
      .chk       (row_chk),
      .cond      (row_cond),
      .enter_kind(row_enter),
      .loop_kind (row_loop),
      .back      (row_back),
      .parity    (row_parity)
  );

  // the class and the counters come from their next values, as the fetch does
  wire [3:0] fetch_class = ((state_reg == S_IDLE) && start) ? job_class[3:0] : class_reg;
  wire [`RPK_M_W-1:0] fetch_k = ((state_reg == S_IDLE) && start) ? job_k : len_k_reg;
  wire [`RPK_M_W-1:0] fetch_m = {fetch_class, 3'b000};
  wire [CNT_W-1:0] fetch_word_index = up_next >> 6;
  wire [AW-1:0] fetch_word = {{(AW - `RPK_M_W) {1'b0}}, fetch_k} - fetch_word_index[AW-1:0];

  function [AW-1:0] place;
    input [`RPK_XOFF_W-1:0] off;
    input [AW-1:0] base;
    input [AW-1:0] len_k;
    input [AW-1:0] index;
    input [AW-1:0] word;
    begin
      case (off)
        `RPK_XOFF_K: place = base + len_k;
        `RPK_XOFF_I: place = base + index;
        `RPK_XOFF_WORD: place = base + word;
        default: place = base;
      endcase
    end
  endfunction

  wire k1_fits = (fetch_k < LANE_MAX_M);

  reg [`RPK_M_W-1:0] fetch_len;
  always @(*) begin
    case (row_mk)
      `RPK_XMK_K: fetch_len = fetch_k;
      `RPK_XMK_K1: fetch_len = fetch_k + 1'b1;
      `RPK_XMK_K2: fetch_len = fetch_k + 7'd2;
      `RPK_XMK_ONE: fetch_len = 7'd1;
      `RPK_XMK_TWO: fetch_len = 7'd2;
      `RPK_XMK_K1_LOW: fetch_len = k1_fits ? fetch_k + 1'b1 : LANE_MAX_M;
      `RPK_XMK_K1_HIGH: fetch_len = fetch_k + 1'b1 - LANE_MAX_M;
      default: fetch_len = fetch_m;
    endcase
  end

  wire [AW-1:0] fetch_k_wide = {{(AW - `RPK_M_W) {1'b0}}, fetch_k};
  wire [AW-1:0] fetch_index = up_next[AW-1:0];
  wire fetch_skip = ((row_cond == `RPK_XCOND_PREF) &&
                     !((up_next[5:0] == 6'd0) &&
                       (fetch_word_index < {{(CNT_W - `RPK_M_W) {1'b0}}, fetch_k}))) ||
                    ((row_cond == `RPK_XCOND_CMP) &&
                     !((up_next[5:0] == 6'd1) && (fetch_word_index != {CNT_W{1'b0}}))) ||
                    ((row_cond == `RPK_XCOND_ONCE) && (up_next != {{(CNT_W - 1) {1'b0}}, 1'b1})) ||
                    ((row_mk == `RPK_XMK_K1_HIGH) && k1_fits);
  wire fetch = ((state_reg == S_IDLE) && start) || fire;

  wire [AW-1:0] fetch_a = place(row_a_off, row_a_base, fetch_k_wide, fetch_index, fetch_word);
  wire [AW-1:0] fetch_b = place(row_b_off, row_b_base, fetch_k_wide, fetch_index, fetch_word);
  wire [AW-1:0] fetch_n = place(row_n_off, row_n_base, fetch_k_wide, fetch_index, fetch_word);
  wire [AW-1:0] fetch_d = place(row_d_off, row_d_base, fetch_k_wide, fetch_index, fetch_word);
  wire [1:0] fetch_yone = (row_yone_first && (up_next != {CNT_W{1'b0}})) ? 2'b00 : row_yone;

  wire [4*AT_W-1:0] row_at = {
    row_a_off, row_a_base, row_b_off, row_b_base, row_n_off, row_n_base, row_d_off, row_d_base
  };
  wire [REST_W-1:0] row_rest = {row_mk, row_at, row_yone, row_yone_first, row_cond};

  // every field is held with its complement
  always @(posedge clk) begin
    if (!rst_n) begin
      unit_reg        <= `RPK_XU_NONE;
      unit_n_reg      <= ~`RPK_XU_NONE;
      op_reg          <= {`RPK_CMDOP_W{1'b0}};
      op_n_reg        <= {`RPK_CMDOP_W{1'b1}};
      m_reg           <= {`RPK_M_W{1'b0}};
      m_n_reg         <= {`RPK_M_W{1'b1}};
      a_reg           <= {AW{1'b0}};
      a_n_reg         <= {AW{1'b1}};
      b_reg           <= {AW{1'b0}};
      b_n_reg         <= {AW{1'b1}};
      n_reg           <= {AW{1'b0}};
      n_n_reg         <= {AW{1'b1}};
      d_reg           <= {AW{1'b0}};
      d_n_reg         <= {AW{1'b1}};
      sel_reg         <= {`RPK_SEL_W{1'b0}};
      sel_n_reg       <= {`RPK_SEL_W{1'b1}};
      yone_reg        <= 2'b00;
      yone_n_reg      <= 2'b11;
      wait_reg        <= {MASK_W{1'b1}};
      wait_n_reg      <= {MASK_W{1'b0}};
      imm_reg         <= 1'b0;
      imm_n_reg       <= 1'b1;
      shift_reg       <= 1'b0;
      shift_n_reg     <= 1'b1;
      last_reg        <= 1'b0;
      last_n_reg      <= 1'b1;
      fin_reg         <= 1'b0;
      fin_n_reg       <= 1'b1;
      swap_reg        <= `RPK_XSW_NONE;
      swap_n_reg      <= ~`RPK_XSW_NONE;
      cap_reg         <= `RPK_XCAP_NONE;
      cap_n_reg       <= ~`RPK_XCAP_NONE;
      chk_reg         <= 3'd0;
      chk_n_reg       <= 3'd7;
      enter_reg       <= `RPK_XENT_NONE;
      enter_n_reg     <= ~`RPK_XENT_NONE;
      loop_kind_reg   <= `RPK_XLK_MAIN;
      loop_kind_n_reg <= ~`RPK_XLK_MAIN;
      back_reg        <= 4'd0;
      back_n_reg      <= 4'd15;
      skip_reg        <= 1'b0;
      skip_n_reg      <= 1'b1;
      rest_reg        <= {REST_W{1'b0}};
      parity_reg      <= 1'b0;
      parity_n_reg    <= 1'b1;
    end else if (fetch) begin
      unit_reg        <= row_unit;
      unit_n_reg      <= ~row_unit;
      op_reg          <= row_op;
      op_n_reg        <= ~row_op;
      m_reg           <= fetch_len;
      m_n_reg         <= ~fetch_len;
      a_reg           <= fetch_a;
      a_n_reg         <= ~fetch_a;
      b_reg           <= fetch_b;
      b_n_reg         <= ~fetch_b;
      n_reg           <= fetch_n;
      n_n_reg         <= ~fetch_n;
      d_reg           <= fetch_d;
      d_n_reg         <= ~fetch_d;
      sel_reg         <= row_sel;
      sel_n_reg       <= ~row_sel;
      yone_reg        <= fetch_yone;
      yone_n_reg      <= ~fetch_yone;
      wait_reg        <= row_wait;
      wait_n_reg      <= ~row_wait;
      imm_reg         <= row_imm;
      imm_n_reg       <= !row_imm;
      shift_reg       <= row_shift;
      shift_n_reg     <= !row_shift;
      last_reg        <= row_last;
      last_n_reg      <= !row_last;
      fin_reg         <= row_fin;
      fin_n_reg       <= !row_fin;
      swap_reg        <= row_swap;
      swap_n_reg      <= ~row_swap;
      cap_reg         <= row_cap;
      cap_n_reg       <= ~row_cap;
      chk_reg         <= row_chk;
      chk_n_reg       <= ~row_chk;
      enter_reg       <= row_enter;
      enter_n_reg     <= ~row_enter;
      loop_kind_reg   <= row_loop;
      loop_kind_n_reg <= ~row_loop;
      back_reg        <= row_back;
      back_n_reg      <= ~row_back;
      skip_reg        <= fetch_skip;
      skip_n_reg      <= !fetch_skip;
      rest_reg        <= row_rest;
      parity_reg      <= row_parity;
      parity_n_reg    <= !row_parity;
    end
  end

  // Every entry held while the program runs must give odd parity with the address it was
  // fetched from. The check is registered off the issue path, so a fetched entry may issue
  // in the cycle before its alarm.
  wire held_odd = ^{unit_reg, op_reg, sel_reg, wait_reg, imm_reg, shift_reg, last_reg, fin_reg,
                    swap_reg, cap_reg, chk_reg, enter_reg, loop_kind_reg, back_reg, rest_reg,
                    parity_reg, pc_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      parity_split_reg <= 1'b0;
    end else begin
      parity_split_reg <= running && !held_odd;
    end
  end

  // loop counts
  function [CNT_W-1:0] loop_last;
    input [`RPK_XLK_W-1:0] kind;
    input [`RPK_M_W-1:0] len_k;
    begin
      case (kind)
        `RPK_XLK_MAIN: loop_last = {{(CNT_W - `RPK_M_W - 6) {1'b0}}, len_k + 1'b1, 6'd0};
        `RPK_XLK_CHECK: loop_last = `RPK_XSEQ_E_BITS;
        `RPK_XLK_WORDS: loop_last = {{(CNT_W - `RPK_M_W) {1'b0}}, len_k - 1'b1};
        default: loop_last = `RPK_XSQUARINGS - 1;
      endcase
    end
  endfunction

  wire entering = fire && (enter_reg != `RPK_XENT_NONE);

  always @(*) begin
    up_next   = up_reg;
    down_next = down_reg;
    if (entering) begin
      up_next   = {CNT_W{1'b0}};
      down_next = loop_last(loop_kind_reg, len_k_reg);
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
      up_reg             <= {CNT_W{1'b0}};
      down_reg           <= {CNT_W{1'b0}};
      count_last_reg     <= {CNT_W{1'b0}};
      running_loop_reg   <= `RPK_XLK_MAIN;
      running_loop_n_reg <= ~`RPK_XLK_MAIN;
    end else begin
      up_reg   <= up_next;
      down_reg <= down_next;
      if (entering) begin
        count_last_reg     <= loop_last(loop_kind_reg, len_k_reg);
        running_loop_reg   <= loop_kind_reg;
        running_loop_n_reg <= ~loop_kind_reg;
      end
    end
  end

  // unit occupancy, from issue to done
  assign timer_done = busy_reg[`RPK_XU_TIMER] && (timer_reg == {TIMER_W{1'b0}});
  assign done_mask  = {timer_done, unit_done};

  always @(posedge clk) begin
    if (!rst_n || (state_reg == S_IDLE)) begin
      busy_reg  <= {MASK_W{1'b0}};
      timer_reg <= {TIMER_W{1'b0}};
    end else begin
      busy_reg <= (busy_reg & ~done_mask) | ({MASK_W{fire && !skip_reg}} & unit_mask);
      if (fire && !skip_reg && (unit_reg == `RPK_XU_TIMER)) begin
        timer_reg <= {m_reg, 1'b0} + 1'b1;
      end else if (busy_reg[`RPK_XU_TIMER]) begin
        timer_reg <= timer_reg - 1'b1;
      end
    end
  end

  // lane results land with the lane's done, and the program never runs both lanes at once
  assign lane_done = unit_done[`RPK_UNIT_LANE0] || unit_done[`RPK_UNIT_LANE1];

  always @(posedge clk) begin
    if (!rst_n) begin
      lane_cap_reg   <= `RPK_XCAP_NONE;
      lane_chk_reg   <= 3'd0;
      lane_cap_n_reg <= ~`RPK_XCAP_NONE;
      lane_chk_n_reg <= 3'd7;
    end else if (issue && ((unit_reg == `RPK_UNIT_LANE0) || (unit_reg == `RPK_UNIT_LANE1))) begin
      lane_cap_reg   <= cap_reg;
      lane_chk_reg   <= chk_reg;
      lane_cap_n_reg <= ~cap_reg;
      lane_chk_n_reg <= ~chk_reg;
    end
  end

  integer s;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (s = 0; s < SLOTS; s = s + 1) begin
        code_reg[s] <= `RPK_XCHK_FAIL;
      end
    end else if ((state_reg == S_IDLE) && start) begin
      for (s = 0; s < SLOTS; s = s + 1) begin
        code_reg[s] <= `RPK_XCHK_FAIL;
      end
    end else if (lane_done && (lane_cap_reg == `RPK_XCAP_CHK)) begin
      code_reg[lane_chk_reg] <= rsp_flags[`RPK_LFLAG_EQ] ? `RPK_XCHK_PASS : `RPK_XCHK_FAIL;
    end
  end

  // exponent bits
  rpk_expseq_bits u_bits (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        ((state_reg == S_IDLE) || (state_reg == S_FINISH)),
      .load_next    (entering && (enter_reg == `RPK_XENT_NEXT)),
      .load_exp     (entering && (enter_reg == `RPK_XENT_EXP)),
      .boundary     (boundary),
      .boundary_zero(boundary_zero),
      .shift_p      (issue && shift_reg && (swap_reg == `RPK_XSW_P)),
      .shift_q      (issue && shift_reg && (swap_reg == `RPK_XSW_Q)),
      .cap_next     (lane_done && (lane_cap_reg == `RPK_XCAP_NEXT)),
      .cap_exp      (lane_done && (lane_cap_reg == `RPK_XCAP_EXP)),
      .cap_cmp      (lane_done && (lane_cap_reg == `RPK_XCAP_CMP)),
      .rsp_w0       (rsp_w0),
      .rsp_wtop     (rsp_wtop),
      .swap_p_t     (swap_p_t),
      .swap_p_f     (swap_p_f),
      .swap_q_t     (swap_q_t),
      .swap_q_f     (swap_q_f),
      .mismatch     (bits_mismatch)
  );

  // the two formations of a blinded exponent must agree
  always @(posedge clk) begin
    if (!rst_n || (state_reg == S_IDLE)) begin
      twice_mismatch_reg <= 1'b0;
    end else begin
      twice_mismatch_reg <= lane_done && (lane_cap_reg == `RPK_XCAP_TWICE) && !rsp_flags[`RPK_LFLAG_EQ];
    end
  end

  // every fault of the job keeps its gate shut
  always @(posedge clk) begin
    if (!rst_n) begin
      bad_reg           <= 1'b1;
      fault_state_reg   <= 1'b0;
      fault_counter_reg <= 1'b0;
    end else begin
      if ((state_reg == S_IDLE) && start) begin
        bad_reg <= 1'b0;
      end else if (counter_mismatch || bits_mismatch || twice_mismatch_reg || held_mismatch ||
                   parity_split_reg || job_mismatch) begin
        bad_reg <= 1'b1;
      end
      fault_state_reg   <= state_mismatch || held_mismatch || parity_split_reg || job_mismatch;
      fault_counter_reg <= counter_mismatch;
    end
  end

  reg all_pass;
  always @(*) begin
    all_pass = !bad_reg;
    for (s = 0; s < SLOTS; s = s + 1) begin
      all_pass = all_pass && (code_reg[s] == `RPK_XCHK_PASS);
    end
  end

  assign cmd_valid = issue;
  assign cmd_unit = unit_reg;
  assign cmd_op = op_reg;
  assign cmd_m = m_reg;
  assign cmd_a = a_reg;
  assign cmd_b = b_reg;
  assign cmd_n = n_reg;
  assign cmd_d = d_reg;
  assign cmd_sel = sel_reg;
  assign cmd_swap_t = (swap_reg == `RPK_XSW_P) ? swap_p_t : (swap_reg == `RPK_XSW_Q) ? swap_q_t : 1'b0;
  assign cmd_swap_f = (swap_reg == `RPK_XSW_P) ? swap_p_f : (swap_reg == `RPK_XSW_Q) ? swap_q_f : 1'b1;
  assign cmd_yone = yone_reg;
  assign cmd_imm = imm_reg;

  assign done = (state_reg == S_FINISH);
  assign finishing = fire && fin_reg;
  assign active = (state_reg != S_IDLE);
  assign pass = all_pass && !counter_mismatch;
  assign fault_state = fault_state_reg;
  assign fault_counter = fault_counter_reg;
  assign fault_bits = bits_mismatch || twice_mismatch_reg;

endmodule
