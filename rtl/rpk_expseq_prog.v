`include "rpk_defs.vh"

module rpk_expseq_prog (
    input  wire [    `RPK_XPC_W-1:0] pc,
    output wire [   `RPK_UNIT_W-1:0] unit,
    output wire [  `RPK_CMDOP_W-1:0] op,
    output wire [    `RPK_XMK_W-1:0] mk,
    output wire [   `RPK_XOFF_W-1:0] a_off,
    output wire [   `RPK_OPM_AW-1:0] a_base,
    output wire [   `RPK_XOFF_W-1:0] b_off,
    output wire [   `RPK_OPM_AW-1:0] b_base,
    output wire [   `RPK_XOFF_W-1:0] n_off,
    output wire [   `RPK_OPM_AW-1:0] n_base,
    output wire [   `RPK_XOFF_W-1:0] d_off,
    output wire [   `RPK_OPM_AW-1:0] d_base,
    output wire [    `RPK_SEL_W-1:0] sel,
    output wire [               1:0] yone,
    output wire [`RPK_XU_MASK_W-1:0] wait_mask,
    output wire                      yone_first,
    output wire                      imm,
    output wire                      shift,
    output wire                      last,
    output wire                      fin,
    output wire [    `RPK_XSW_W-1:0] swap,
    output wire [   `RPK_XCAP_W-1:0] cap,
    output wire [               2:0] chk,
    output wire [  `RPK_XCOND_W-1:0] cond,
    output wire [   `RPK_XENT_W-1:0] enter_kind,
    output wire [    `RPK_XLK_W-1:0] loop_kind,
    output wire [               3:0] back,
    output wire                      parity
);

  localparam AW = `RPK_OPM_AW;
  localparam PC_W = `RPK_XPC_W;
  localparam AT_W = `RPK_XOFF_W + AW;
  localparam CTL_W = 24;
  localparam ROW_W = `RPK_UNIT_W + `RPK_CMDOP_W + `RPK_XMK_W + 4 * AT_W + `RPK_SEL_W + 2 +
                     `RPK_XU_MASK_W + CTL_W;

  // control fields
  localparam SWAP_LSB = 5;
  localparam CAP_LSB = 7;
  localparam CHK_LSB = 10;
  localparam COND_LSB = 13;
  localparam ENTER_LSB = 15;
  localparam LOOP_LSB = 17;
  localparam BACK_LSB = 20;

  // program entries
  localparam [PC_W-1:0] PC_CRT = 8'd0;
  localparam [PC_W-1:0] PC_DH = 8'd128;

  // job layout
  localparam [AW-1:0] MSG = `RPK_LAY_PRV_MSG;
  localparam [AW-1:0] N = `RPK_LAY_PRV_N;
  localparam [AW-1:0] E = `RPK_LAY_PRV_E;
  localparam [AW-1:0] P = `RPK_LAY_PRV_P;
  localparam [AW-1:0] Q = `RPK_LAY_PRV_Q;
  localparam [AW-1:0] DP = `RPK_LAY_PRV_DP;
  localparam [AW-1:0] DQ = `RPK_LAY_PRV_DQ;
  localparam [AW-1:0] QINV = `RPK_LAY_PRV_QINV;
  localparam [AW-1:0] AM = `RPK_LAY_PRV_AM;
  localparam [AW-1:0] BM = `RPK_LAY_PRV_BM;
  localparam [AW-1:0] RES = `RPK_LAY_PRV_RES;
  localparam [AW-1:0] AM_NEW = `RPK_LAY_PRV_AM_NEW;
  localparam [AW-1:0] BM_NEW = `RPK_LAY_PRV_BM_NEW;
  localparam [AW-1:0] ENT = `RPK_LAY_PRV_ENT;

  // scratch slots of 64 words
  localparam [AW-1:0] TA1 = `RPK_LAY_PRV_SCR;
  localparam [AW-1:0] TB1 = TA1 + 11'd64;
  localparam [AW-1:0] TC = TA1 + 11'd128;
  localparam [AW-1:0] U0 = TA1 + 11'd192;
  localparam [AW-1:0] V0 = TA1 + 11'd256;
  localparam [AW-1:0] U1 = TA1 + 11'd320;
  localparam [AW-1:0] V1 = TA1 + 11'd384;
  localparam [AW-1:0] CP = TA1 + 11'd448;
  localparam [AW-1:0] ONEN = TA1 + 11'd512;
  localparam [AW-1:0] X = TA1 + 11'd576;
  localparam [AW-1:0] SE = TA1 + 11'd640;
  localparam [AW-1:0] CK = TA1 + 11'd704;
  localparam [AW-1:0] RES2 = TA1 + 11'd768;
  localparam [AW-1:0] TRF = TA1 + 11'd832;
  // d_q' is placed one word after d_p', so a single probe returns both words
  localparam [AW-1:0] DPB = TA1 + 11'd896;
  localparam [AW-1:0] DPB2 = DPB + 11'd66;
  localparam [AW-1:0] WN = 11'd2040;
  localparam [AW-1:0] WP = 11'd2041;
  localparam [AW-1:0] WQ = 11'd2042;

  // half-length vectors in freed slots
  localparam [AW-1:0] ONEP = TA1;
  localparam [AW-1:0] ONEQ = TA1 + 11'd32;
  localparam [AW-1:0] R2P = TB1;
  localparam [AW-1:0] R3P = TB1 + 11'd32;
  localparam [AW-1:0] R2Q = TC;
  localparam [AW-1:0] R3Q = TC + 11'd32;
  localparam [AW-1:0] T1P = U0;
  localparam [AW-1:0] T1Q = U0 + 11'd32;
  localparam [AW-1:0] G1 = U0;
  localparam [AW-1:0] G2 = U0 + 11'd32;
  localparam [AW-1:0] ONEV = V0;
  localparam [AW-1:0] PM1 = V0 + 11'd32;
  localparam [AW-1:0] QM1 = U1;
  localparam [AW-1:0] T2P = U1 + 11'd32;
  localparam [AW-1:0] H = U1 + 11'd32;
  localparam [AW-1:0] T2Q = V1;
  localparam [AW-1:0] TRH = V1 + 11'd32;
  localparam [AW-1:0] R2N = TA1;
  localparam [AW-1:0] CP2 = TA1;

  // dh ladder check vectors, in slots free once the ladder runs
  localparam [AW-1:0] BASE = X;
  localparam [AW-1:0] R0_OUT = U0;
  localparam [AW-1:0] R1_OUT = V0;
  localparam [AW-1:0] R0_BASE = U1;

  // squaring seeds, each followed by 2^(64(k-1)) for p and q
  localparam [AW-1:0] SQP = U0;
  localparam [AW-1:0] SQQ = V0;
  localparam [AW-1:0] SQN = U0;

  // units
  localparam [`RPK_UNIT_W-1:0] MM0 = `RPK_UNIT_MM0;
  localparam [`RPK_UNIT_W-1:0] MM1 = `RPK_UNIT_MM1;
  localparam [`RPK_UNIT_W-1:0] LANE0 = `RPK_UNIT_LANE0;
  localparam [`RPK_UNIT_W-1:0] LANE1 = `RPK_UNIT_LANE1;
  localparam [`RPK_UNIT_W-1:0] CONST = `RPK_UNIT_CONST;
  localparam [`RPK_UNIT_W-1:0] KEY = `RPK_UNIT_KEY;
  localparam [`RPK_UNIT_W-1:0] TIMER = `RPK_XU_TIMER;
  localparam [`RPK_UNIT_W-1:0] NO_UNIT = `RPK_XU_NONE;

  // operations
  localparam [`RPK_CMDOP_W-1:0] NOP = 4'd0;
  localparam [`RPK_CMDOP_W-1:0] MM_LOAD = `RPK_MM_LOAD;
  localparam [`RPK_CMDOP_W-1:0] MM_LOADW = `RPK_MM_LOADW;
  localparam [`RPK_CMDOP_W-1:0] MM_MUL = `RPK_MM_MUL;
  localparam [`RPK_CMDOP_W-1:0] MM_LADDER = `RPK_MM_LADDER;
  localparam [`RPK_CMDOP_W-1:0] MM_MUL_OUT = `RPK_MM_MUL_OUT;
  localparam [`RPK_CMDOP_W-1:0] LANE_MODADD = `RPK_LANE_MODADD;
  localparam [`RPK_CMDOP_W-1:0] LANE_MODSUB = `RPK_LANE_MODSUB;
  localparam [`RPK_CMDOP_W-1:0] LANE_SUB = `RPK_LANE_SUB;
  localparam [`RPK_CMDOP_W-1:0] LANE_CMP = `RPK_LANE_CMP;
  localparam [`RPK_CMDOP_W-1:0] LANE_PROBE = `RPK_LANE_PROBE;
  localparam [`RPK_CMDOP_W-1:0] LANE_CONST = `RPK_LANE_CONST;
  localparam [`RPK_CMDOP_W-1:0] LANE_ENT = `RPK_LANE_ENT;
  localparam [`RPK_CMDOP_W-1:0] CONST_W = `RPK_CONST_W;
  localparam [`RPK_CMDOP_W-1:0] CONST_RMODN = `RPK_CONST_RMODN;
  localparam [`RPK_CMDOP_W-1:0] CONST_R2 = `RPK_CONST_R2;
  localparam [`RPK_CMDOP_W-1:0] CONST_R2PREP = `RPK_CONST_R2PREP;
  localparam [`RPK_CMDOP_W-1:0] CONST_WMAC = `RPK_CONST_WMAC;
  localparam [`RPK_CMDOP_W-1:0] KEY_PAIR = `RPK_KEY_PAIR;

  // lengths
  localparam [`RPK_XMK_W-1:0] LEN_M = `RPK_XMK_M;
  localparam [`RPK_XMK_W-1:0] LEN_K = `RPK_XMK_K;
  localparam [`RPK_XMK_W-1:0] LEN_K1 = `RPK_XMK_K1;
  localparam [`RPK_XMK_W-1:0] LEN_K2 = `RPK_XMK_K2;
  localparam [`RPK_XMK_W-1:0] LEN_ONE = `RPK_XMK_ONE;
  localparam [`RPK_XMK_W-1:0] LEN_TWO = `RPK_XMK_TWO;
  localparam [`RPK_XMK_W-1:0] LEN_K1_LOW = `RPK_XMK_K1_LOW;
  localparam [`RPK_XMK_W-1:0] LEN_K1_HIGH = `RPK_XMK_K1_HIGH;
  localparam [AW-1:0] LANE_WORDS = `RPK_MAX_M;

  // multiplier stores
  localparam [`RPK_SEL_W-1:0] SEL_NONE = {`RPK_SEL_W{1'b0}};
  localparam [`RPK_SEL_W-1:0] SEL_N = 1 << `RPK_SEL_N;
  localparam [`RPK_SEL_W-1:0] SEL_XA = 1 << `RPK_SEL_XA;
  localparam [`RPK_SEL_W-1:0] SEL_YA = 1 << `RPK_SEL_YA;
  localparam [`RPK_SEL_W-1:0] SEL_XB = 1 << `RPK_SEL_XB;
  localparam [`RPK_SEL_W-1:0] SEL_YB = 1 << `RPK_SEL_YB;

  // y replaced by one, per context
  localparam [1:0] YONE_NONE = 2'd0;
  localparam [1:0] YONE_A = 2'd1;
  localparam [1:0] YONE_B = 2'd2;

  // wait sets
  localparam [`RPK_XU_MASK_W-1:0] WAIT_MM0 = 1 << `RPK_UNIT_MM0;
  localparam [`RPK_XU_MASK_W-1:0] WAIT_MM1 = 1 << `RPK_UNIT_MM1;
  localparam [`RPK_XU_MASK_W-1:0] WAIT_LANE0 = 1 << `RPK_UNIT_LANE0;
  localparam [`RPK_XU_MASK_W-1:0] WAIT_CONST = 1 << `RPK_UNIT_CONST;
  localparam [`RPK_XU_MASK_W-1:0] WAIT_TIMER = 1 << `RPK_XU_TIMER;
  localparam [`RPK_XU_MASK_W-1:0] WAIT_ALL = {`RPK_XU_MASK_W{1'b1}};
  localparam [`RPK_XU_MASK_W-1:0] WAIT_EXCEPT_MM0 = WAIT_ALL & ~WAIT_MM0;
  localparam [`RPK_XU_MASK_W-1:0] WAIT_EXCEPT_MM1 = WAIT_ALL & ~WAIT_MM1;

  // control flags
  localparam [CTL_W-1:0] CTL_NONE = {CTL_W{1'b0}};
  localparam [CTL_W-1:0] CTL_YONE_FIRST = 24'h000001;
  localparam [CTL_W-1:0] CTL_IMM = 24'h000002;
  localparam [CTL_W-1:0] CTL_SHIFT = 24'h000004;
  localparam [CTL_W-1:0] CTL_LAST = 24'h000008;
  localparam [CTL_W-1:0] CTL_FIN = 24'h000010;

  function [CTL_W-1:0] swap_field;
    input [`RPK_XSW_W-1:0] value;
    swap_field = {{(CTL_W - `RPK_XSW_W - SWAP_LSB) {1'b0}}, value, {SWAP_LSB{1'b0}}};
  endfunction

  function [CTL_W-1:0] cap_field;
    input [`RPK_XCAP_W-1:0] value;
    cap_field = {{(CTL_W - `RPK_XCAP_W - CAP_LSB) {1'b0}}, value, {CAP_LSB{1'b0}}};
  endfunction

  function [CTL_W-1:0] cond_field;
    input [`RPK_XCOND_W-1:0] value;
    cond_field = {{(CTL_W - `RPK_XCOND_W - COND_LSB) {1'b0}}, value, {COND_LSB{1'b0}}};
  endfunction

  function [CTL_W-1:0] enter_field;
    input [`RPK_XENT_W-1:0] value;
    enter_field = {{(CTL_W - `RPK_XENT_W - ENTER_LSB) {1'b0}}, value, {ENTER_LSB{1'b0}}};
  endfunction

  function [CTL_W-1:0] loop_field;
    input [`RPK_XLK_W-1:0] value;
    loop_field = {{(CTL_W - `RPK_XLK_W - LOOP_LSB) {1'b0}}, value, {LOOP_LSB{1'b0}}};
  endfunction

  // control values
  localparam [CTL_W-1:0] SWAP_P = swap_field(`RPK_XSW_P);
  localparam [CTL_W-1:0] SWAP_Q = swap_field(`RPK_XSW_Q);
  localparam [CTL_W-1:0] CAP_NEXT = cap_field(`RPK_XCAP_NEXT);
  localparam [CTL_W-1:0] CAP_CMP = cap_field(`RPK_XCAP_CMP);
  localparam [CTL_W-1:0] CAP_CHK = cap_field(`RPK_XCAP_CHK);
  localparam [CTL_W-1:0] CAP_EXP = cap_field(`RPK_XCAP_EXP);
  localparam [CTL_W-1:0] CAP_TWICE = cap_field(`RPK_XCAP_TWICE);
  localparam [CTL_W-1:0] COND_PREF = cond_field(`RPK_XCOND_PREF);
  localparam [CTL_W-1:0] COND_CMP = cond_field(`RPK_XCOND_CMP);
  localparam [CTL_W-1:0] COND_ONCE = cond_field(`RPK_XCOND_ONCE);
  localparam [CTL_W-1:0] ENTER_PLAIN = enter_field(`RPK_XENT_PLAIN);
  localparam [CTL_W-1:0] ENTER_NEXT = enter_field(`RPK_XENT_NEXT);
  localparam [CTL_W-1:0] ENTER_EXP = enter_field(`RPK_XENT_EXP);
  localparam [CTL_W-1:0] LOOP_MAIN = loop_field(`RPK_XLK_MAIN);
  localparam [CTL_W-1:0] LOOP_CHECK = loop_field(`RPK_XLK_CHECK);
  localparam [CTL_W-1:0] LOOP_WORDS = loop_field(`RPK_XLK_WORDS);
  localparam [CTL_W-1:0] LOOP_SQR = loop_field(`RPK_XLK_SQR);

  localparam [AT_W-1:0] NOWHERE = {AT_W{1'b0}};

  function [AT_W-1:0] at;
    input [AW-1:0] base;
    at = {`RPK_XOFF_NONE, base};
  endfunction

  function [AT_W-1:0] at_k;
    input [AW-1:0] base;
    at_k = {`RPK_XOFF_K, base};
  endfunction

  function [AT_W-1:0] at_i;
    input [AW-1:0] base;
    at_i = {`RPK_XOFF_I, base};
  endfunction

  function [AT_W-1:0] at_word;
    input [AW-1:0] base;
    at_word = {`RPK_XOFF_WORD, base};
  endfunction

  function [CTL_W-1:0] check_slot;
    input [2:0] slot;
    check_slot = {{(CTL_W - 3 - CHK_LSB) {1'b0}}, slot, {CHK_LSB{1'b0}}} | CAP_CHK;
  endfunction

  // distance counts back from this entry to the loop head
  function [CTL_W-1:0] loop_end;
    input [3:0] distance;
    loop_end = {distance, {BACK_LSB{1'b0}}} | CTL_LAST;
  endfunction

  function [ROW_W-1:0] cmd;
    input [`RPK_UNIT_W-1:0] target;
    input [`RPK_CMDOP_W-1:0] operation;
    input [`RPK_XMK_W-1:0] length;
    input [AT_W-1:0] a_at;
    input [AT_W-1:0] b_at;
    input [AT_W-1:0] n_at;
    input [AT_W-1:0] d_at;
    input [`RPK_SEL_W-1:0] stores;
    input [1:0] y_one;
    input [`RPK_XU_MASK_W-1:0] waits;
    input [CTL_W-1:0] control;
    cmd = {target, operation, length, a_at, b_at, n_at, d_at, stores, y_one, waits, control};
  endfunction

  // Each row carries odd parity over itself and its address, so a row fetched from another
  // address fails its check. A row outside the programs is sealed with the address read.
  function [ROW_W:0] seal;
    input [PC_W-1:0] address;
    input [ROW_W-1:0] body;
    seal = {~^{address, body}, body};
  endfunction

  reg [ROW_W:0] row;

  // verilog_format: off
  always @(*) begin
    case (pc)
      // exponent and w values
      PC_CRT + 8'd0: row = seal(PC_CRT + 8'd0, cmd(LANE0, LANE_PROBE, LEN_ONE, at(E), NOWHERE, NOWHERE, NOWHERE, SEL_NONE, YONE_NONE, WAIT_ALL, CAP_EXP));
      PC_CRT + 8'd1: row = seal(PC_CRT + 8'd1, cmd(CONST, CONST_W, LEN_M, at(N), NOWHERE, NOWHERE, at(WN), SEL_NONE, YONE_NONE, WAIT_ALL, CTL_NONE));
      PC_CRT + 8'd2: row = seal(PC_CRT + 8'd2, cmd(CONST, CONST_W, LEN_M, at(P), NOWHERE, NOWHERE, at(WP), SEL_NONE, YONE_NONE, WAIT_ALL, CTL_NONE));
      PC_CRT + 8'd3: row = seal(PC_CRT + 8'd3, cmd(CONST, CONST_W, LEN_M, at(Q), NOWHERE, NOWHERE, at(WQ), SEL_NONE, YONE_NONE, WAIT_ALL, CTL_NONE));

      // n on both multipliers
      PC_CRT + 8'd4: row = seal(PC_CRT + 8'd4, cmd(MM0, MM_LOAD, LEN_M, at(N), NOWHERE, NOWHERE, NOWHERE, SEL_N, YONE_NONE, WAIT_ALL, CTL_NONE));
      PC_CRT + 8'd5: row = seal(PC_CRT + 8'd5, cmd(MM0, MM_LOADW, LEN_M, at(WN), NOWHERE, NOWHERE, NOWHERE, SEL_NONE, YONE_NONE, WAIT_ALL, CTL_NONE));
      PC_CRT + 8'd6: row = seal(PC_CRT + 8'd6, cmd(MM1, MM_LOAD, LEN_M, at(N), NOWHERE, NOWHERE, NOWHERE, SEL_N, YONE_NONE, WAIT_ALL, CTL_NONE));
      PC_CRT + 8'd7: row = seal(PC_CRT + 8'd7, cmd(MM1, MM_LOADW, LEN_M, at(WN), NOWHERE, NOWHERE, NOWHERE, SEL_NONE, YONE_NONE, WAIT_ALL, CTL_NONE));

      // refresh blinding pair
      PC_CRT + 8'd8: row = seal(PC_CRT + 8'd8, cmd(MM0, MM_LOAD, LEN_M, at(AM), NOWHERE, NOWHERE, NOWHERE, SEL_XA | SEL_YA, YONE_NONE, WAIT_ALL, CTL_NONE));
      PC_CRT + 8'd9: row = seal(PC_CRT + 8'd9, cmd(MM0, MM_LOAD, LEN_M, at(BM), NOWHERE, NOWHERE, NOWHERE, SEL_XB | SEL_YB, YONE_NONE, WAIT_ALL, CTL_NONE));
      PC_CRT + 8'd10: row = seal(PC_CRT + 8'd10, cmd(MM0, MM_MUL_OUT, LEN_M, NOWHERE, at(BM_NEW), NOWHERE, at(AM_NEW), SEL_NONE, YONE_NONE, WAIT_ALL, CTL_NONE));
      PC_CRT + 8'd11: row = seal(PC_CRT + 8'd11, cmd(MM1, MM_LOAD, LEN_M, at(AM), NOWHERE, NOWHERE, NOWHERE, SEL_XA | SEL_YA, YONE_NONE, WAIT_EXCEPT_MM0, CTL_NONE));
      PC_CRT + 8'd12: row = seal(PC_CRT + 8'd12, cmd(MM1, MM_LOAD, LEN_M, at(BM), NOWHERE, NOWHERE, NOWHERE, SEL_XB | SEL_YB, YONE_NONE, WAIT_EXCEPT_MM0, CTL_NONE));
      PC_CRT + 8'd13: row = seal(PC_CRT + 8'd13, cmd(MM1, MM_MUL_OUT, LEN_M, NOWHERE, at(TB1), NOWHERE, at(TA1), SEL_NONE, YONE_NONE, WAIT_EXCEPT_MM0, CTL_NONE));
      PC_CRT + 8'd14: row = seal(PC_CRT + 8'd14, cmd(LANE0, LANE_CMP, LEN_M, at(AM_NEW), at(TA1), NOWHERE, NOWHERE, SEL_NONE, YONE_NONE, WAIT_ALL, check_slot(3'd0)));
      PC_CRT + 8'd15: row = seal(PC_CRT + 8'd15, cmd(LANE0, LANE_CMP, LEN_M, at(BM_NEW), at(TB1), NOWHERE, NOWHERE, SEL_NONE, YONE_NONE, WAIT_ALL, check_slot(3'd1)));

      // blind message
      PC_CRT + 8'd16: row = seal(PC_CRT + 8'd16, cmd(LANE0, LANE_MODADD, LEN_M, at(MSG), at(AM_NEW), at(N), at(TC), SEL_NONE, YONE_NONE, WAIT_ALL, CTL_NONE));
      PC_CRT + 8'd17: row = seal(PC_CRT + 8'd17, cmd(MM0, MM_LOAD, LEN_M, at(TC), NOWHERE, NOWHERE, NOWHERE, SEL_XA, YONE_NONE, WAIT_ALL, CTL_NONE));
      PC_CRT + 8'd18: row = seal(PC_CRT + 8'd18, cmd(MM0, MM_LOAD, LEN_M, at(AM_NEW), NOWHERE, NOWHERE, NOWHERE, SEL_YA | SEL_XB | SEL_YB, YONE_NONE, WAIT_ALL, CTL_NONE));
      PC_CRT + 8'd19: row = seal(PC_CRT + 8'd19, cmd(MM0, MM_MUL_OUT, LEN_M, NOWHERE, at(V0), NOWHERE, at(U0), SEL_NONE, YONE_NONE, WAIT_ALL, CTL_NONE));
      PC_CRT + 8'd20: row = seal(PC_CRT + 8'd20, cmd(MM1, MM_LOAD, LEN_M, at(TC), NOWHERE, NOWHERE, NOWHERE, SEL_XA, YONE_NONE, WAIT_EXCEPT_MM0, CTL_NONE));
      PC_CRT + 8'd21: row = seal(PC_CRT + 8'd21, cmd(MM1, MM_LOAD, LEN_M, at(AM_NEW), NOWHERE, NOWHERE, NOWHERE, SEL_YA | SEL_XB | SEL_YB, YONE_NONE, WAIT_EXCEPT_MM0, CTL_NONE));
      PC_CRT + 8'd22: row = seal(PC_CRT + 8'd22, cmd(MM1, MM_MUL_OUT, LEN_M, NOWHERE, at(V1), NOWHERE, at(U1), SEL_NONE, YONE_NONE, WAIT_EXCEPT_MM0, CTL_NONE));
      PC_CRT + 8'd23: row = seal(PC_CRT + 8'd23, cmd(LANE0, LANE_CMP, LEN_M, at(U0), at(U1), NOWHERE, NOWHERE, SEL_NONE, YONE_NONE, WAIT_ALL, check_slot(3'd2)));
      PC_CRT + 8'd24: row = seal(PC_CRT + 8'd24, cmd(LANE0, LANE_CMP, LEN_M, at(V0), at(V1), NOWHERE, NOWHERE, SEL_NONE, YONE_NONE, WAIT_ALL, check_slot(3'd3)));
      PC_CRT + 8'd25: row = seal(PC_CRT + 8'd25, cmd(LANE0, LANE_MODSUB, LEN_M, at(U0), at(V0), at(N), at(CP), SEL_NONE, YONE_NONE, WAIT_ALL, CTL_NONE));

      // c' again from multiplier 1 and compare, both on lane 1
      // A lane 0 fault that bends both formations alike would pass a compare on lane 0. On lane 1 it meets
      // a good copy, and a lane 1 fault bends only the copy, which nothing else reads.
      PC_CRT + 8'd26: row = seal(PC_CRT + 8'd26, cmd(LANE1, LANE_MODSUB, LEN_M, at(U1), at(V1), at(N), at(CP2), SEL_NONE, YONE_NONE, WAIT_ALL, CTL_NONE));
      PC_CRT + 8'd27: row = seal(PC_CRT + 8'd27, cmd(LANE1, LANE_CMP, LEN_M, at(CP), at(CP2), NOWHERE, NOWHERE, SEL_NONE, YONE_NONE, WAIT_ALL, CAP_TWICE));

      // p and q moduli
      PC_CRT + 8'd28: row = seal(PC_CRT + 8'd28, cmd(MM0, MM_LOAD, LEN_K, at(P), NOWHERE, NOWHERE, NOWHERE, SEL_N, YONE_NONE, WAIT_ALL, CTL_NONE));
      PC_CRT + 8'd29: row = seal(PC_CRT + 8'd29, cmd(MM0, MM_LOADW, LEN_K, at(WP), NOWHERE, NOWHERE, NOWHERE, SEL_NONE, YONE_NONE, WAIT_ALL, CTL_NONE));
      PC_CRT + 8'd30: row = seal(PC_CRT + 8'd30, cmd(MM1, MM_LOAD, LEN_K, at(Q), NOWHERE, NOWHERE, NOWHERE, SEL_N, YONE_NONE, WAIT_ALL, CTL_NONE));
      PC_CRT + 8'd31: row = seal(PC_CRT + 8'd31, cmd(MM1, MM_LOADW, LEN_K, at(WQ), NOWHERE, NOWHERE, NOWHERE, SEL_NONE, YONE_NONE, WAIT_ALL, CTL_NONE));

      // squaring seeds, q prepared while p squares
      PC_CRT + 8'd32: row = seal(PC_CRT + 8'd32, cmd(CONST, CONST_R2PREP, LEN_K, at(P), NOWHERE, NOWHERE, at(SQP), SEL_NONE, YONE_NONE, WAIT_ALL, CTL_NONE));
      PC_CRT + 8'd33: row = seal(PC_CRT + 8'd33, cmd(MM0, MM_LOAD, LEN_K, at(SQP), NOWHERE, NOWHERE, NOWHERE, SEL_XA | SEL_YA | SEL_XB | SEL_YB, YONE_NONE, WAIT_ALL, CTL_NONE));
      PC_CRT + 8'd34: row = seal(PC_CRT + 8'd34, cmd(CONST, CONST_R2PREP, LEN_K, at(Q), NOWHERE, NOWHERE, at(SQQ), SEL_NONE, YONE_NONE, WAIT_ALL, CTL_NONE));
      PC_CRT + 8'd35: row = seal(PC_CRT + 8'd35, cmd(MM0, MM_MUL, LEN_K, NOWHERE, NOWHERE, NOWHERE, NOWHERE, SEL_NONE, YONE_NONE, WAIT_MM0, CTL_NONE));
      PC_CRT + 8'd36: row = seal(PC_CRT + 8'd36, cmd(MM1, MM_LOAD, LEN_K, at(SQQ), NOWHERE, NOWHERE, NOWHERE, SEL_XA | SEL_YA | SEL_XB | SEL_YB, YONE_NONE, WAIT_EXCEPT_MM0, CTL_NONE));

      // squaring loop
      PC_CRT + 8'd37: row = seal(PC_CRT + 8'd37, cmd(MM1, MM_MUL, LEN_K, NOWHERE, NOWHERE, NOWHERE, NOWHERE, SEL_NONE, YONE_NONE, WAIT_MM1, ENTER_PLAIN | LOOP_SQR));
      PC_CRT + 8'd38: row = seal(PC_CRT + 8'd38, cmd(MM0, MM_MUL, LEN_K, NOWHERE, NOWHERE, NOWHERE, NOWHERE, SEL_NONE, YONE_NONE, WAIT_MM0, CTL_NONE));
      PC_CRT + 8'd39: row = seal(PC_CRT + 8'd39, cmd(MM1, MM_MUL, LEN_K, NOWHERE, NOWHERE, NOWHERE, NOWHERE, SEL_NONE, YONE_NONE, WAIT_MM1, loop_end(4'd1)));

      // reducing product with 2^(64(k-1))
      PC_CRT + 8'd40: row = seal(PC_CRT + 8'd40, cmd(MM0, MM_LOAD, LEN_K, at_k(SQP), NOWHERE, NOWHERE, NOWHERE, SEL_YA | SEL_YB, YONE_NONE, WAIT_EXCEPT_MM1, CTL_NONE));
      PC_CRT + 8'd41: row = seal(PC_CRT + 8'd41, cmd(MM0, MM_MUL, LEN_K, NOWHERE, NOWHERE, NOWHERE, NOWHERE, SEL_NONE, YONE_NONE, WAIT_MM0, CTL_NONE));
      PC_CRT + 8'd42: row = seal(PC_CRT + 8'd42, cmd(MM1, MM_LOAD, LEN_K, at_k(SQQ), NOWHERE, NOWHERE, NOWHERE, SEL_YA | SEL_YB, YONE_NONE, WAIT_EXCEPT_MM0, CTL_NONE));
      PC_CRT + 8'd43: row = seal(PC_CRT + 8'd43, cmd(MM1, MM_MUL, LEN_K, NOWHERE, NOWHERE, NOWHERE, NOWHERE, SEL_NONE, YONE_NONE, WAIT_MM1, CTL_NONE));

      // r, r^3 and r^2 out
      PC_CRT + 8'd44: row = seal(PC_CRT + 8'd44, cmd(MM0, MM_MUL_OUT, LEN_K, NOWHERE, at(R3P), NOWHERE, at(ONEP), SEL_NONE, YONE_A, WAIT_ALL, CTL_NONE));
      PC_CRT + 8'd45: row = seal(PC_CRT + 8'd45, cmd(TIMER, NOP, LEN_K, NOWHERE, NOWHERE, NOWHERE, NOWHERE, SEL_NONE, YONE_NONE, WAIT_TIMER, CTL_NONE));
      PC_CRT + 8'd46: row = seal(PC_CRT + 8'd46, cmd(MM1, MM_MUL_OUT, LEN_K, NOWHERE, at(R3Q), NOWHERE, at(ONEQ), SEL_NONE, YONE_A, WAIT_TIMER | WAIT_MM1, CTL_NONE));
      PC_CRT + 8'd47: row = seal(PC_CRT + 8'd47, cmd(MM0, MM_LOAD, LEN_K, at(ONEP), NOWHERE, NOWHERE, NOWHERE, SEL_YA, YONE_NONE, WAIT_ALL, CTL_NONE));
      PC_CRT + 8'd48: row = seal(PC_CRT + 8'd48, cmd(MM1, MM_LOAD, LEN_K, at(ONEQ), NOWHERE, NOWHERE, NOWHERE, SEL_YA, YONE_NONE, WAIT_ALL, CTL_NONE));
      PC_CRT + 8'd49: row = seal(PC_CRT + 8'd49, cmd(MM0, MM_MUL_OUT, LEN_K, NOWHERE, at(TRH), NOWHERE, at(R2P), SEL_NONE, YONE_NONE, WAIT_ALL, CTL_NONE));
      PC_CRT + 8'd50: row = seal(PC_CRT + 8'd50, cmd(TIMER, NOP, LEN_K, NOWHERE, NOWHERE, NOWHERE, NOWHERE, SEL_NONE, YONE_NONE, WAIT_TIMER, CTL_NONE));
      PC_CRT + 8'd51: row = seal(PC_CRT + 8'd51, cmd(MM1, MM_MUL_OUT, LEN_K, NOWHERE, at(TRH), NOWHERE, at(R2Q), SEL_NONE, YONE_NONE, WAIT_TIMER | WAIT_MM1, CTL_NONE));

      // blind exponents
      PC_CRT + 8'd52: row = seal(PC_CRT + 8'd52, cmd(LANE0, LANE_ENT, LEN_TWO, NOWHERE, NOWHERE, NOWHERE, at(ENT), SEL_NONE, YONE_NONE, WAIT_ALL, CTL_NONE));
      PC_CRT + 8'd53: row = seal(PC_CRT + 8'd53, cmd(LANE0, LANE_CONST, LEN_K, NOWHERE, NOWHERE, NOWHERE, at(ONEV), SEL_NONE, YONE_NONE, WAIT_ALL, CTL_IMM));
      PC_CRT + 8'd54: row = seal(PC_CRT + 8'd54, cmd(LANE0, LANE_SUB, LEN_K, at(P), at(ONEV), NOWHERE, at(PM1), SEL_NONE, YONE_NONE, WAIT_ALL, CTL_NONE));
      PC_CRT + 8'd55: row = seal(PC_CRT + 8'd55, cmd(LANE0, LANE_SUB, LEN_K, at(Q), at(ONEV), NOWHERE, at(QM1), SEL_NONE, YONE_NONE, WAIT_ALL, CTL_NONE));
      PC_CRT + 8'd56: row = seal(PC_CRT + 8'd56, cmd(CONST, CONST_WMAC, LEN_K, at(PM1), at(DP), at(ENT), at(DPB), SEL_NONE, YONE_NONE, WAIT_ALL, CTL_NONE));
      PC_CRT + 8'd57: row = seal(PC_CRT + 8'd57, cmd(CONST, CONST_WMAC, LEN_K, at(QM1), at(DQ), at(ENT + 1), at_k(DPB + 1), SEL_NONE, YONE_NONE, WAIT_ALL, CTL_NONE));

      // blind exponents again and compare
      PC_CRT + 8'd58: row = seal(PC_CRT + 8'd58, cmd(CONST, CONST_WMAC, LEN_K, at(PM1), at(DP), at(ENT), at(DPB2), SEL_NONE, YONE_NONE, WAIT_ALL, CTL_NONE));
      PC_CRT + 8'd59: row = seal(PC_CRT + 8'd59, cmd(CONST, CONST_WMAC, LEN_K, at(QM1), at(DQ), at(ENT + 1), at_k(DPB2 + 1), SEL_NONE, YONE_NONE, WAIT_ALL, CTL_NONE));
      PC_CRT + 8'd60: row = seal(PC_CRT + 8'd60, cmd(LANE0, LANE_CMP, LEN_K1, at(DPB), at(DPB2), NOWHERE, NOWHERE, SEL_NONE, YONE_NONE, WAIT_ALL, CAP_TWICE));
      PC_CRT + 8'd61: row = seal(PC_CRT + 8'd61, cmd(LANE0, LANE_CMP, LEN_K1, at_k(DPB + 1), at_k(DPB2 + 1), NOWHERE, NOWHERE, SEL_NONE, YONE_NONE, WAIT_ALL, CAP_TWICE));

      // reduce message per half
      PC_CRT + 8'd62: row = seal(PC_CRT + 8'd62, cmd(MM0, MM_LOAD, LEN_K, at_k(CP), NOWHERE, NOWHERE, NOWHERE, SEL_XA, YONE_NONE, WAIT_ALL, CTL_NONE));
      PC_CRT + 8'd63: row = seal(PC_CRT + 8'd63, cmd(MM0, MM_LOAD, LEN_K, at(R3P), NOWHERE, NOWHERE, NOWHERE, SEL_YA, YONE_NONE, WAIT_ALL, CTL_NONE));
      PC_CRT + 8'd64: row = seal(PC_CRT + 8'd64, cmd(MM0, MM_LOAD, LEN_K, at(CP), NOWHERE, NOWHERE, NOWHERE, SEL_XB, YONE_NONE, WAIT_ALL, CTL_NONE));
      PC_CRT + 8'd65: row = seal(PC_CRT + 8'd65, cmd(MM0, MM_LOAD, LEN_K, at(R2P), NOWHERE, NOWHERE, NOWHERE, SEL_YB, YONE_NONE, WAIT_ALL, CTL_NONE));
      PC_CRT + 8'd66: row = seal(PC_CRT + 8'd66, cmd(MM1, MM_LOAD, LEN_K, at_k(CP), NOWHERE, NOWHERE, NOWHERE, SEL_XA, YONE_NONE, WAIT_ALL, CTL_NONE));
      PC_CRT + 8'd67: row = seal(PC_CRT + 8'd67, cmd(MM1, MM_LOAD, LEN_K, at(R3Q), NOWHERE, NOWHERE, NOWHERE, SEL_YA, YONE_NONE, WAIT_ALL, CTL_NONE));
      PC_CRT + 8'd68: row = seal(PC_CRT + 8'd68, cmd(MM1, MM_LOAD, LEN_K, at(CP), NOWHERE, NOWHERE, NOWHERE, SEL_XB, YONE_NONE, WAIT_ALL, CTL_NONE));
      PC_CRT + 8'd69: row = seal(PC_CRT + 8'd69, cmd(MM1, MM_LOAD, LEN_K, at(R2Q), NOWHERE, NOWHERE, NOWHERE, SEL_YB, YONE_NONE, WAIT_ALL, CTL_NONE));
      PC_CRT + 8'd70: row = seal(PC_CRT + 8'd70, cmd(MM0, MM_MUL_OUT, LEN_K, NOWHERE, at(T2P), NOWHERE, at(T1P), SEL_NONE, YONE_NONE, WAIT_ALL, CTL_NONE));
      PC_CRT + 8'd71: row = seal(PC_CRT + 8'd71, cmd(TIMER, NOP, LEN_K, NOWHERE, NOWHERE, NOWHERE, NOWHERE, SEL_NONE, YONE_NONE, WAIT_TIMER, CTL_NONE));
      PC_CRT + 8'd72: row = seal(PC_CRT + 8'd72, cmd(MM1, MM_MUL_OUT, LEN_K, NOWHERE, at(T2Q), NOWHERE, at(T1Q), SEL_NONE, YONE_NONE, WAIT_TIMER | WAIT_MM1, CTL_NONE));
      PC_CRT + 8'd73: row = seal(PC_CRT + 8'd73, cmd(LANE0, LANE_MODADD, LEN_K, at(T1P), at(T2P), at(P), at(T1P), SEL_NONE, YONE_NONE, WAIT_ALL, CTL_NONE));
      PC_CRT + 8'd74: row = seal(PC_CRT + 8'd74, cmd(LANE0, LANE_MODADD, LEN_K, at(T1Q), at(T2Q), at(Q), at(T1Q), SEL_NONE, YONE_NONE, WAIT_ALL, CTL_NONE));

      // ladder setup
      PC_CRT + 8'd75: row = seal(PC_CRT + 8'd75, cmd(MM0, MM_LOAD, LEN_K, at(T1P), NOWHERE, NOWHERE, NOWHERE, SEL_XA, YONE_NONE, WAIT_ALL, CTL_NONE));
      PC_CRT + 8'd76: row = seal(PC_CRT + 8'd76, cmd(MM0, MM_LOAD, LEN_K, at(ONEP), NOWHERE, NOWHERE, NOWHERE, SEL_YA | SEL_XB | SEL_YB, YONE_NONE, WAIT_ALL, CTL_NONE));
      PC_CRT + 8'd77: row = seal(PC_CRT + 8'd77, cmd(MM1, MM_LOAD, LEN_K, at(T1Q), NOWHERE, NOWHERE, NOWHERE, SEL_XA, YONE_NONE, WAIT_ALL, CTL_NONE));
      PC_CRT + 8'd78: row = seal(PC_CRT + 8'd78, cmd(MM1, MM_LOAD, LEN_K, at(ONEQ), NOWHERE, NOWHERE, NOWHERE, SEL_YA | SEL_XB | SEL_YB, YONE_NONE, WAIT_ALL, CTL_NONE));
      PC_CRT + 8'd79: row = seal(PC_CRT + 8'd79, cmd(LANE0, LANE_PROBE, LEN_K2, at_k(DPB), NOWHERE, NOWHERE, NOWHERE, SEL_NONE, YONE_NONE, WAIT_ALL, CAP_NEXT));
      PC_CRT + 8'd80: row = seal(PC_CRT + 8'd80, cmd(NO_UNIT, NOP, LEN_K, NOWHERE, NOWHERE, NOWHERE, NOWHERE, SEL_NONE, YONE_NONE, WAIT_ALL, ENTER_NEXT | LOOP_MAIN));

      // ladder loop, with r mod n formed on the constant unit in the second step
      PC_CRT + 8'd81: row = seal(PC_CRT + 8'd81, cmd(MM0, MM_LADDER, LEN_K, NOWHERE, NOWHERE, NOWHERE, NOWHERE, SEL_NONE, YONE_NONE, WAIT_MM0, CTL_SHIFT | SWAP_P));
      PC_CRT + 8'd82: row = seal(PC_CRT + 8'd82, cmd(MM1, MM_LADDER, LEN_K, NOWHERE, NOWHERE, NOWHERE, NOWHERE, SEL_NONE, YONE_NONE, WAIT_MM1, CTL_SHIFT | SWAP_Q));
      PC_CRT + 8'd83: row = seal(PC_CRT + 8'd83, cmd(LANE0, LANE_PROBE, LEN_K2, at_word(DPB - 1), NOWHERE, NOWHERE, NOWHERE, SEL_NONE, YONE_NONE, WAIT_LANE0 | WAIT_CONST, CAP_NEXT | COND_PREF));
      PC_CRT + 8'd84: row = seal(PC_CRT + 8'd84, cmd(LANE0, LANE_PROBE, LEN_K2, at_word(DPB + 1), NOWHERE, NOWHERE, NOWHERE, SEL_NONE, YONE_NONE, WAIT_LANE0 | WAIT_CONST, CAP_CMP | COND_CMP));
      PC_CRT + 8'd85: row = seal(PC_CRT + 8'd85, cmd(CONST, CONST_RMODN, LEN_M, at(N), NOWHERE, NOWHERE, at(ONEN), SEL_NONE, YONE_NONE, WAIT_LANE0, COND_ONCE | loop_end(4'd4)));

      // last word recheck
      PC_CRT + 8'd86: row = seal(PC_CRT + 8'd86, cmd(LANE0, LANE_PROBE, LEN_K2, at(DPB), NOWHERE, NOWHERE, NOWHERE, SEL_NONE, YONE_NONE, WAIT_ALL, CAP_CMP));

      // garner recombination
      PC_CRT + 8'd87: row = seal(PC_CRT + 8'd87, cmd(MM1, MM_LOAD, LEN_K, at(R2Q), NOWHERE, NOWHERE, NOWHERE, SEL_YA, YONE_NONE, WAIT_ALL, CTL_NONE));
      PC_CRT + 8'd88: row = seal(PC_CRT + 8'd88, cmd(MM1, MM_MUL_OUT, LEN_K, NOWHERE, at(TRH), NOWHERE, at(X), SEL_NONE, YONE_NONE, WAIT_ALL, CTL_NONE));
      PC_CRT + 8'd89: row = seal(PC_CRT + 8'd89, cmd(LANE0, LANE_CONST, LEN_K, NOWHERE, NOWHERE, NOWHERE, at_k(X), SEL_NONE, YONE_NONE, WAIT_EXCEPT_MM1, CTL_NONE));
      PC_CRT + 8'd90: row = seal(PC_CRT + 8'd90, cmd(MM0, MM_LOAD, LEN_K, at(R3P), NOWHERE, NOWHERE, NOWHERE, SEL_YA, YONE_NONE, WAIT_EXCEPT_MM1, CTL_NONE));
      PC_CRT + 8'd91: row = seal(PC_CRT + 8'd91, cmd(MM0, MM_LOAD, LEN_K, at(X), NOWHERE, NOWHERE, NOWHERE, SEL_XB, YONE_NONE, WAIT_ALL, CTL_NONE));
      PC_CRT + 8'd92: row = seal(PC_CRT + 8'd92, cmd(MM0, MM_LOAD, LEN_K, at(R2P), NOWHERE, NOWHERE, NOWHERE, SEL_YB, YONE_NONE, WAIT_ALL, CTL_NONE));
      PC_CRT + 8'd93: row = seal(PC_CRT + 8'd93, cmd(MM0, MM_MUL_OUT, LEN_K, NOWHERE, at(G2), NOWHERE, at(G1), SEL_NONE, YONE_NONE, WAIT_ALL, CTL_NONE));
      PC_CRT + 8'd94: row = seal(PC_CRT + 8'd94, cmd(LANE0, LANE_MODSUB, LEN_K, at(G1), at(G2), at(P), at(G1), SEL_NONE, YONE_NONE, WAIT_ALL, CTL_NONE));
      PC_CRT + 8'd95: row = seal(PC_CRT + 8'd95, cmd(MM0, MM_LOAD, LEN_K, at(G1), NOWHERE, NOWHERE, NOWHERE, SEL_XA, YONE_NONE, WAIT_ALL, CTL_NONE));
      PC_CRT + 8'd96: row = seal(PC_CRT + 8'd96, cmd(MM0, MM_LOAD, LEN_K, at(QINV), NOWHERE, NOWHERE, NOWHERE, SEL_YA, YONE_NONE, WAIT_ALL, CTL_NONE));
      PC_CRT + 8'd97: row = seal(PC_CRT + 8'd97, cmd(MM0, MM_MUL_OUT, LEN_K, NOWHERE, at(TRH), NOWHERE, at(H), SEL_NONE, YONE_NONE, WAIT_ALL, ENTER_PLAIN | LOOP_WORDS));
      PC_CRT + 8'd98: row = seal(PC_CRT + 8'd98, cmd(CONST, CONST_WMAC, LEN_K, at(Q), at_i(X), at_i(H), at_i(X), SEL_NONE, YONE_NONE, WAIT_ALL, loop_end(4'd0)));

      // n back on both multipliers
      PC_CRT + 8'd99: row = seal(PC_CRT + 8'd99, cmd(MM0, MM_LOAD, LEN_M, at(N), NOWHERE, NOWHERE, NOWHERE, SEL_N, YONE_NONE, WAIT_ALL, CTL_NONE));
      PC_CRT + 8'd100: row = seal(PC_CRT + 8'd100, cmd(MM0, MM_LOADW, LEN_M, at(WN), NOWHERE, NOWHERE, NOWHERE, SEL_NONE, YONE_NONE, WAIT_ALL, CTL_NONE));
      PC_CRT + 8'd101: row = seal(PC_CRT + 8'd101, cmd(MM1, MM_LOAD, LEN_M, at(N), NOWHERE, NOWHERE, NOWHERE, SEL_N, YONE_NONE, WAIT_ALL, CTL_NONE));
      PC_CRT + 8'd102: row = seal(PC_CRT + 8'd102, cmd(MM1, MM_LOADW, LEN_M, at(WN), NOWHERE, NOWHERE, NOWHERE, SEL_NONE, YONE_NONE, WAIT_ALL, CTL_NONE));

      // public exponent checks
      // the pair check reads the input pair, because an error f with f^2 = 1 cancels in the squares
      PC_CRT + 8'd103: row = seal(PC_CRT + 8'd103, cmd(MM0, MM_LOAD, LEN_M, at(X), NOWHERE, NOWHERE, NOWHERE, SEL_XA, YONE_NONE, WAIT_ALL, CTL_NONE));
      PC_CRT + 8'd104: row = seal(PC_CRT + 8'd104, cmd(MM0, MM_LOAD, LEN_M, at(ONEN), NOWHERE, NOWHERE, NOWHERE, SEL_YA | SEL_XB | SEL_YB, YONE_NONE, WAIT_ALL, CTL_NONE));
      PC_CRT + 8'd105: row = seal(PC_CRT + 8'd105, cmd(MM1, MM_LOAD, LEN_M, at(BM), NOWHERE, NOWHERE, NOWHERE, SEL_XA, YONE_NONE, WAIT_ALL, CTL_NONE));
      PC_CRT + 8'd106: row = seal(PC_CRT + 8'd106, cmd(MM1, MM_LOAD, LEN_M, at(ONEN), NOWHERE, NOWHERE, NOWHERE, SEL_YA | SEL_XB | SEL_YB, YONE_NONE, WAIT_ALL, CTL_NONE));
      PC_CRT + 8'd107: row = seal(PC_CRT + 8'd107, cmd(KEY, KEY_PAIR, LEN_M, at(AM_NEW), at(BM_NEW), NOWHERE, NOWHERE, SEL_NONE, YONE_NONE, WAIT_ALL, ENTER_EXP | LOOP_CHECK));
      PC_CRT + 8'd108: row = seal(PC_CRT + 8'd108, cmd(MM0, MM_LADDER, LEN_M, NOWHERE, NOWHERE, NOWHERE, NOWHERE, SEL_NONE, YONE_NONE, WAIT_MM0, CTL_SHIFT | SWAP_P));
      PC_CRT + 8'd109: row = seal(PC_CRT + 8'd109, cmd(MM1, MM_LADDER, LEN_M, NOWHERE, NOWHERE, NOWHERE, NOWHERE, SEL_NONE, YONE_NONE, WAIT_MM1, CTL_SHIFT | SWAP_Q | loop_end(4'd1)));
      PC_CRT + 8'd110: row = seal(PC_CRT + 8'd110, cmd(MM0, MM_MUL_OUT, LEN_M, NOWHERE, at(TRF), NOWHERE, at(SE), SEL_NONE, YONE_A, WAIT_ALL, CTL_NONE));
      PC_CRT + 8'd111: row = seal(PC_CRT + 8'd111, cmd(MM1, MM_LOAD, LEN_M, at(AM), NOWHERE, NOWHERE, NOWHERE, SEL_YA, YONE_NONE, WAIT_EXCEPT_MM0, CTL_NONE));
      PC_CRT + 8'd112: row = seal(PC_CRT + 8'd112, cmd(TIMER, NOP, LEN_M, NOWHERE, NOWHERE, NOWHERE, NOWHERE, SEL_NONE, YONE_NONE, WAIT_TIMER, CTL_NONE));
      PC_CRT + 8'd113: row = seal(PC_CRT + 8'd113, cmd(MM1, MM_MUL_OUT, LEN_M, NOWHERE, at(TRF), NOWHERE, at(CK), SEL_NONE, YONE_NONE, WAIT_TIMER | WAIT_MM1, CTL_NONE));
      PC_CRT + 8'd114: row = seal(PC_CRT + 8'd114, cmd(LANE0, LANE_CMP, LEN_M, at(SE), at(CP), NOWHERE, NOWHERE, SEL_NONE, YONE_NONE, WAIT_ALL, check_slot(3'd4)));
      PC_CRT + 8'd115: row = seal(PC_CRT + 8'd115, cmd(LANE0, LANE_CMP, LEN_M, at(CK), at(ONEN), NOWHERE, NOWHERE, SEL_NONE, YONE_NONE, WAIT_ALL, check_slot(3'd5)));

      // unblind and compare
      PC_CRT + 8'd116: row = seal(PC_CRT + 8'd116, cmd(MM0, MM_LOAD, LEN_M, at(X), NOWHERE, NOWHERE, NOWHERE, SEL_XA, YONE_NONE, WAIT_ALL, CTL_NONE));
      PC_CRT + 8'd117: row = seal(PC_CRT + 8'd117, cmd(MM0, MM_LOAD, LEN_M, at(BM_NEW), NOWHERE, NOWHERE, NOWHERE, SEL_YA, YONE_NONE, WAIT_ALL, CTL_NONE));
      PC_CRT + 8'd118: row = seal(PC_CRT + 8'd118, cmd(MM0, MM_MUL, LEN_M, NOWHERE, NOWHERE, NOWHERE, NOWHERE, SEL_NONE, YONE_NONE, WAIT_MM0, CTL_NONE));
      PC_CRT + 8'd119: row = seal(PC_CRT + 8'd119, cmd(MM1, MM_LOAD, LEN_M, at(X), NOWHERE, NOWHERE, NOWHERE, SEL_XA, YONE_NONE, WAIT_EXCEPT_MM0, CTL_NONE));
      PC_CRT + 8'd120: row = seal(PC_CRT + 8'd120, cmd(MM1, MM_LOAD, LEN_M, at(BM_NEW), NOWHERE, NOWHERE, NOWHERE, SEL_YA, YONE_NONE, WAIT_EXCEPT_MM0, CTL_NONE));
      PC_CRT + 8'd121: row = seal(PC_CRT + 8'd121, cmd(MM1, MM_MUL, LEN_M, NOWHERE, NOWHERE, NOWHERE, NOWHERE, SEL_NONE, YONE_NONE, WAIT_MM1, CTL_NONE));
      PC_CRT + 8'd122: row = seal(PC_CRT + 8'd122, cmd(MM0, MM_MUL_OUT, LEN_M, NOWHERE, at(TRF), NOWHERE, at(RES), SEL_NONE, YONE_A, WAIT_EXCEPT_MM1, CTL_NONE));
      PC_CRT + 8'd123: row = seal(PC_CRT + 8'd123, cmd(TIMER, NOP, LEN_M, NOWHERE, NOWHERE, NOWHERE, NOWHERE, SEL_NONE, YONE_NONE, WAIT_TIMER, CTL_NONE));
      PC_CRT + 8'd124: row = seal(PC_CRT + 8'd124, cmd(MM1, MM_MUL_OUT, LEN_M, NOWHERE, at(TRF), NOWHERE, at(RES2), SEL_NONE, YONE_A, WAIT_TIMER | WAIT_MM1, CTL_NONE));
      PC_CRT + 8'd125: row = seal(PC_CRT + 8'd125, cmd(LANE0, LANE_CMP, LEN_M, at(RES), at(RES2), NOWHERE, NOWHERE, SEL_NONE, YONE_NONE, WAIT_ALL, check_slot(3'd6)));
      PC_CRT + 8'd126: row = seal(PC_CRT + 8'd126, cmd(NO_UNIT, NOP, LEN_M, NOWHERE, NOWHERE, NOWHERE, NOWHERE, SEL_NONE, YONE_NONE, WAIT_ALL, CTL_FIN));

      // dh w value and modulus
      PC_DH + 8'd0: row = seal(PC_DH + 8'd0, cmd(CONST, CONST_W, LEN_M, at(N), NOWHERE, NOWHERE, at(WN), SEL_NONE, YONE_NONE, WAIT_ALL, CTL_NONE));
      PC_DH + 8'd1: row = seal(PC_DH + 8'd1, cmd(MM0, MM_LOAD, LEN_M, at(N), NOWHERE, NOWHERE, NOWHERE, SEL_N, YONE_NONE, WAIT_ALL, CTL_NONE));
      PC_DH + 8'd2: row = seal(PC_DH + 8'd2, cmd(MM0, MM_LOADW, LEN_M, at(WN), NOWHERE, NOWHERE, NOWHERE, SEL_NONE, YONE_NONE, WAIT_ALL, CTL_NONE));
      PC_DH + 8'd3: row = seal(PC_DH + 8'd3, cmd(MM1, MM_LOAD, LEN_M, at(N), NOWHERE, NOWHERE, NOWHERE, SEL_N, YONE_NONE, WAIT_ALL, CTL_NONE));
      PC_DH + 8'd4: row = seal(PC_DH + 8'd4, cmd(MM1, MM_LOADW, LEN_M, at(WN), NOWHERE, NOWHERE, NOWHERE, SEL_NONE, YONE_NONE, WAIT_ALL, CTL_NONE));

      // dh refresh blinding pair
      PC_DH + 8'd5: row = seal(PC_DH + 8'd5, cmd(MM0, MM_LOAD, LEN_M, at(AM), NOWHERE, NOWHERE, NOWHERE, SEL_XA | SEL_YA, YONE_NONE, WAIT_ALL, CTL_NONE));
      PC_DH + 8'd6: row = seal(PC_DH + 8'd6, cmd(MM0, MM_LOAD, LEN_M, at(BM), NOWHERE, NOWHERE, NOWHERE, SEL_XB | SEL_YB, YONE_NONE, WAIT_ALL, CTL_NONE));
      PC_DH + 8'd7: row = seal(PC_DH + 8'd7, cmd(MM0, MM_MUL_OUT, LEN_M, NOWHERE, at(BM_NEW), NOWHERE, at(AM_NEW), SEL_NONE, YONE_NONE, WAIT_ALL, CTL_NONE));
      PC_DH + 8'd8: row = seal(PC_DH + 8'd8, cmd(MM1, MM_LOAD, LEN_M, at(AM), NOWHERE, NOWHERE, NOWHERE, SEL_XA | SEL_YA, YONE_NONE, WAIT_EXCEPT_MM0, CTL_NONE));
      PC_DH + 8'd9: row = seal(PC_DH + 8'd9, cmd(MM1, MM_LOAD, LEN_M, at(BM), NOWHERE, NOWHERE, NOWHERE, SEL_XB | SEL_YB, YONE_NONE, WAIT_EXCEPT_MM0, CTL_NONE));
      PC_DH + 8'd10: row = seal(PC_DH + 8'd10, cmd(MM1, MM_MUL_OUT, LEN_M, NOWHERE, at(TB1), NOWHERE, at(TA1), SEL_NONE, YONE_NONE, WAIT_EXCEPT_MM0, CTL_NONE));
      PC_DH + 8'd11: row = seal(PC_DH + 8'd11, cmd(LANE0, LANE_CMP, LEN_M, at(AM_NEW), at(TA1), NOWHERE, NOWHERE, SEL_NONE, YONE_NONE, WAIT_ALL, check_slot(3'd0)));
      PC_DH + 8'd12: row = seal(PC_DH + 8'd12, cmd(LANE0, LANE_CMP, LEN_M, at(BM_NEW), at(TB1), NOWHERE, NOWHERE, SEL_NONE, YONE_NONE, WAIT_ALL, check_slot(3'd1)));

      // dh blind base
      PC_DH + 8'd13: row = seal(PC_DH + 8'd13, cmd(LANE0, LANE_MODADD, LEN_M, at(MSG), at(AM_NEW), at(N), at(TC), SEL_NONE, YONE_NONE, WAIT_ALL, CTL_NONE));
      PC_DH + 8'd14: row = seal(PC_DH + 8'd14, cmd(MM0, MM_LOAD, LEN_M, at(TC), NOWHERE, NOWHERE, NOWHERE, SEL_XA, YONE_NONE, WAIT_ALL, CTL_NONE));
      PC_DH + 8'd15: row = seal(PC_DH + 8'd15, cmd(MM0, MM_LOAD, LEN_M, at(AM_NEW), NOWHERE, NOWHERE, NOWHERE, SEL_YA | SEL_XB | SEL_YB, YONE_NONE, WAIT_ALL, CTL_NONE));
      PC_DH + 8'd16: row = seal(PC_DH + 8'd16, cmd(MM0, MM_MUL_OUT, LEN_M, NOWHERE, at(V0), NOWHERE, at(U0), SEL_NONE, YONE_NONE, WAIT_ALL, CTL_NONE));
      PC_DH + 8'd17: row = seal(PC_DH + 8'd17, cmd(MM1, MM_LOAD, LEN_M, at(TC), NOWHERE, NOWHERE, NOWHERE, SEL_XA, YONE_NONE, WAIT_EXCEPT_MM0, CTL_NONE));
      PC_DH + 8'd18: row = seal(PC_DH + 8'd18, cmd(MM1, MM_LOAD, LEN_M, at(AM_NEW), NOWHERE, NOWHERE, NOWHERE, SEL_YA | SEL_XB | SEL_YB, YONE_NONE, WAIT_EXCEPT_MM0, CTL_NONE));
      PC_DH + 8'd19: row = seal(PC_DH + 8'd19, cmd(MM1, MM_MUL_OUT, LEN_M, NOWHERE, at(V1), NOWHERE, at(U1), SEL_NONE, YONE_NONE, WAIT_EXCEPT_MM0, CTL_NONE));
      PC_DH + 8'd20: row = seal(PC_DH + 8'd20, cmd(LANE0, LANE_CMP, LEN_M, at(U0), at(U1), NOWHERE, NOWHERE, SEL_NONE, YONE_NONE, WAIT_ALL, check_slot(3'd2)));
      PC_DH + 8'd21: row = seal(PC_DH + 8'd21, cmd(LANE0, LANE_CMP, LEN_M, at(V0), at(V1), NOWHERE, NOWHERE, SEL_NONE, YONE_NONE, WAIT_ALL, check_slot(3'd3)));
      PC_DH + 8'd22: row = seal(PC_DH + 8'd22, cmd(LANE0, LANE_MODSUB, LEN_M, at(U0), at(V0), at(N), at(CP), SEL_NONE, YONE_NONE, WAIT_ALL, CTL_NONE));

      // dh c' again from multiplier 1 and compare, both on lane 1
      PC_DH + 8'd23: row = seal(PC_DH + 8'd23, cmd(LANE1, LANE_MODSUB, LEN_M, at(U1), at(V1), at(N), at(CP2), SEL_NONE, YONE_NONE, WAIT_ALL, CTL_NONE));
      PC_DH + 8'd24: row = seal(PC_DH + 8'd24, cmd(LANE1, LANE_CMP, LEN_M, at(CP), at(CP2), NOWHERE, NOWHERE, SEL_NONE, YONE_NONE, WAIT_ALL, CAP_TWICE));

      // dh r^2 on multiplier 0
      PC_DH + 8'd25: row = seal(PC_DH + 8'd25, cmd(CONST, CONST_R2, LEN_M, at(N), NOWHERE, NOWHERE, at(SQN), SEL_NONE, YONE_NONE, WAIT_ALL, CTL_NONE));

      // dh r and r^2 out
      PC_DH + 8'd26: row = seal(PC_DH + 8'd26, cmd(MM0, MM_MUL_OUT, LEN_M, NOWHERE, at(TRF), NOWHERE, at(ONEN), SEL_NONE, YONE_A, WAIT_ALL, CTL_NONE));
      PC_DH + 8'd27: row = seal(PC_DH + 8'd27, cmd(MM0, MM_LOAD, LEN_M, at(ONEN), NOWHERE, NOWHERE, NOWHERE, SEL_YA, YONE_NONE, WAIT_ALL, CTL_NONE));
      PC_DH + 8'd28: row = seal(PC_DH + 8'd28, cmd(MM0, MM_MUL_OUT, LEN_M, NOWHERE, at(TRF), NOWHERE, at(R2N), SEL_NONE, YONE_NONE, WAIT_ALL, CTL_NONE));

      // dh blind exponent
      PC_DH + 8'd29: row = seal(PC_DH + 8'd29, cmd(LANE0, LANE_ENT, LEN_ONE, NOWHERE, NOWHERE, NOWHERE, at(ENT), SEL_NONE, YONE_NONE, WAIT_ALL, CTL_NONE));
      PC_DH + 8'd30: row = seal(PC_DH + 8'd30, cmd(LANE0, LANE_CONST, LEN_M, NOWHERE, NOWHERE, NOWHERE, at(ONEV), SEL_NONE, YONE_NONE, WAIT_ALL, CTL_IMM));
      PC_DH + 8'd31: row = seal(PC_DH + 8'd31, cmd(LANE0, LANE_SUB, LEN_M, at(N), at(ONEV), NOWHERE, at(PM1), SEL_NONE, YONE_NONE, WAIT_ALL, CTL_NONE));
      PC_DH + 8'd32: row = seal(PC_DH + 8'd32, cmd(CONST, CONST_WMAC, LEN_M, at(PM1), at(E), at(ENT), at(DPB), SEL_NONE, YONE_NONE, WAIT_ALL, CTL_NONE));

      // dh blind exponent again and compare, split where k + 1 words exceed a lane command
      PC_DH + 8'd33: row = seal(PC_DH + 8'd33, cmd(CONST, CONST_WMAC, LEN_M, at(PM1), at(E), at(ENT), at(DPB2), SEL_NONE, YONE_NONE, WAIT_ALL, CTL_NONE));
      PC_DH + 8'd34: row = seal(PC_DH + 8'd34, cmd(LANE0, LANE_CMP, LEN_K1_LOW, at(DPB), at(DPB2), NOWHERE, NOWHERE, SEL_NONE, YONE_NONE, WAIT_ALL, CAP_TWICE));
      PC_DH + 8'd35: row = seal(PC_DH + 8'd35, cmd(LANE0, LANE_CMP, LEN_K1_HIGH, at(DPB + LANE_WORDS), at(DPB2 + LANE_WORDS), NOWHERE, NOWHERE, SEL_NONE, YONE_NONE, WAIT_ALL, CAP_TWICE));

      // dh blinded base for the ladder check, on multiplier 1
      PC_DH + 8'd36: row = seal(PC_DH + 8'd36, cmd(MM1, MM_LOAD, LEN_M, at(CP), NOWHERE, NOWHERE, NOWHERE, SEL_XA, YONE_NONE, WAIT_ALL, CTL_NONE));
      PC_DH + 8'd37: row = seal(PC_DH + 8'd37, cmd(MM1, MM_LOAD, LEN_M, at(R2N), NOWHERE, NOWHERE, NOWHERE, SEL_YA, YONE_NONE, WAIT_ALL, CTL_NONE));
      PC_DH + 8'd38: row = seal(PC_DH + 8'd38, cmd(MM1, MM_MUL_OUT, LEN_M, NOWHERE, at(TRF), NOWHERE, at(BASE), SEL_NONE, YONE_NONE, WAIT_ALL, CTL_NONE));

      // dh ladder setup
      PC_DH + 8'd39: row = seal(PC_DH + 8'd39, cmd(MM0, MM_LOAD, LEN_M, at(CP), NOWHERE, NOWHERE, NOWHERE, SEL_XA, YONE_NONE, WAIT_ALL, CTL_NONE));
      PC_DH + 8'd40: row = seal(PC_DH + 8'd40, cmd(MM0, MM_LOAD, LEN_M, at(R2N), NOWHERE, NOWHERE, NOWHERE, SEL_YA | SEL_XB, YONE_NONE, WAIT_ALL, CTL_NONE));
      PC_DH + 8'd41: row = seal(PC_DH + 8'd41, cmd(MM1, MM_LOAD, LEN_M, at(AM), NOWHERE, NOWHERE, NOWHERE, SEL_XA, YONE_NONE, WAIT_ALL, CTL_NONE));
      PC_DH + 8'd42: row = seal(PC_DH + 8'd42, cmd(MM1, MM_LOAD, LEN_M, at(ONEN), NOWHERE, NOWHERE, NOWHERE, SEL_YA | SEL_XB | SEL_YB, YONE_NONE, WAIT_ALL, CTL_NONE));
      PC_DH + 8'd43: row = seal(PC_DH + 8'd43, cmd(LANE0, LANE_PROBE, LEN_ONE, at_k(DPB), NOWHERE, NOWHERE, NOWHERE, SEL_NONE, YONE_NONE, WAIT_ALL, CAP_NEXT));
      PC_DH + 8'd44: row = seal(PC_DH + 8'd44, cmd(NO_UNIT, NOP, LEN_M, NOWHERE, NOWHERE, NOWHERE, NOWHERE, SEL_NONE, YONE_NONE, WAIT_ALL, ENTER_NEXT | LOOP_MAIN));

      // dh ladder loop
      PC_DH + 8'd45: row = seal(PC_DH + 8'd45, cmd(MM0, MM_LADDER, LEN_M, NOWHERE, NOWHERE, NOWHERE, NOWHERE, SEL_NONE, YONE_B, WAIT_MM0, CTL_YONE_FIRST | CTL_SHIFT | SWAP_P));
      PC_DH + 8'd46: row = seal(PC_DH + 8'd46, cmd(MM1, MM_LADDER, LEN_M, NOWHERE, NOWHERE, NOWHERE, NOWHERE, SEL_NONE, YONE_NONE, WAIT_MM1, CTL_SHIFT | SWAP_Q));
      PC_DH + 8'd47: row = seal(PC_DH + 8'd47, cmd(LANE0, LANE_PROBE, LEN_ONE, at_word(DPB - 1), NOWHERE, NOWHERE, NOWHERE, SEL_NONE, YONE_NONE, WAIT_LANE0, CAP_NEXT | COND_PREF));
      PC_DH + 8'd48: row = seal(PC_DH + 8'd48, cmd(LANE0, LANE_PROBE, LEN_ONE, at_word(DPB + 1), NOWHERE, NOWHERE, NOWHERE, SEL_NONE, YONE_NONE, WAIT_LANE0, CAP_CMP | COND_CMP | loop_end(4'd3)));

      // dh last word recheck
      PC_DH + 8'd49: row = seal(PC_DH + 8'd49, cmd(LANE0, LANE_PROBE, LEN_ONE, at(DPB), NOWHERE, NOWHERE, NOWHERE, SEL_NONE, YONE_NONE, WAIT_ALL, CAP_CMP));

      // dh ladder pair out of multiplier 0, r1 in context a and r0 in context b
      PC_DH + 8'd50: row = seal(PC_DH + 8'd50, cmd(MM0, MM_LOAD, LEN_M, at(ONEN), NOWHERE, NOWHERE, NOWHERE, SEL_XA | SEL_YB, YONE_NONE, WAIT_ALL, CTL_NONE));
      PC_DH + 8'd51: row = seal(PC_DH + 8'd51, cmd(MM0, MM_MUL_OUT, LEN_M, NOWHERE, at(R0_OUT), NOWHERE, at(R1_OUT), SEL_NONE, YONE_NONE, WAIT_ALL, CTL_NONE));

      // dh pair check and r0 b' on multiplier 1
      PC_DH + 8'd52: row = seal(PC_DH + 8'd52, cmd(MM1, MM_LOAD, LEN_M, at(BM), NOWHERE, NOWHERE, NOWHERE, SEL_YA, YONE_NONE, WAIT_ALL, CTL_NONE));
      PC_DH + 8'd53: row = seal(PC_DH + 8'd53, cmd(MM1, MM_LOAD, LEN_M, at(R0_OUT), NOWHERE, NOWHERE, NOWHERE, SEL_XB, YONE_NONE, WAIT_ALL, CTL_NONE));
      PC_DH + 8'd54: row = seal(PC_DH + 8'd54, cmd(MM1, MM_LOAD, LEN_M, at(BASE), NOWHERE, NOWHERE, NOWHERE, SEL_YB, YONE_NONE, WAIT_ALL, CTL_NONE));
      PC_DH + 8'd55: row = seal(PC_DH + 8'd55, cmd(MM1, MM_MUL_OUT, LEN_M, NOWHERE, at(R0_BASE), NOWHERE, at(CK), SEL_NONE, YONE_NONE, WAIT_ALL, CTL_NONE));
      PC_DH + 8'd56: row = seal(PC_DH + 8'd56, cmd(LANE0, LANE_CMP, LEN_M, at(R0_BASE), at(R1_OUT), NOWHERE, NOWHERE, SEL_NONE, YONE_NONE, WAIT_ALL, check_slot(3'd6)));
      PC_DH + 8'd57: row = seal(PC_DH + 8'd57, cmd(LANE0, LANE_CMP, LEN_M, at(CK), at(ONEN), NOWHERE, NOWHERE, SEL_NONE, YONE_NONE, WAIT_ALL, check_slot(3'd5)));

      // dh unblind on both multipliers and compare, multiplier 0 from its own r0
      PC_DH + 8'd58: row = seal(PC_DH + 8'd58, cmd(MM0, MM_LOAD, LEN_M, at(BM_NEW), NOWHERE, NOWHERE, NOWHERE, SEL_YB, YONE_NONE, WAIT_ALL, CTL_NONE));
      PC_DH + 8'd59: row = seal(PC_DH + 8'd59, cmd(MM0, MM_MUL, LEN_M, NOWHERE, NOWHERE, NOWHERE, NOWHERE, SEL_NONE, YONE_NONE, WAIT_ALL, CTL_NONE));
      PC_DH + 8'd60: row = seal(PC_DH + 8'd60, cmd(MM0, MM_MUL_OUT, LEN_M, NOWHERE, at(RES), NOWHERE, at(TRF), SEL_NONE, YONE_B, WAIT_ALL, CTL_NONE));
      PC_DH + 8'd61: row = seal(PC_DH + 8'd61, cmd(MM1, MM_LOAD, LEN_M, at(R0_OUT), NOWHERE, NOWHERE, NOWHERE, SEL_XA, YONE_NONE, WAIT_ALL, CTL_NONE));
      PC_DH + 8'd62: row = seal(PC_DH + 8'd62, cmd(MM1, MM_LOAD, LEN_M, at(BM_NEW), NOWHERE, NOWHERE, NOWHERE, SEL_YA, YONE_NONE, WAIT_ALL, CTL_NONE));
      PC_DH + 8'd63: row = seal(PC_DH + 8'd63, cmd(MM1, MM_MUL, LEN_M, NOWHERE, NOWHERE, NOWHERE, NOWHERE, SEL_NONE, YONE_NONE, WAIT_ALL, CTL_NONE));
      PC_DH + 8'd64: row = seal(PC_DH + 8'd64, cmd(MM1, MM_MUL_OUT, LEN_M, NOWHERE, at(TRF), NOWHERE, at(RES2), SEL_NONE, YONE_A, WAIT_ALL, CTL_NONE));
      PC_DH + 8'd65: row = seal(PC_DH + 8'd65, cmd(LANE0, LANE_CMP, LEN_M, at(RES), at(RES2), NOWHERE, NOWHERE, SEL_NONE, YONE_NONE, WAIT_ALL, check_slot(3'd4)));
      PC_DH + 8'd66: row = seal(PC_DH + 8'd66, cmd(NO_UNIT, NOP, LEN_M, NOWHERE, NOWHERE, NOWHERE, NOWHERE, SEL_NONE, YONE_NONE, WAIT_ALL, CTL_FIN));

      default: row = seal(pc, cmd(NO_UNIT, NOP, LEN_M, NOWHERE, NOWHERE, NOWHERE, NOWHERE, SEL_NONE, YONE_NONE, WAIT_ALL, CTL_FIN));
    endcase
  end
  // verilog_format: on

  assign {parity, unit, op, mk, a_off, a_base, b_off, b_base, n_off, n_base, d_off, d_base, sel,
          yone, wait_mask, back, loop_kind, enter_kind, cond, chk, cap, swap, fin, last, shift, imm,
          yone_first} = row;

endmodule
