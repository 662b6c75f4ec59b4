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
    output wire [               3:0] back
);

  localparam AW = `RPK_OPM_AW;
  localparam AT_W = `RPK_XOFF_W + AW;
  localparam CTL_W = 24;
  localparam ROW_W = `RPK_UNIT_W + `RPK_CMDOP_W + `RPK_XMK_W + 4 * AT_W + `RPK_SEL_W + 2 +
                     `RPK_XU_MASK_W + CTL_W;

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

  // scratch, full-length vectors in 64-word slots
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
  // blinded exponents, d_q' right after d_p' so one probe reads both
  localparam [AW-1:0] DPB = TA1 + 11'd896;
  localparam [AW-1:0] WN = 11'd2040;
  localparam [AW-1:0] WP = 11'd2041;
  localparam [AW-1:0] WQ = 11'd2042;

  // half-length vectors reuse the slots of the refresh and the blinding
  localparam [AW-1:0] ONEP = TA1;
  localparam [AW-1:0] ONEQ = TA1 + 11'd32;
  localparam [AW-1:0] R2P = TB1;
  localparam [AW-1:0] R3P = TB1 + 11'd32;
  localparam [AW-1:0] R2Q = TC;
  localparam [AW-1:0] R3Q = TC + 11'd32;
  localparam [AW-1:0] DBLP = U0;
  localparam [AW-1:0] DBLQ = U0 + 11'd32;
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
  localparam [AW-1:0] DBLN = U0;

  localparam [`RPK_SEL_W-1:0] SEL_NONE = {`RPK_SEL_W{1'b0}};
  localparam [`RPK_SEL_W-1:0] SEL_N = 1 << `RPK_SEL_N;
  localparam [`RPK_SEL_W-1:0] SEL_XA = 1 << `RPK_SEL_XA;
  localparam [`RPK_SEL_W-1:0] SEL_YA = 1 << `RPK_SEL_YA;
  localparam [`RPK_SEL_W-1:0] SEL_XB = 1 << `RPK_SEL_XB;
  localparam [`RPK_SEL_W-1:0] SEL_YB = 1 << `RPK_SEL_YB;

  localparam [`RPK_XU_MASK_W-1:0] WAIT_M0 = 1 << `RPK_UNIT_MM0;
  localparam [`RPK_XU_MASK_W-1:0] WAIT_M1 = 1 << `RPK_UNIT_MM1;
  localparam [`RPK_XU_MASK_W-1:0] WAIT_L0 = 1 << `RPK_UNIT_LANE0;
  localparam [`RPK_XU_MASK_W-1:0] WAIT_T = 1 << `RPK_XU_TIMER;
  localparam [`RPK_XU_MASK_W-1:0] WAIT_ALL = {`RPK_XU_MASK_W{1'b1}};

  // control flags
  localparam [CTL_W-1:0] NO_CTL = {CTL_W{1'b0}};
  localparam [CTL_W-1:0] F_YFIRST = 24'h000001;
  localparam [CTL_W-1:0] F_IMM = 24'h000002;
  localparam [CTL_W-1:0] F_SHIFT = 24'h000004;
  localparam [CTL_W-1:0] F_LAST = 24'h000008;
  localparam [CTL_W-1:0] F_FIN = 24'h000010;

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

  function [CTL_W-1:0] swap_of;
    input [`RPK_XSW_W-1:0] value;
    swap_of = {{(CTL_W - 7) {1'b0}}, value, 5'd0};
  endfunction

  function [CTL_W-1:0] cap_of;
    input [`RPK_XCAP_W-1:0] value;
    cap_of = {{(CTL_W - 10) {1'b0}}, value, 7'd0};
  endfunction

  function [CTL_W-1:0] slot_of;
    input [2:0] value;
    slot_of = {{(CTL_W - 13) {1'b0}}, value, 10'd0};
  endfunction

  function [CTL_W-1:0] cond_of;
    input [`RPK_XCOND_W-1:0] value;
    cond_of = {{(CTL_W - 15) {1'b0}}, value, 13'd0};
  endfunction

  function [CTL_W-1:0] enter_of;
    input [`RPK_XENT_W-1:0] value;
    enter_of = {{(CTL_W - 17) {1'b0}}, value, 15'd0};
  endfunction

  function [CTL_W-1:0] loop_of;
    input [`RPK_XLK_W-1:0] value;
    loop_of = {{(CTL_W - 20) {1'b0}}, value, 17'd0};
  endfunction

  function [CTL_W-1:0] back_of;
    input [3:0] value;
    back_of = {value, 20'd0} | F_LAST;
  endfunction

  reg [ROW_W-1:0] row;

  // the schedule of RSA_PRIVATE_CRT from 0, of DH_MODEXP from 128
  // verilog_format: off
  always @(*) begin
    case (pc)
      // probe e
      8'd0: row = {`RPK_UNIT_LANE0, `RPK_LANE_PROBE, `RPK_XMK_ONE, at(E), NOWHERE, NOWHERE, NOWHERE, SEL_NONE, 2'd0, WAIT_ALL, cap_of(`RPK_XCAP_EXP)};
      // w n
      8'd1: row = {`RPK_UNIT_CONST, `RPK_CONST_W, `RPK_XMK_M, at(N), NOWHERE, NOWHERE, at(WN), SEL_NONE, 2'd0, WAIT_ALL, NO_CTL};
      // w p
      8'd2: row = {`RPK_UNIT_CONST, `RPK_CONST_W, `RPK_XMK_M, at(P), NOWHERE, NOWHERE, at(WP), SEL_NONE, 2'd0, WAIT_ALL, NO_CTL};
      // w q
      8'd3: row = {`RPK_UNIT_CONST, `RPK_CONST_W, `RPK_XMK_M, at(Q), NOWHERE, NOWHERE, at(WQ), SEL_NONE, 2'd0, WAIT_ALL, NO_CTL};
      // n0
      8'd4: row = {`RPK_UNIT_MM0, `RPK_MM_LOAD, `RPK_XMK_M, at(N), NOWHERE, NOWHERE, NOWHERE, SEL_N, 2'd0, WAIT_ALL, NO_CTL};
      // w0
      8'd5: row = {`RPK_UNIT_MM0, `RPK_MM_LOADW, `RPK_XMK_M, at(WN), NOWHERE, NOWHERE, NOWHERE, SEL_NONE, 2'd0, WAIT_ALL, NO_CTL};
      // n1
      8'd6: row = {`RPK_UNIT_MM1, `RPK_MM_LOAD, `RPK_XMK_M, at(N), NOWHERE, NOWHERE, NOWHERE, SEL_N, 2'd0, WAIT_ALL, NO_CTL};
      // w1
      8'd7: row = {`RPK_UNIT_MM1, `RPK_MM_LOADW, `RPK_XMK_M, at(WN), NOWHERE, NOWHERE, NOWHERE, SEL_NONE, 2'd0, WAIT_ALL, NO_CTL};
      // am0
      8'd8: row = {`RPK_UNIT_MM0, `RPK_MM_LOAD, `RPK_XMK_M, at(AM), NOWHERE, NOWHERE, NOWHERE, SEL_XA | SEL_YA, 2'd0, WAIT_ALL, NO_CTL};
      // bm0
      8'd9: row = {`RPK_UNIT_MM0, `RPK_MM_LOAD, `RPK_XMK_M, at(BM), NOWHERE, NOWHERE, NOWHERE, SEL_XB | SEL_YB, 2'd0, WAIT_ALL, NO_CTL};
      // fresh0
      8'd10: row = {`RPK_UNIT_MM0, `RPK_MM_MUL_OUT, `RPK_XMK_M, NOWHERE, at(BM_NEW), NOWHERE, at(AM_NEW), SEL_NONE, 2'd0, WAIT_ALL, NO_CTL};
      // am1
      8'd11: row = {`RPK_UNIT_MM1, `RPK_MM_LOAD, `RPK_XMK_M, at(AM), NOWHERE, NOWHERE, NOWHERE, SEL_XA | SEL_YA, 2'd0, WAIT_ALL & ~WAIT_M0, NO_CTL};
      // bm1
      8'd12: row = {`RPK_UNIT_MM1, `RPK_MM_LOAD, `RPK_XMK_M, at(BM), NOWHERE, NOWHERE, NOWHERE, SEL_XB | SEL_YB, 2'd0, WAIT_ALL & ~WAIT_M0, NO_CTL};
      // fresh1
      8'd13: row = {`RPK_UNIT_MM1, `RPK_MM_MUL_OUT, `RPK_XMK_M, NOWHERE, at(TB1), NOWHERE, at(TA1), SEL_NONE, 2'd0, WAIT_ALL & ~WAIT_M0, NO_CTL};
      // cmp a
      8'd14: row = {`RPK_UNIT_LANE0, `RPK_LANE_CMP, `RPK_XMK_M, at(AM_NEW), at(TA1), NOWHERE, NOWHERE, SEL_NONE, 2'd0, WAIT_ALL, cap_of(`RPK_XCAP_CHK) | slot_of(3'd0)};
      // cmp b
      8'd15: row = {`RPK_UNIT_LANE0, `RPK_LANE_CMP, `RPK_XMK_M, at(BM_NEW), at(TB1), NOWHERE, NOWHERE, SEL_NONE, 2'd0, WAIT_ALL, cap_of(`RPK_XCAP_CHK) | slot_of(3'd1)};
      // sum
      8'd16: row = {`RPK_UNIT_LANE0, `RPK_LANE_MODADD, `RPK_XMK_M, at(MSG), at(AM_NEW), at(N), at(TC), SEL_NONE, 2'd0, WAIT_ALL, NO_CTL};
      // sum0
      8'd17: row = {`RPK_UNIT_MM0, `RPK_MM_LOAD, `RPK_XMK_M, at(TC), NOWHERE, NOWHERE, NOWHERE, SEL_XA, 2'd0, WAIT_ALL, NO_CTL};
      // pair0
      8'd18: row = {`RPK_UNIT_MM0, `RPK_MM_LOAD, `RPK_XMK_M, at(AM_NEW), NOWHERE, NOWHERE, NOWHERE, SEL_YA | SEL_XB | SEL_YB, 2'd0, WAIT_ALL, NO_CTL};
      // blind0
      8'd19: row = {`RPK_UNIT_MM0, `RPK_MM_MUL_OUT, `RPK_XMK_M, NOWHERE, at(V0), NOWHERE, at(U0), SEL_NONE, 2'd0, WAIT_ALL, NO_CTL};
      // sum1
      8'd20: row = {`RPK_UNIT_MM1, `RPK_MM_LOAD, `RPK_XMK_M, at(TC), NOWHERE, NOWHERE, NOWHERE, SEL_XA, 2'd0, WAIT_ALL & ~WAIT_M0, NO_CTL};
      // pair1
      8'd21: row = {`RPK_UNIT_MM1, `RPK_MM_LOAD, `RPK_XMK_M, at(AM_NEW), NOWHERE, NOWHERE, NOWHERE, SEL_YA | SEL_XB | SEL_YB, 2'd0, WAIT_ALL & ~WAIT_M0, NO_CTL};
      // blind1
      8'd22: row = {`RPK_UNIT_MM1, `RPK_MM_MUL_OUT, `RPK_XMK_M, NOWHERE, at(V1), NOWHERE, at(U1), SEL_NONE, 2'd0, WAIT_ALL & ~WAIT_M0, NO_CTL};
      // cmp u
      8'd23: row = {`RPK_UNIT_LANE0, `RPK_LANE_CMP, `RPK_XMK_M, at(U0), at(U1), NOWHERE, NOWHERE, SEL_NONE, 2'd0, WAIT_ALL, cap_of(`RPK_XCAP_CHK) | slot_of(3'd2)};
      // cmp v
      8'd24: row = {`RPK_UNIT_LANE0, `RPK_LANE_CMP, `RPK_XMK_M, at(V0), at(V1), NOWHERE, NOWHERE, SEL_NONE, 2'd0, WAIT_ALL, cap_of(`RPK_XCAP_CHK) | slot_of(3'd3)};
      // unsum
      8'd25: row = {`RPK_UNIT_LANE0, `RPK_LANE_MODSUB, `RPK_XMK_M, at(U0), at(V0), at(N), at(CP), SEL_NONE, 2'd0, WAIT_ALL, NO_CTL};
      // one n
      8'd26: row = {`RPK_UNIT_CONST, `RPK_CONST_RMODN, `RPK_XMK_M, at(N), NOWHERE, NOWHERE, at(ONEN), SEL_NONE, 2'd0, WAIT_ALL, NO_CTL};
      // p0
      8'd27: row = {`RPK_UNIT_MM0, `RPK_MM_LOAD, `RPK_XMK_K, at(P), NOWHERE, NOWHERE, NOWHERE, SEL_N, 2'd0, WAIT_ALL, NO_CTL};
      // wp0
      8'd28: row = {`RPK_UNIT_MM0, `RPK_MM_LOADW, `RPK_XMK_K, at(WP), NOWHERE, NOWHERE, NOWHERE, SEL_NONE, 2'd0, WAIT_ALL, NO_CTL};
      // q1
      8'd29: row = {`RPK_UNIT_MM1, `RPK_MM_LOAD, `RPK_XMK_K, at(Q), NOWHERE, NOWHERE, NOWHERE, SEL_N, 2'd0, WAIT_ALL, NO_CTL};
      // wq1
      8'd30: row = {`RPK_UNIT_MM1, `RPK_MM_LOADW, `RPK_XMK_K, at(WQ), NOWHERE, NOWHERE, NOWHERE, SEL_NONE, 2'd0, WAIT_ALL, NO_CTL};
      // rp
      8'd31: row = {`RPK_UNIT_CONST, `RPK_CONST_RMODN, `RPK_XMK_K, at(P), NOWHERE, NOWHERE, at(DBLP), SEL_NONE, 2'd0, WAIT_ALL, enter_of(`RPK_XENT_PLAIN) | loop_of(`RPK_XLK_DBL)};
      // dblp
      8'd32: row = {`RPK_UNIT_LANE0, `RPK_LANE_DBL, `RPK_XMK_K, at(DBLP), NOWHERE, at(P), at(DBLP), SEL_NONE, 2'd0, WAIT_ALL, back_of(4'd0)};
      // rq
      8'd33: row = {`RPK_UNIT_CONST, `RPK_CONST_RMODN, `RPK_XMK_K, at(Q), NOWHERE, NOWHERE, at(DBLQ), SEL_NONE, 2'd0, WAIT_ALL, enter_of(`RPK_XENT_PLAIN) | loop_of(`RPK_XLK_DBL)};
      // dblq
      8'd34: row = {`RPK_UNIT_LANE0, `RPK_LANE_DBL, `RPK_XMK_K, at(DBLQ), NOWHERE, at(Q), at(DBLQ), SEL_NONE, 2'd0, WAIT_ALL, back_of(4'd0)};
      // sqp
      8'd35: row = {`RPK_UNIT_MM0, `RPK_MM_LOAD, `RPK_XMK_K, at(DBLP), NOWHERE, NOWHERE, NOWHERE, SEL_XA | SEL_YA | SEL_XB | SEL_YB, 2'd0, WAIT_ALL, NO_CTL};
      // sqq
      8'd36: row = {`RPK_UNIT_MM1, `RPK_MM_LOAD, `RPK_XMK_K, at(DBLQ), NOWHERE, NOWHERE, NOWHERE, SEL_XA | SEL_YA | SEL_XB | SEL_YB, 2'd0, WAIT_ALL, enter_of(`RPK_XENT_PLAIN) | loop_of(`RPK_XLK_SQR)};
      // sq0
      8'd37: row = {`RPK_UNIT_MM0, `RPK_MM_MUL, `RPK_XMK_K, NOWHERE, NOWHERE, NOWHERE, NOWHERE, SEL_NONE, 2'd0, WAIT_M0, NO_CTL};
      // sq1
      8'd38: row = {`RPK_UNIT_MM1, `RPK_MM_MUL, `RPK_XMK_K, NOWHERE, NOWHERE, NOWHERE, NOWHERE, SEL_NONE, 2'd0, WAIT_M1, back_of(4'd1)};
      // r3p
      8'd39: row = {`RPK_UNIT_MM0, `RPK_MM_MUL_OUT, `RPK_XMK_K, NOWHERE, at(R3P), NOWHERE, at(ONEP), SEL_NONE, 2'd1, WAIT_ALL, NO_CTL};
      // gap0
      8'd40: row = {`RPK_XU_TIMER, 4'd0, `RPK_XMK_K, NOWHERE, NOWHERE, NOWHERE, NOWHERE, SEL_NONE, 2'd0, WAIT_T, NO_CTL};
      // r3q
      8'd41: row = {`RPK_UNIT_MM1, `RPK_MM_MUL_OUT, `RPK_XMK_K, NOWHERE, at(R3Q), NOWHERE, at(ONEQ), SEL_NONE, 2'd1, WAIT_T | WAIT_M1, NO_CTL};
      // onep
      8'd42: row = {`RPK_UNIT_MM0, `RPK_MM_LOAD, `RPK_XMK_K, at(ONEP), NOWHERE, NOWHERE, NOWHERE, SEL_YA, 2'd0, WAIT_ALL, NO_CTL};
      // oneq
      8'd43: row = {`RPK_UNIT_MM1, `RPK_MM_LOAD, `RPK_XMK_K, at(ONEQ), NOWHERE, NOWHERE, NOWHERE, SEL_YA, 2'd0, WAIT_ALL, NO_CTL};
      // r2p
      8'd44: row = {`RPK_UNIT_MM0, `RPK_MM_MUL_OUT, `RPK_XMK_K, NOWHERE, at(TRH), NOWHERE, at(R2P), SEL_NONE, 2'd0, WAIT_ALL, NO_CTL};
      // gap1
      8'd45: row = {`RPK_XU_TIMER, 4'd0, `RPK_XMK_K, NOWHERE, NOWHERE, NOWHERE, NOWHERE, SEL_NONE, 2'd0, WAIT_T, NO_CTL};
      // r2q
      8'd46: row = {`RPK_UNIT_MM1, `RPK_MM_MUL_OUT, `RPK_XMK_K, NOWHERE, at(TRH), NOWHERE, at(R2Q), SEL_NONE, 2'd0, WAIT_T | WAIT_M1, NO_CTL};
      // ent
      8'd47: row = {`RPK_UNIT_LANE0, `RPK_LANE_ENT, `RPK_XMK_TWO, NOWHERE, NOWHERE, NOWHERE, at(ENT), SEL_NONE, 2'd0, WAIT_ALL, NO_CTL};
      // unit
      8'd48: row = {`RPK_UNIT_LANE0, `RPK_LANE_CONST, `RPK_XMK_K, NOWHERE, NOWHERE, NOWHERE, at(ONEV), SEL_NONE, 2'd0, WAIT_ALL, F_IMM};
      // pm1
      8'd49: row = {`RPK_UNIT_LANE0, `RPK_LANE_SUB, `RPK_XMK_K, at(P), at(ONEV), NOWHERE, at(PM1), SEL_NONE, 2'd0, WAIT_ALL, NO_CTL};
      // qm1
      8'd50: row = {`RPK_UNIT_LANE0, `RPK_LANE_SUB, `RPK_XMK_K, at(Q), at(ONEV), NOWHERE, at(QM1), SEL_NONE, 2'd0, WAIT_ALL, NO_CTL};
      // dpb
      8'd51: row = {`RPK_UNIT_CONST, `RPK_CONST_WMAC, `RPK_XMK_K, at(PM1), at(DP), at(ENT), at(DPB), SEL_NONE, 2'd0, WAIT_ALL, NO_CTL};
      // dqb
      8'd52: row = {`RPK_UNIT_CONST, `RPK_CONST_WMAC, `RPK_XMK_K, at(QM1), at(DQ), at(ENT + 1), at_k(DPB + 1), SEL_NONE, 2'd0, WAIT_ALL, NO_CTL};
      // hi0
      8'd53: row = {`RPK_UNIT_MM0, `RPK_MM_LOAD, `RPK_XMK_K, at_k(CP), NOWHERE, NOWHERE, NOWHERE, SEL_XA, 2'd0, WAIT_ALL, NO_CTL};
      // r3p0
      8'd54: row = {`RPK_UNIT_MM0, `RPK_MM_LOAD, `RPK_XMK_K, at(R3P), NOWHERE, NOWHERE, NOWHERE, SEL_YA, 2'd0, WAIT_ALL, NO_CTL};
      // lo0
      8'd55: row = {`RPK_UNIT_MM0, `RPK_MM_LOAD, `RPK_XMK_K, at(CP), NOWHERE, NOWHERE, NOWHERE, SEL_XB, 2'd0, WAIT_ALL, NO_CTL};
      // r2p0
      8'd56: row = {`RPK_UNIT_MM0, `RPK_MM_LOAD, `RPK_XMK_K, at(R2P), NOWHERE, NOWHERE, NOWHERE, SEL_YB, 2'd0, WAIT_ALL, NO_CTL};
      // hi1
      8'd57: row = {`RPK_UNIT_MM1, `RPK_MM_LOAD, `RPK_XMK_K, at_k(CP), NOWHERE, NOWHERE, NOWHERE, SEL_XA, 2'd0, WAIT_ALL, NO_CTL};
      // r3q1
      8'd58: row = {`RPK_UNIT_MM1, `RPK_MM_LOAD, `RPK_XMK_K, at(R3Q), NOWHERE, NOWHERE, NOWHERE, SEL_YA, 2'd0, WAIT_ALL, NO_CTL};
      // lo1
      8'd59: row = {`RPK_UNIT_MM1, `RPK_MM_LOAD, `RPK_XMK_K, at(CP), NOWHERE, NOWHERE, NOWHERE, SEL_XB, 2'd0, WAIT_ALL, NO_CTL};
      // r2q1
      8'd60: row = {`RPK_UNIT_MM1, `RPK_MM_LOAD, `RPK_XMK_K, at(R2Q), NOWHERE, NOWHERE, NOWHERE, SEL_YB, 2'd0, WAIT_ALL, NO_CTL};
      // red0
      8'd61: row = {`RPK_UNIT_MM0, `RPK_MM_MUL_OUT, `RPK_XMK_K, NOWHERE, at(T2P), NOWHERE, at(T1P), SEL_NONE, 2'd0, WAIT_ALL, NO_CTL};
      // gap2
      8'd62: row = {`RPK_XU_TIMER, 4'd0, `RPK_XMK_K, NOWHERE, NOWHERE, NOWHERE, NOWHERE, SEL_NONE, 2'd0, WAIT_T, NO_CTL};
      // red1
      8'd63: row = {`RPK_UNIT_MM1, `RPK_MM_MUL_OUT, `RPK_XMK_K, NOWHERE, at(T2Q), NOWHERE, at(T1Q), SEL_NONE, 2'd0, WAIT_T | WAIT_M1, NO_CTL};
      // xp
      8'd64: row = {`RPK_UNIT_LANE0, `RPK_LANE_MODADD, `RPK_XMK_K, at(T1P), at(T2P), at(P), at(T1P), SEL_NONE, 2'd0, WAIT_ALL, NO_CTL};
      // xq
      8'd65: row = {`RPK_UNIT_LANE0, `RPK_LANE_MODADD, `RPK_XMK_K, at(T1Q), at(T2Q), at(Q), at(T1Q), SEL_NONE, 2'd0, WAIT_ALL, NO_CTL};
      // base0
      8'd66: row = {`RPK_UNIT_MM0, `RPK_MM_LOAD, `RPK_XMK_K, at(T1P), NOWHERE, NOWHERE, NOWHERE, SEL_XA, 2'd0, WAIT_ALL, NO_CTL};
      // init0
      8'd67: row = {`RPK_UNIT_MM0, `RPK_MM_LOAD, `RPK_XMK_K, at(ONEP), NOWHERE, NOWHERE, NOWHERE, SEL_YA | SEL_XB | SEL_YB, 2'd0, WAIT_ALL, NO_CTL};
      // base1
      8'd68: row = {`RPK_UNIT_MM1, `RPK_MM_LOAD, `RPK_XMK_K, at(T1Q), NOWHERE, NOWHERE, NOWHERE, SEL_XA, 2'd0, WAIT_ALL, NO_CTL};
      // init1
      8'd69: row = {`RPK_UNIT_MM1, `RPK_MM_LOAD, `RPK_XMK_K, at(ONEQ), NOWHERE, NOWHERE, NOWHERE, SEL_YA | SEL_XB | SEL_YB, 2'd0, WAIT_ALL, NO_CTL};
      // top
      8'd70: row = {`RPK_UNIT_LANE0, `RPK_LANE_PROBE, `RPK_XMK_K2, at_k(DPB), NOWHERE, NOWHERE, NOWHERE, SEL_NONE, 2'd0, WAIT_ALL, cap_of(`RPK_XCAP_NEXT)};
      // enter
      8'd71: row = {`RPK_XU_NONE, 4'd0, `RPK_XMK_K, NOWHERE, NOWHERE, NOWHERE, NOWHERE, SEL_NONE, 2'd0, WAIT_ALL, enter_of(`RPK_XENT_NEXT) | loop_of(`RPK_XLK_MAIN)};
      // step0
      8'd72: row = {`RPK_UNIT_MM0, `RPK_MM_LADDER, `RPK_XMK_K, NOWHERE, NOWHERE, NOWHERE, NOWHERE, SEL_NONE, 2'd0, WAIT_M0, F_SHIFT | swap_of(`RPK_XSW_P)};
      // step1
      8'd73: row = {`RPK_UNIT_MM1, `RPK_MM_LADDER, `RPK_XMK_K, NOWHERE, NOWHERE, NOWHERE, NOWHERE, SEL_NONE, 2'd0, WAIT_M1, F_SHIFT | swap_of(`RPK_XSW_Q)};
      // fetch
      8'd74: row = {`RPK_UNIT_LANE0, `RPK_LANE_PROBE, `RPK_XMK_K2, at_word(DPB - 1), NOWHERE, NOWHERE, NOWHERE, SEL_NONE, 2'd0, WAIT_L0, cap_of(`RPK_XCAP_NEXT) | cond_of(`RPK_XCOND_PREF)};
      // recheck
      8'd75: row = {`RPK_UNIT_LANE0, `RPK_LANE_PROBE, `RPK_XMK_K2, at_word(DPB + 1), NOWHERE, NOWHERE, NOWHERE, SEL_NONE, 2'd0, WAIT_L0, cap_of(`RPK_XCAP_CMP) | cond_of(`RPK_XCOND_CMP) | back_of(4'd3)};
      // recheck0
      8'd76: row = {`RPK_UNIT_LANE0, `RPK_LANE_PROBE, `RPK_XMK_K2, at(DPB), NOWHERE, NOWHERE, NOWHERE, SEL_NONE, 2'd0, WAIT_ALL, cap_of(`RPK_XCAP_CMP)};
      // r2q2
      8'd77: row = {`RPK_UNIT_MM1, `RPK_MM_LOAD, `RPK_XMK_K, at(R2Q), NOWHERE, NOWHERE, NOWHERE, SEL_YA, 2'd0, WAIT_ALL, NO_CTL};
      // xq2
      8'd78: row = {`RPK_UNIT_MM1, `RPK_MM_MUL_OUT, `RPK_XMK_K, NOWHERE, at(TRH), NOWHERE, at(X), SEL_NONE, 2'd0, WAIT_ALL, NO_CTL};
      // zero
      8'd79: row = {`RPK_UNIT_LANE0, `RPK_LANE_CONST, `RPK_XMK_K, NOWHERE, NOWHERE, NOWHERE, at_k(X), SEL_NONE, 2'd0, WAIT_ALL & ~WAIT_M1, NO_CTL};
      // r3p2
      8'd80: row = {`RPK_UNIT_MM0, `RPK_MM_LOAD, `RPK_XMK_K, at(R3P), NOWHERE, NOWHERE, NOWHERE, SEL_YA, 2'd0, WAIT_ALL & ~WAIT_M1, NO_CTL};
      // xq3
      8'd81: row = {`RPK_UNIT_MM0, `RPK_MM_LOAD, `RPK_XMK_K, at(X), NOWHERE, NOWHERE, NOWHERE, SEL_XB, 2'd0, WAIT_ALL, NO_CTL};
      // r2p3
      8'd82: row = {`RPK_UNIT_MM0, `RPK_MM_LOAD, `RPK_XMK_K, at(R2P), NOWHERE, NOWHERE, NOWHERE, SEL_YB, 2'd0, WAIT_ALL, NO_CTL};
      // g0
      8'd83: row = {`RPK_UNIT_MM0, `RPK_MM_MUL_OUT, `RPK_XMK_K, NOWHERE, at(G2), NOWHERE, at(G1), SEL_NONE, 2'd0, WAIT_ALL, NO_CTL};
      // g1
      8'd84: row = {`RPK_UNIT_LANE0, `RPK_LANE_MODSUB, `RPK_XMK_K, at(G1), at(G2), at(P), at(G1), SEL_NONE, 2'd0, WAIT_ALL, NO_CTL};
      // g2
      8'd85: row = {`RPK_UNIT_MM0, `RPK_MM_LOAD, `RPK_XMK_K, at(G1), NOWHERE, NOWHERE, NOWHERE, SEL_XA, 2'd0, WAIT_ALL, NO_CTL};
      // qinv
      8'd86: row = {`RPK_UNIT_MM0, `RPK_MM_LOAD, `RPK_XMK_K, at(QINV), NOWHERE, NOWHERE, NOWHERE, SEL_YA, 2'd0, WAIT_ALL, NO_CTL};
      // hh
      8'd87: row = {`RPK_UNIT_MM0, `RPK_MM_MUL_OUT, `RPK_XMK_K, NOWHERE, at(TRH), NOWHERE, at(H), SEL_NONE, 2'd0, WAIT_ALL, enter_of(`RPK_XENT_PLAIN) | loop_of(`RPK_XLK_WORDS)};
      // mac
      8'd88: row = {`RPK_UNIT_CONST, `RPK_CONST_WMAC, `RPK_XMK_K, at(Q), at_i(X), at_i(H), at_i(X), SEL_NONE, 2'd0, WAIT_ALL, back_of(4'd0)};
      // cn0
      8'd89: row = {`RPK_UNIT_MM0, `RPK_MM_LOAD, `RPK_XMK_M, at(N), NOWHERE, NOWHERE, NOWHERE, SEL_N, 2'd0, WAIT_ALL, NO_CTL};
      // cw0
      8'd90: row = {`RPK_UNIT_MM0, `RPK_MM_LOADW, `RPK_XMK_M, at(WN), NOWHERE, NOWHERE, NOWHERE, SEL_NONE, 2'd0, WAIT_ALL, NO_CTL};
      // cn1
      8'd91: row = {`RPK_UNIT_MM1, `RPK_MM_LOAD, `RPK_XMK_M, at(N), NOWHERE, NOWHERE, NOWHERE, SEL_N, 2'd0, WAIT_ALL, NO_CTL};
      // cw1
      8'd92: row = {`RPK_UNIT_MM1, `RPK_MM_LOADW, `RPK_XMK_M, at(WN), NOWHERE, NOWHERE, NOWHERE, SEL_NONE, 2'd0, WAIT_ALL, NO_CTL};
      // cx0
      8'd93: row = {`RPK_UNIT_MM0, `RPK_MM_LOAD, `RPK_XMK_M, at(X), NOWHERE, NOWHERE, NOWHERE, SEL_XA, 2'd0, WAIT_ALL, NO_CTL};
      // co0
      8'd94: row = {`RPK_UNIT_MM0, `RPK_MM_LOAD, `RPK_XMK_M, at(ONEN), NOWHERE, NOWHERE, NOWHERE, SEL_YA | SEL_XB | SEL_YB, 2'd0, WAIT_ALL, NO_CTL};
      // cb1
      8'd95: row = {`RPK_UNIT_MM1, `RPK_MM_LOAD, `RPK_XMK_M, at(BM_NEW), NOWHERE, NOWHERE, NOWHERE, SEL_XA, 2'd0, WAIT_ALL, NO_CTL};
      // co1
      8'd96: row = {`RPK_UNIT_MM1, `RPK_MM_LOAD, `RPK_XMK_M, at(ONEN), NOWHERE, NOWHERE, NOWHERE, SEL_YA | SEL_XB | SEL_YB, 2'd0, WAIT_ALL, NO_CTL};
      // key
      8'd97: row = {`RPK_UNIT_KEY, `RPK_KEY_PAIR, `RPK_XMK_M, at(AM_NEW), at(BM_NEW), NOWHERE, NOWHERE, SEL_NONE, 2'd0, WAIT_ALL, enter_of(`RPK_XENT_EXP) | loop_of(`RPK_XLK_CHECK)};
      // cs0
      8'd98: row = {`RPK_UNIT_MM0, `RPK_MM_LADDER, `RPK_XMK_M, NOWHERE, NOWHERE, NOWHERE, NOWHERE, SEL_NONE, 2'd0, WAIT_M0, F_SHIFT | swap_of(`RPK_XSW_P)};
      // cs1
      8'd99: row = {`RPK_UNIT_MM1, `RPK_MM_LADDER, `RPK_XMK_M, NOWHERE, NOWHERE, NOWHERE, NOWHERE, SEL_NONE, 2'd0, WAIT_M1, F_SHIFT | swap_of(`RPK_XSW_Q) | back_of(4'd1)};
      // se
      8'd100: row = {`RPK_UNIT_MM0, `RPK_MM_MUL_OUT, `RPK_XMK_M, NOWHERE, at(TRF), NOWHERE, at(SE), SEL_NONE, 2'd1, WAIT_ALL, NO_CTL};
      // ca1
      8'd101: row = {`RPK_UNIT_MM1, `RPK_MM_LOAD, `RPK_XMK_M, at(AM_NEW), NOWHERE, NOWHERE, NOWHERE, SEL_YA, 2'd0, WAIT_ALL & ~WAIT_M0, NO_CTL};
      // gap3
      8'd102: row = {`RPK_XU_TIMER, 4'd0, `RPK_XMK_M, NOWHERE, NOWHERE, NOWHERE, NOWHERE, SEL_NONE, 2'd0, WAIT_T, NO_CTL};
      // ck
      8'd103: row = {`RPK_UNIT_MM1, `RPK_MM_MUL_OUT, `RPK_XMK_M, NOWHERE, at(TRF), NOWHERE, at(CK), SEL_NONE, 2'd0, WAIT_T | WAIT_M1, NO_CTL};
      // cmp s
      8'd104: row = {`RPK_UNIT_LANE0, `RPK_LANE_CMP, `RPK_XMK_M, at(SE), at(CP), NOWHERE, NOWHERE, SEL_NONE, 2'd0, WAIT_ALL, cap_of(`RPK_XCAP_CHK) | slot_of(3'd4)};
      // cmp 1
      8'd105: row = {`RPK_UNIT_LANE0, `RPK_LANE_CMP, `RPK_XMK_M, at(CK), at(ONEN), NOWHERE, NOWHERE, SEL_NONE, 2'd0, WAIT_ALL, cap_of(`RPK_XCAP_CHK) | slot_of(3'd5)};
      // ux0
      8'd106: row = {`RPK_UNIT_MM0, `RPK_MM_LOAD, `RPK_XMK_M, at(X), NOWHERE, NOWHERE, NOWHERE, SEL_XA, 2'd0, WAIT_ALL, NO_CTL};
      // ub0
      8'd107: row = {`RPK_UNIT_MM0, `RPK_MM_LOAD, `RPK_XMK_M, at(BM_NEW), NOWHERE, NOWHERE, NOWHERE, SEL_YA, 2'd0, WAIT_ALL, NO_CTL};
      // um0
      8'd108: row = {`RPK_UNIT_MM0, `RPK_MM_MUL, `RPK_XMK_M, NOWHERE, NOWHERE, NOWHERE, NOWHERE, SEL_NONE, 2'd0, WAIT_M0, NO_CTL};
      // ux1
      8'd109: row = {`RPK_UNIT_MM1, `RPK_MM_LOAD, `RPK_XMK_M, at(X), NOWHERE, NOWHERE, NOWHERE, SEL_XA, 2'd0, WAIT_ALL & ~WAIT_M0, NO_CTL};
      // ub1
      8'd110: row = {`RPK_UNIT_MM1, `RPK_MM_LOAD, `RPK_XMK_M, at(BM_NEW), NOWHERE, NOWHERE, NOWHERE, SEL_YA, 2'd0, WAIT_ALL & ~WAIT_M0, NO_CTL};
      // um1
      8'd111: row = {`RPK_UNIT_MM1, `RPK_MM_MUL, `RPK_XMK_M, NOWHERE, NOWHERE, NOWHERE, NOWHERE, SEL_NONE, 2'd0, WAIT_M1, NO_CTL};
      // uo0
      8'd112: row = {`RPK_UNIT_MM0, `RPK_MM_MUL_OUT, `RPK_XMK_M, NOWHERE, at(TRF), NOWHERE, at(RES), SEL_NONE, 2'd1, WAIT_ALL & ~WAIT_M1, NO_CTL};
      // gap4
      8'd113: row = {`RPK_XU_TIMER, 4'd0, `RPK_XMK_M, NOWHERE, NOWHERE, NOWHERE, NOWHERE, SEL_NONE, 2'd0, WAIT_T, NO_CTL};
      // uo1
      8'd114: row = {`RPK_UNIT_MM1, `RPK_MM_MUL_OUT, `RPK_XMK_M, NOWHERE, at(TRF), NOWHERE, at(RES2), SEL_NONE, 2'd1, WAIT_T | WAIT_M1, NO_CTL};
      // cmp r
      8'd115: row = {`RPK_UNIT_LANE0, `RPK_LANE_CMP, `RPK_XMK_M, at(RES), at(RES2), NOWHERE, NOWHERE, SEL_NONE, 2'd0, WAIT_ALL, cap_of(`RPK_XCAP_CHK) | slot_of(3'd6)};
      // fin
      8'd116: row = {`RPK_XU_NONE, 4'd0, `RPK_XMK_M, NOWHERE, NOWHERE, NOWHERE, NOWHERE, SEL_NONE, 2'd0, WAIT_ALL, F_FIN};
      // w n
      8'd128: row = {`RPK_UNIT_CONST, `RPK_CONST_W, `RPK_XMK_M, at(N), NOWHERE, NOWHERE, at(WN), SEL_NONE, 2'd0, WAIT_ALL, NO_CTL};
      // n0
      8'd129: row = {`RPK_UNIT_MM0, `RPK_MM_LOAD, `RPK_XMK_M, at(N), NOWHERE, NOWHERE, NOWHERE, SEL_N, 2'd0, WAIT_ALL, NO_CTL};
      // w0
      8'd130: row = {`RPK_UNIT_MM0, `RPK_MM_LOADW, `RPK_XMK_M, at(WN), NOWHERE, NOWHERE, NOWHERE, SEL_NONE, 2'd0, WAIT_ALL, NO_CTL};
      // n1
      8'd131: row = {`RPK_UNIT_MM1, `RPK_MM_LOAD, `RPK_XMK_M, at(N), NOWHERE, NOWHERE, NOWHERE, SEL_N, 2'd0, WAIT_ALL, NO_CTL};
      // w1
      8'd132: row = {`RPK_UNIT_MM1, `RPK_MM_LOADW, `RPK_XMK_M, at(WN), NOWHERE, NOWHERE, NOWHERE, SEL_NONE, 2'd0, WAIT_ALL, NO_CTL};
      // am0
      8'd133: row = {`RPK_UNIT_MM0, `RPK_MM_LOAD, `RPK_XMK_M, at(AM), NOWHERE, NOWHERE, NOWHERE, SEL_XA | SEL_YA, 2'd0, WAIT_ALL, NO_CTL};
      // bm0
      8'd134: row = {`RPK_UNIT_MM0, `RPK_MM_LOAD, `RPK_XMK_M, at(BM), NOWHERE, NOWHERE, NOWHERE, SEL_XB | SEL_YB, 2'd0, WAIT_ALL, NO_CTL};
      // fresh0
      8'd135: row = {`RPK_UNIT_MM0, `RPK_MM_MUL_OUT, `RPK_XMK_M, NOWHERE, at(BM_NEW), NOWHERE, at(AM_NEW), SEL_NONE, 2'd0, WAIT_ALL, NO_CTL};
      // am1
      8'd136: row = {`RPK_UNIT_MM1, `RPK_MM_LOAD, `RPK_XMK_M, at(AM), NOWHERE, NOWHERE, NOWHERE, SEL_XA | SEL_YA, 2'd0, WAIT_ALL & ~WAIT_M0, NO_CTL};
      // bm1
      8'd137: row = {`RPK_UNIT_MM1, `RPK_MM_LOAD, `RPK_XMK_M, at(BM), NOWHERE, NOWHERE, NOWHERE, SEL_XB | SEL_YB, 2'd0, WAIT_ALL & ~WAIT_M0, NO_CTL};
      // fresh1
      8'd138: row = {`RPK_UNIT_MM1, `RPK_MM_MUL_OUT, `RPK_XMK_M, NOWHERE, at(TB1), NOWHERE, at(TA1), SEL_NONE, 2'd0, WAIT_ALL & ~WAIT_M0, NO_CTL};
      // cmp a
      8'd139: row = {`RPK_UNIT_LANE0, `RPK_LANE_CMP, `RPK_XMK_M, at(AM_NEW), at(TA1), NOWHERE, NOWHERE, SEL_NONE, 2'd0, WAIT_ALL, cap_of(`RPK_XCAP_CHK) | slot_of(3'd0)};
      // cmp b
      8'd140: row = {`RPK_UNIT_LANE0, `RPK_LANE_CMP, `RPK_XMK_M, at(BM_NEW), at(TB1), NOWHERE, NOWHERE, SEL_NONE, 2'd0, WAIT_ALL, cap_of(`RPK_XCAP_CHK) | slot_of(3'd1)};
      // sum
      8'd141: row = {`RPK_UNIT_LANE0, `RPK_LANE_MODADD, `RPK_XMK_M, at(MSG), at(AM_NEW), at(N), at(TC), SEL_NONE, 2'd0, WAIT_ALL, NO_CTL};
      // sum0
      8'd142: row = {`RPK_UNIT_MM0, `RPK_MM_LOAD, `RPK_XMK_M, at(TC), NOWHERE, NOWHERE, NOWHERE, SEL_XA, 2'd0, WAIT_ALL, NO_CTL};
      // pair0
      8'd143: row = {`RPK_UNIT_MM0, `RPK_MM_LOAD, `RPK_XMK_M, at(AM_NEW), NOWHERE, NOWHERE, NOWHERE, SEL_YA | SEL_XB | SEL_YB, 2'd0, WAIT_ALL, NO_CTL};
      // blind0
      8'd144: row = {`RPK_UNIT_MM0, `RPK_MM_MUL_OUT, `RPK_XMK_M, NOWHERE, at(V0), NOWHERE, at(U0), SEL_NONE, 2'd0, WAIT_ALL, NO_CTL};
      // sum1
      8'd145: row = {`RPK_UNIT_MM1, `RPK_MM_LOAD, `RPK_XMK_M, at(TC), NOWHERE, NOWHERE, NOWHERE, SEL_XA, 2'd0, WAIT_ALL & ~WAIT_M0, NO_CTL};
      // pair1
      8'd146: row = {`RPK_UNIT_MM1, `RPK_MM_LOAD, `RPK_XMK_M, at(AM_NEW), NOWHERE, NOWHERE, NOWHERE, SEL_YA | SEL_XB | SEL_YB, 2'd0, WAIT_ALL & ~WAIT_M0, NO_CTL};
      // blind1
      8'd147: row = {`RPK_UNIT_MM1, `RPK_MM_MUL_OUT, `RPK_XMK_M, NOWHERE, at(V1), NOWHERE, at(U1), SEL_NONE, 2'd0, WAIT_ALL & ~WAIT_M0, NO_CTL};
      // cmp u
      8'd148: row = {`RPK_UNIT_LANE0, `RPK_LANE_CMP, `RPK_XMK_M, at(U0), at(U1), NOWHERE, NOWHERE, SEL_NONE, 2'd0, WAIT_ALL, cap_of(`RPK_XCAP_CHK) | slot_of(3'd2)};
      // cmp v
      8'd149: row = {`RPK_UNIT_LANE0, `RPK_LANE_CMP, `RPK_XMK_M, at(V0), at(V1), NOWHERE, NOWHERE, SEL_NONE, 2'd0, WAIT_ALL, cap_of(`RPK_XCAP_CHK) | slot_of(3'd3)};
      // unsum
      8'd150: row = {`RPK_UNIT_LANE0, `RPK_LANE_MODSUB, `RPK_XMK_M, at(U0), at(V0), at(N), at(CP), SEL_NONE, 2'd0, WAIT_ALL, NO_CTL};
      // rn
      8'd151: row = {`RPK_UNIT_CONST, `RPK_CONST_RMODN, `RPK_XMK_M, at(N), NOWHERE, NOWHERE, at(DBLN), SEL_NONE, 2'd0, WAIT_ALL, enter_of(`RPK_XENT_PLAIN) | loop_of(`RPK_XLK_DBL)};
      // dbln
      8'd152: row = {`RPK_UNIT_LANE0, `RPK_LANE_DBL, `RPK_XMK_M, at(DBLN), NOWHERE, at(N), at(DBLN), SEL_NONE, 2'd0, WAIT_ALL, back_of(4'd0)};
      // sqn
      8'd153: row = {`RPK_UNIT_MM0, `RPK_MM_LOAD, `RPK_XMK_M, at(DBLN), NOWHERE, NOWHERE, NOWHERE, SEL_XA | SEL_YA | SEL_XB | SEL_YB, 2'd0, WAIT_ALL, enter_of(`RPK_XENT_PLAIN) | loop_of(`RPK_XLK_SQR)};
      // sq0
      8'd154: row = {`RPK_UNIT_MM0, `RPK_MM_MUL, `RPK_XMK_M, NOWHERE, NOWHERE, NOWHERE, NOWHERE, SEL_NONE, 2'd0, WAIT_M0, back_of(4'd0)};
      // r3n
      8'd155: row = {`RPK_UNIT_MM0, `RPK_MM_MUL_OUT, `RPK_XMK_M, NOWHERE, at(TRF), NOWHERE, at(ONEN), SEL_NONE, 2'd1, WAIT_ALL, NO_CTL};
      // onen
      8'd156: row = {`RPK_UNIT_MM0, `RPK_MM_LOAD, `RPK_XMK_M, at(ONEN), NOWHERE, NOWHERE, NOWHERE, SEL_YA, 2'd0, WAIT_ALL, NO_CTL};
      // r2n
      8'd157: row = {`RPK_UNIT_MM0, `RPK_MM_MUL_OUT, `RPK_XMK_M, NOWHERE, at(TRF), NOWHERE, at(R2N), SEL_NONE, 2'd0, WAIT_ALL, NO_CTL};
      // ent
      8'd158: row = {`RPK_UNIT_LANE0, `RPK_LANE_ENT, `RPK_XMK_ONE, NOWHERE, NOWHERE, NOWHERE, at(ENT), SEL_NONE, 2'd0, WAIT_ALL, NO_CTL};
      // unit
      8'd159: row = {`RPK_UNIT_LANE0, `RPK_LANE_CONST, `RPK_XMK_M, NOWHERE, NOWHERE, NOWHERE, at(ONEV), SEL_NONE, 2'd0, WAIT_ALL, F_IMM};
      // pm1
      8'd160: row = {`RPK_UNIT_LANE0, `RPK_LANE_SUB, `RPK_XMK_M, at(N), at(ONEV), NOWHERE, at(PM1), SEL_NONE, 2'd0, WAIT_ALL, NO_CTL};
      // xb
      8'd161: row = {`RPK_UNIT_CONST, `RPK_CONST_WMAC, `RPK_XMK_M, at(PM1), at(E), at(ENT), at(DPB), SEL_NONE, 2'd0, WAIT_ALL, NO_CTL};
      // base0
      8'd162: row = {`RPK_UNIT_MM0, `RPK_MM_LOAD, `RPK_XMK_M, at(CP), NOWHERE, NOWHERE, NOWHERE, SEL_XA, 2'd0, WAIT_ALL, NO_CTL};
      // init0
      8'd163: row = {`RPK_UNIT_MM0, `RPK_MM_LOAD, `RPK_XMK_M, at(R2N), NOWHERE, NOWHERE, NOWHERE, SEL_YA | SEL_XB, 2'd0, WAIT_ALL, NO_CTL};
      // base1
      8'd164: row = {`RPK_UNIT_MM1, `RPK_MM_LOAD, `RPK_XMK_M, at(AM_NEW), NOWHERE, NOWHERE, NOWHERE, SEL_XA, 2'd0, WAIT_ALL, NO_CTL};
      // init1
      8'd165: row = {`RPK_UNIT_MM1, `RPK_MM_LOAD, `RPK_XMK_M, at(ONEN), NOWHERE, NOWHERE, NOWHERE, SEL_YA | SEL_XB | SEL_YB, 2'd0, WAIT_ALL, NO_CTL};
      // top
      8'd166: row = {`RPK_UNIT_LANE0, `RPK_LANE_PROBE, `RPK_XMK_ONE, at_k(DPB), NOWHERE, NOWHERE, NOWHERE, SEL_NONE, 2'd0, WAIT_ALL, cap_of(`RPK_XCAP_NEXT)};
      // enter
      8'd167: row = {`RPK_XU_NONE, 4'd0, `RPK_XMK_M, NOWHERE, NOWHERE, NOWHERE, NOWHERE, SEL_NONE, 2'd0, WAIT_ALL, enter_of(`RPK_XENT_NEXT) | loop_of(`RPK_XLK_MAIN)};
      // step0
      8'd168: row = {`RPK_UNIT_MM0, `RPK_MM_LADDER, `RPK_XMK_M, NOWHERE, NOWHERE, NOWHERE, NOWHERE, SEL_NONE, 2'd2, WAIT_M0, F_YFIRST | F_SHIFT | swap_of(`RPK_XSW_P)};
      // step1
      8'd169: row = {`RPK_UNIT_MM1, `RPK_MM_LADDER, `RPK_XMK_M, NOWHERE, NOWHERE, NOWHERE, NOWHERE, SEL_NONE, 2'd0, WAIT_M1, F_SHIFT | swap_of(`RPK_XSW_Q)};
      // fetch
      8'd170: row = {`RPK_UNIT_LANE0, `RPK_LANE_PROBE, `RPK_XMK_ONE, at_word(DPB - 1), NOWHERE, NOWHERE, NOWHERE, SEL_NONE, 2'd0, WAIT_L0, cap_of(`RPK_XCAP_NEXT) | cond_of(`RPK_XCOND_PREF)};
      // recheck
      8'd171: row = {`RPK_UNIT_LANE0, `RPK_LANE_PROBE, `RPK_XMK_ONE, at_word(DPB + 1), NOWHERE, NOWHERE, NOWHERE, SEL_NONE, 2'd0, WAIT_L0, cap_of(`RPK_XCAP_CMP) | cond_of(`RPK_XCOND_CMP) | back_of(4'd3)};
      // recheck0
      8'd172: row = {`RPK_UNIT_LANE0, `RPK_LANE_PROBE, `RPK_XMK_ONE, at(DPB), NOWHERE, NOWHERE, NOWHERE, SEL_NONE, 2'd0, WAIT_ALL, cap_of(`RPK_XCAP_CMP)};
      // sb0
      8'd173: row = {`RPK_UNIT_MM0, `RPK_MM_LOAD, `RPK_XMK_M, at(BM_NEW), NOWHERE, NOWHERE, NOWHERE, SEL_YA | SEL_YB, 2'd0, WAIT_ALL, NO_CTL};
      // sb1
      8'd174: row = {`RPK_UNIT_MM1, `RPK_MM_LOAD, `RPK_XMK_M, at(BM_NEW), NOWHERE, NOWHERE, NOWHERE, SEL_YA, 2'd0, WAIT_ALL, NO_CTL};
      // um0
      8'd175: row = {`RPK_UNIT_MM0, `RPK_MM_MUL, `RPK_XMK_M, NOWHERE, NOWHERE, NOWHERE, NOWHERE, SEL_NONE, 2'd0, WAIT_M0, NO_CTL};
      // ck
      8'd176: row = {`RPK_UNIT_MM1, `RPK_MM_MUL_OUT, `RPK_XMK_M, NOWHERE, at(TRF), NOWHERE, at(CK), SEL_NONE, 2'd0, WAIT_M1, NO_CTL};
      // uo0
      8'd177: row = {`RPK_UNIT_MM0, `RPK_MM_MUL_OUT, `RPK_XMK_M, NOWHERE, at(RES2), NOWHERE, at(RES), SEL_NONE, 2'd3, WAIT_ALL, NO_CTL};
      // cmp r
      8'd178: row = {`RPK_UNIT_LANE0, `RPK_LANE_CMP, `RPK_XMK_M, at(RES), at(RES2), NOWHERE, NOWHERE, SEL_NONE, 2'd0, WAIT_ALL, cap_of(`RPK_XCAP_CHK) | slot_of(3'd4)};
      // cmp 1
      8'd179: row = {`RPK_UNIT_LANE0, `RPK_LANE_CMP, `RPK_XMK_M, at(CK), at(ONEN), NOWHERE, NOWHERE, SEL_NONE, 2'd0, WAIT_ALL, cap_of(`RPK_XCAP_CHK) | slot_of(3'd5)};
      // fin
      8'd180: row = {`RPK_XU_NONE, 4'd0, `RPK_XMK_M, NOWHERE, NOWHERE, NOWHERE, NOWHERE, SEL_NONE, 2'd0, WAIT_ALL, F_FIN};
      default: row = {`RPK_XU_NONE, 4'd0, `RPK_XMK_M, NOWHERE, NOWHERE, NOWHERE, NOWHERE, SEL_NONE, 2'd0, WAIT_ALL, F_FIN};
    endcase
    // verilog_format: on
  end

  assign {unit, op, mk, a_off, a_base, b_off, b_base, n_off, n_base, d_off, d_base, sel, yone,
          wait_mask, back, loop_kind, enter_kind, cond, chk, cap, swap, fin, last, shift, imm,
          yone_first} = row;

endmodule
