`include "rpk_defs.vh"

module rpk_ecc_ucode_sign (
    input  wire [`RPK_EPC_W-1:0] pc,
    output reg  [ `RPK_EI_W-1:0] body
);

  `include "rpk_ecc_ucode.vh"

  always @(*) begin
    case (pc)
      // ecdsa_sign: moduli, W of p and of n
      PC_SIGN + 10'd0: body = arith(KEY, KEY_PUB, LEN_M, 11'd0, 11'd0, 11'd0, KEYV);
      PC_SIGN + 10'd1: body = setmod(`RPK_EK_P, 1'b0);
      PC_SIGN + 10'd2: body = setmod(`RPK_EK_N, 1'b1);
      PC_SIGN + 10'd3: body = ldc(RP, `RPK_EK_P);
      PC_SIGN + 10'd4: body = ldc(TW, `RPK_EK_WP);
      PC_SIGN + 10'd5: body = stm(TW, SCR_W, LEN_ONE) | after(W_KEY);
      PC_SIGN + 10'd6: body = load(1'b0, RP, ST_N);
      PC_SIGN + 10'd7: body = load(1'b1, RP, ST_N);
      PC_SIGN + 10'd8:
      body = arith(MM0, `RPK_MM_LOADW, LEN_ONE, SCR_W, 11'd0, 11'd0, 11'd0) | after(W_FX | W_FLD);
      PC_SIGN + 10'd9:
      body = arith(MM1, `RPK_MM_LOADW, LEN_ONE, SCR_W, 11'd0, 11'd0, 11'd0) | after(W_FLD);
      PC_SIGN + 10'd10: body = ldc(SWN, `RPK_EK_WN);
      PC_SIGN + 10'd11: body = stm(SWN, SCR_WN, LEN_ONE) | after(W_MMS);
      PC_SIGN + 10'd12: body = ldc(ONE, `RPK_EK_ONEP);
      PC_SIGN + 10'd13: body = ldc(RB, `RPK_EK_B_M);
      PC_SIGN + 10'd14: body = ldc(R2, `RPK_EK_R2P);
      PC_SIGN + 10'd15: body = ldc(XS, `RPK_EK_GX_M);
      PC_SIGN + 10'd16: body = ldc(YS, `RPK_EK_GY_M);
      PC_SIGN + 10'd17: body = ldc(RN, `RPK_EK_N);
      PC_SIGN + 10'd18: body = fl(FL0, SUB, ZERO, ONE, ONE) | after(W_FX);

      // range of d, dummy scalar 1 on failure
      PC_SIGN + 10'd19:
      body = arith(KEY, KEY_SEC, LEN_M, 11'd0, 11'd0, 11'd0, KEYV) | imm(`RPK_EIMM_ONE) |
          after(W_FX | W_MMS);
      PC_SIGN + 10'd20: body = ldm(RD, KEYV, LEN_M) | after(W_KEY);
      PC_SIGN + 10'd21:
      body = fl(FL0, CMP, 5'd0, RD, RN) | check(`RPK_ECHK_SCALAR, `RPK_ECOND_LT) | after(W_FX);
      PC_SIGN + 10'd22:
      body = fl(FL1, CMP, 5'd0, RD, ZERO) | check(`RPK_ECHK_SCALAR, `RPK_ECOND_NE);
      PC_SIGN + 10'd23:
      body = arith(AL0, LANE_CONST, LEN_M, 11'd0, 11'd0, 11'd0, SCR_ONE) | imm(`RPK_EIMM_ONE);
      PC_SIGN + 10'd24:
      body = arith(AL0, LANE_SEL, LEN_M, KEYV, SCR_ONE, 11'd0, SCR_D) | swap(`RPK_ESW_SCALAR) |
          after(W_LANES);

      // blinding word and z, then the m + 1 words c of the nonce
      PC_SIGN + 10'd25: body = arith(AL0, LANE_ENT, LEN_ENT, 11'd0, 11'd0, 11'd0, ENT);
      PC_SIGN + 10'd26: body = arith(AL0, LANE_ENT, LEN_ENT, 11'd0, 11'd0, 11'd0, ENT_C);

      // e = (F >> 64) 2^s + ((F mod 2^64) 2^s >> 64), s = 64, or 57 for the 66-byte field
      PC_SIGN + 10'd27: body = ldm(EH, IN0 + 11'd1, LEN_M) | after(W_AL0);
      PC_SIGN + 10'd28: body = ldm(EL, IN0, LEN_ONE);
      PC_SIGN + 10'd29: body = ldm(I1, SCR_ONE, LEN_ONE);
      PC_SIGN + 10'd30: body = loop(`RPK_ELOOP_SHIFT) | after(W_FX);
      PC_SIGN + 10'd31: body = fl(FL0, ADDI, EH, EH, EH);
      PC_SIGN + 10'd32: body = fl(FL1, ADDI, EL, EL, EL);
      PC_SIGN + 10'd33: body = ctl(`RPK_ECTL_NEXT);
      PC_SIGN + 10'd34: body = stm(EL, SCR_T, LEN_M) | after(W_FL1);
      PC_SIGN + 10'd35: body = ldm(ET, SCR_T + 11'd1, LEN_ONE);
      PC_SIGN + 10'd36: body = fl(FL0, ADDI, EV, EH, ET) | after(W_FX);
      PC_SIGN + 10'd37: body = fl(FL0, SUB, EV, EV, RN) | MODN;
      PC_SIGN + 10'd38: body = fl(FL1, SUBI, NM1, RN, I1);
      PC_SIGN + 10'd39: body = stm(EV, SCR_E, LEN_M) | after(W_LANES);
      PC_SIGN + 10'd40: body = stm(NM1, SCR_NM1, LEN_M);

      // c mod (n - 1): fold the top word back with F = 2^(64m) mod (n - 1) until c fits m
      // words, take q (n - 1) off for q = floor(c / 2^b) with b the length of n - 1, found as
      // the top word of c 2^s, then one subtraction of n - 1 where it fits. The first fold
      // copies c out of ENT, which keeps the words as drawn.
      PC_SIGN + 10'd41: body = ldc(FC, `RPK_EK_FOLD) | length(LEN_K);
      PC_SIGN + 10'd42: body = fl(FL1, SUBI, NG, ZERO, NM1);
      PC_SIGN + 10'd43:
      body = arith(AL0, LANE_CONST, LEN_M, 11'd0, 11'd0, 11'd0, SCR_ACC) | after(W_FX);
      PC_SIGN + 10'd44: body = stm(FC, SCR_CW, LEN_ENT) | after(W_AL0);
      PC_SIGN + 10'd45: body = stm(NG, SCR_NEG, LEN_M) | after(W_FL1);
      PC_SIGN + 10'd46:
      body = arith(CONST, WMAC, LEN_M, SCR_CW, ENT_C, ENT_C, SCR_KN) | offset(`RPK_EOFF_TOP) |
          after(W_FX);
      PC_SIGN + 10'd47: body = loop(`RPK_ELOOP_FOLD);
      PC_SIGN + 10'd48:
      body = arith(CONST, WMAC, LEN_M, SCR_CW, SCR_KN, SCR_KN, SCR_KN) | offset(`RPK_EOFF_TOP);
      PC_SIGN + 10'd49: body = ctl(`RPK_ECTL_NEXT);
      PC_SIGN + 10'd50:
      body = arith(CONST, WMAC, LEN_M, SCR_KN, SCR_ACC, SCR_CW, SCR_T) | offset(`RPK_EOFF_TOP);
      PC_SIGN + 10'd51:
      body = arith(CONST, WMAC, LEN_M, SCR_NEG, SCR_KN, SCR_T, SCR_KN) | offset(`RPK_EOFF_TOP);
      PC_SIGN + 10'd52:
      body = arith(AL0, LANE_MODADD, LEN_M, SCR_KN, SCR_ACC, SCR_NM1, SCR_T) | after(W_CONST);

      // k = (c mod (n - 1)) + 1, then k' = k + r n twice, compared before the ladder
      PC_SIGN + 10'd53: body = ldm(KK, SCR_T, LEN_M) | after(W_AL0);
      PC_SIGN + 10'd54: body = fl(FL0, ADDI, KK, KK, I1) | after(W_FX);
      PC_SIGN + 10'd55: body = stm(KK, SCR_KN, LEN_M) | after(W_FL0);
      PC_SIGN + 10'd56: body = ldm(RZ, ENT_Z, LEN_M);
      PC_SIGN + 10'd57: body = ldc(BL, `RPK_EK_BLIND) | length(LEN_BLIND);
      PC_SIGN + 10'd58: body = stm(BL, SCR_BLIND, LEN_BLIND);
      PC_SIGN + 10'd59:
      body = arith(CONST, WMAC, LEN_BLIND, SCR_BLIND, SCR_KN, ENT, SCR_K) | after(W_FX);
      PC_SIGN + 10'd60: body = arith(CONST, WMAC, LEN_BLIND, SCR_BLIND, SCR_KN, ENT, SCR_K2);
      PC_SIGN + 10'd61: body = ldm(KF1, SCR_K, LEN_BLINDED) | after(W_CONST);
      PC_SIGN + 10'd62: body = ldm(KF2, SCR_K2, LEN_BLINDED);
      PC_SIGN + 10'd63:
      body = fl(FL0, CMP, 5'd0, KF1, KF2) | length(LEN_BLINDED) |
          check(`RPK_ECHK_NONE, `RPK_ECOND_SAME) | after(W_FX);

      // k G by the ladder of ecdh, up to its inversion
      PC_SIGN + 10'd64: body = call(PC_ECDH + 10'd45, PC_ECDH + 10'd62);
      PC_SIGN + 10'd65: body = call(PC_ECDH + 10'd68, PC_ECDH + 10'd178) | after(W_MM1 | W_LANES);
      PC_SIGN + 10'd66: body = call(PC_ECDH + 10'd63, PC_ECDH + 10'd185);

      // n and its W into multiplier 1, k in the montgomery domain of n
      PC_SIGN + 10'd67: body = ldc(RN, `RPK_EK_N) | after(W_AL1);
      PC_SIGN + 10'd68: body = ldc(R2N, `RPK_EK_R2N);
      PC_SIGN + 10'd69: body = ldm(KN, SCR_KN, LEN_M);
      PC_SIGN + 10'd70: body = load(1'b1, RN, ST_N) | after(W_MM1 | W_FX);
      PC_SIGN + 10'd71:
      body = arith(MM1, `RPK_MM_LOADW, LEN_ONE, SCR_WN, 11'd0, 11'd0, 11'd0) | after(W_FLD);
      PC_SIGN + 10'd72: body = load(1'b1, KN, ST_XA) | after(W_MM1);
      PC_SIGN + 10'd73: body = load(1'b1, R2N, ST_YA);
      PC_SIGN + 10'd74: body = mul(MM1, NX, 5'd0, CAP_A) | after(W_MM1 | W_FLD);

      // Z0^(p-2) on multiplier 0 beside k^(n-2) on multiplier 1, each by its chain. The table
      // loads wait five cycles after the later product's issue, which the two empty words
      // give. The file takes one result stream at a time, so multiplier 1 issues six cycles
      // after multiplier 0, past the longest stream of a table capture.
      PC_SIGN + 10'd75: body = load(1'b0, Z0, ST_ALL) | after(W_FL0 | W_MM0);
      PC_SIGN + 10'd76: body = load(1'b1, NX, ST_ALL) | chains(`RPK_ECHAIN_PN) | after(W_MM1);
      PC_SIGN + 10'd77: body = ctl(`RPK_ECTL_NONE);
      PC_SIGN + 10'd78: body = ctl(`RPK_ECTL_NONE);
      PC_SIGN + 10'd79: body = load(1'b0, 5'd0, ST_Y) | skip(`RPK_ESKIP_PCHAIN);
      PC_SIGN + 10'd80: body = load(1'b1, 5'd0, ST_Y) | xskip(`RPK_EXSKIP_NCHAIN);
      PC_SIGN + 10'd81:
      body = mul(MM0, 5'd0, 5'd0, 2'b00) | skip(`RPK_ESKIP_PCHAIN) | after(W_MM0 | W_FLD);
      PC_SIGN + 10'd82: body = ctl(`RPK_ECTL_NONE);
      PC_SIGN + 10'd83: body = ctl(`RPK_ECTL_NONE);
      PC_SIGN + 10'd84: body = ctl(`RPK_ECTL_NONE);
      PC_SIGN + 10'd85: body = ctl(`RPK_ECTL_NONE);
      PC_SIGN + 10'd86: body = ctl(`RPK_ECTL_NONE);
      PC_SIGN + 10'd87:
      body = mul(MM1, 5'd0, 5'd0, 2'b00) | xskip(`RPK_EXSKIP_NCHAIN) | after(W_MM1);
      PC_SIGN + 10'd88: body = ctl(`RPK_ECTL_NEXT);

      // the n table took the registers of n and R^2 mod n
      PC_SIGN + 10'd89: body = ldc(RN, `RPK_EK_N);
      PC_SIGN + 10'd90: body = ldc(R2N, `RPK_EK_R2N);

      // affine x and the on-curve check of k G by the code of ecdh
      PC_SIGN + 10'd91: body = call(PC_ECDH + 10'd191, PC_ECDH + 10'd204);

      // x of k G out of the montgomery domain again on multiplier 0, for a second r
      PC_SIGN + 10'd92: body = load(1'b0, XA, ST_XA) | after(W_MM0);
      PC_SIGN + 10'd93: body = mul(MM0, XR2, 5'd0, CAP_A) | yone(2'b01) | after(W_MM0 | W_FLD);

      // the on-curve check again, on the x that both r were formed from
      PC_SIGN + 10'd94: body = load(1'b0, XA, ST_A) | after(W_MM0);
      PC_SIGN + 10'd95: body = load(1'b0, YA, ST_B);
      PC_SIGN + 10'd96: body = call(PC_ECDH + 10'd194, PC_ECDH + 10'd202) | after(W_FLD);

      // r = x mod n into RES, with x below p < 2n
      PC_SIGN + 10'd97: body = fl(FL0, SUB, SR, XO, RN) | MODN;
      PC_SIGN + 10'd98: body = fl(FL0, CMP, 5'd0, SR, ZERO) | check(`RPK_ECHK_POINT, `RPK_ECOND_NE);
      PC_SIGN + 10'd99: body = stm(SR, RES, LEN_M) | after(W_FL0);
      PC_SIGN + 10'd100: body = ldm(SD, SCR_D, LEN_M);
      PC_SIGN + 10'd101: body = ldm(SE, SCR_E, LEN_M);
      PC_SIGN + 10'd102: body = ldc(ONN, `RPK_EK_ONEN);
      PC_SIGN + 10'd103: body = ldc(RNX, `RPK_EK_N);

      // k^-1 R and r R, then r d, then s = k^-1 (e + r d). The file's result port takes
      // one stream at a time, so the first product waits for multiplier 0.
      PC_SIGN + 10'd104: body = load(1'b1, ONN, ST_YA) | after(W_FX | W_MM1);
      PC_SIGN + 10'd105: body = load(1'b1, SR, ST_XB);
      PC_SIGN + 10'd106: body = load(1'b1, R2N, ST_YB);
      PC_SIGN + 10'd107: body = mul(MM1, KIM, RM, CAP_AB) | after(W_MM1 | W_FLD | W_MM0);
      PC_SIGN + 10'd108: body = fl(FL1, SUB, RR2, XR2, RNX) | MODN;
      PC_SIGN + 10'd109: body = load(1'b1, SD, ST_YB) | after(W_MM1);
      PC_SIGN + 10'd110: body = mul(MM1, 5'd0, RDP, 2'b10) | after(W_MM1 | W_FLD);
      PC_SIGN + 10'd111: body = fl(FL0, ADD, WS, RDP, SE) | MODN | after(W_MM1);
      PC_SIGN + 10'd112: body = load(1'b1, KIM, ST_XA);
      PC_SIGN + 10'd113: body = load(1'b1, WS, ST_YA) | after(W_FL0);
      PC_SIGN + 10'd114: body = mul(MM1, SG, 5'd0, CAP_A) | after(W_MM1 | W_FLD);
      PC_SIGN + 10'd115:
      body = fl(FL0, CMP, 5'd0, SG, ZERO) | check(`RPK_ECHK_POINT, `RPK_ECOND_NE) | after(W_MM1);
      PC_SIGN + 10'd116: body = stm(SG, RES_S, LEN_M);

      // s k = e + r d with k, d, e, r and s read again from memory, and the second r
      // against the r read back
      PC_SIGN + 10'd117: body = ldm(K2, SCR_KN, LEN_M);
      PC_SIGN + 10'd118: body = ldm(D2, SCR_D, LEN_M);
      PC_SIGN + 10'd119: body = ldm(E2, SCR_E, LEN_M);
      PC_SIGN + 10'd120: body = ldm(R2R, RES, LEN_M);
      PC_SIGN + 10'd121: body = ldm(S2R, RES_S, LEN_M);
      PC_SIGN + 10'd122: body = load(1'b1, S2R, ST_XA) | after(W_FX);
      PC_SIGN + 10'd123: body = load(1'b1, K2, ST_YA);
      PC_SIGN + 10'd124: body = load(1'b1, R2R, ST_XB);
      PC_SIGN + 10'd125: body = load(1'b1, D2, ST_YB);
      PC_SIGN + 10'd126: body = mul(MM1, LHS, RDC, CAP_AB) | after(W_MM1 | W_FLD);
      PC_SIGN + 10'd127:
      body = fl(FL1, CMP, 5'd0, RR2, R2R) | check(`RPK_ECHK_RESULT, `RPK_ECOND_EQ);
      PC_SIGN + 10'd128: body = load(1'b1, E2, ST_XA) | after(W_MM1);
      PC_SIGN + 10'd129: body = mul(MM1, E2R, 5'd0, CAP_A) | yone(2'b01) | after(W_MM1 | W_FLD);
      PC_SIGN + 10'd130: body = fl(FL0, ADD, CHK, RDC, E2R) | MODN | after(W_MM1);
      PC_SIGN + 10'd131:
      body = fl(FL0, CMP, 5'd0, LHS, CHK) | check(`RPK_ECHK_RESULT, `RPK_ECOND_EQ);
      PC_SIGN + 10'd132: body = ctl(`RPK_ECTL_END) | after(W_ALL);
      default: body = {W{1'b0}};
    endcase
  end

endmodule
