`include "rpk_defs.vh"

module rpk_ecc_ucode_x25519 (
    input  wire [`RPK_EPC_W-1:0] pc,
    output reg  [ `RPK_EI_W-1:0] body
);

  `include "rpk_ecc_ucode.vh"

  always @(*) begin
    case (pc)
      // x25519: key, moduli and W
      PC_X25519 + 9'd0: body = arith(KEY, KEY_PUB, LEN_M, 11'd0, 11'd0, 11'd0, KEYV);
      PC_X25519 + 9'd1: body = setmod(`RPK_EK_P, 1'b0);
      PC_X25519 + 9'd2: body = ldc(RP, `RPK_EK_P);
      PC_X25519 + 9'd3: body = ldc(TW, `RPK_EK_WP);
      PC_X25519 + 9'd4: body = stm(TW, SCR_W, LEN_ONE) | after(W_KEY);
      PC_X25519 + 9'd5: body = load(1'b0, RP, ST_N);
      PC_X25519 + 9'd6: body = load(1'b1, RP, ST_N);
      PC_X25519 + 9'd7:
      body = arith(MM0, `RPK_MM_LOADW, LEN_ONE, SCR_W, 11'd0, 11'd0, 11'd0) | after(W_FX | W_FLD);
      PC_X25519 + 9'd8:
      body = arith(MM1, `RPK_MM_LOADW, LEN_ONE, SCR_W, 11'd0, 11'd0, 11'd0) | after(W_FLD);
      PC_X25519 + 9'd9:
      body = arith(KEY, KEY_SEC, LEN_M, 11'd0, 11'd0, 11'd0, KEYV) | imm(`RPK_EIMM_ONE) |
          after(W_MMS);

      // clamp bits of k and bit 255 of u, then both values
      PC_X25519 + 9'd10:
      body = arith(AL1, LANE_PROBE, LEN_M, KEYV, 11'd0, 11'd0, 11'd0) | probe(`RPK_EPCAP_KEY) |
          after(W_KEY);
      PC_X25519 + 9'd11:
      body = arith(AL1, LANE_PROBE, LEN_M, IN0, 11'd0, 11'd0, 11'd0) | probe(`RPK_EPCAP_U);
      PC_X25519 + 9'd12: body = ldm(RU, IN0, LEN_M) | after(W_AL1);
      PC_X25519 + 9'd13: body = ldm(RK, KEYV, LEN_M);
      PC_X25519 + 9'd14: body = ldc(ONE, `RPK_EK_ONEP);
      PC_X25519 + 9'd15: body = ldc(R2, `RPK_EK_R2P);
      PC_X25519 + 9'd16: body = ldc(RB, `RPK_EK_B_M);
      PC_X25519 + 9'd17: body = ldc(PM2, `RPK_EK_PM2);
      PC_X25519 + 9'd18: body = ldc(NINE, `RPK_EK_GX);

      // small integers from p, p - 2 and 9, then 2^255 = p + 19, and 2^254 = 19 19 / R mod p
      PC_X25519 + 9'd19: body = fl(FL0, SUBI, C2, RP, PM2) | after(W_FX);
      PC_X25519 + 9'd20: body = fl(FL0, ADDI, C4, C2, C2);
      PC_X25519 + 9'd21: body = fl(FL0, ADDI, C8, C4, C4);
      PC_X25519 + 9'd22: body = fl(FL0, SUBI, C1, NINE, C8);
      PC_X25519 + 9'd23: body = fl(FL1, ADDI, C19, C8, C8) | after(W_FL0);
      PC_X25519 + 9'd24: body = fl(FL1, ADDI, C19, C19, C2);
      PC_X25519 + 9'd25: body = fl(FL1, ADDI, C19, C19, C1);
      PC_X25519 + 9'd26: body = fl(FL1, ADDI, T255, RP, C19);
      PC_X25519 + 9'd27: body = fl(FL0, SUB, ZERO, ONE, ONE);
      PC_X25519 + 9'd28: body = load(1'b0, C19, ST_ALL) | after(W_FL1 | W_MM0);
      PC_X25519 + 9'd29: body = mul(MM0, T254, 5'd0, CAP_A) | after(W_MM0 | W_FLD);

      // k - k[2:0] - k[255] 2^255 - k[254] 2^254 + 2^254, each bit by a select
      PC_X25519 + 9'd30: body = fl(FL0, SEL, PICK, ZERO, C1) | kbit(`RPK_EKB_0) | after(W_FL0);
      PC_X25519 + 9'd31: body = fl(FL0, SUBI, KC, RK, PICK);
      PC_X25519 + 9'd32: body = fl(FL0, SEL, PICK, ZERO, C2) | kbit(`RPK_EKB_1);
      PC_X25519 + 9'd33: body = fl(FL0, SUBI, KC, KC, PICK);
      PC_X25519 + 9'd34: body = fl(FL0, SEL, PICK, ZERO, C4) | kbit(`RPK_EKB_2);
      PC_X25519 + 9'd35: body = fl(FL0, SUBI, KC, KC, PICK);
      PC_X25519 + 9'd36: body = fl(FL0, SEL, PICK, ZERO, T255) | kbit(`RPK_EKB_255);
      PC_X25519 + 9'd37: body = fl(FL0, SUBI, KC, KC, PICK);
      PC_X25519 + 9'd38: body = fl(FL0, SEL, PICK, T254, ZERO) | kbit(`RPK_EKB_254) | after(W_MM0);
      PC_X25519 + 9'd39: body = fl(FL0, ADDI, KC, KC, PICK);
      PC_X25519 + 9'd40: body = stm(KC, SCR_D, LEN_BLIND) | after(W_FL0);

      // u R mod p and 19 R mod p; an input bit 255 is taken off as 2^255 = 19 mod p
      PC_X25519 + 9'd41: body = load(1'b0, RU, ST_XA);
      PC_X25519 + 9'd42: body = load(1'b0, C19, ST_XB);
      PC_X25519 + 9'd43: body = load(1'b0, R2, ST_Y);
      PC_X25519 + 9'd44: body = mul(MM0, UM0, C19M, CAP_AB) | after(W_MM0 | W_FLD);
      PC_X25519 + 9'd45: body = fl(FL0, SEL, PICK, ZERO, C19M) | swap(`RPK_ESW_UBIT) | after(W_MM0);
      PC_X25519 + 9'd46: body = fl(FL0, SUB, UM, UM0, PICK);

      // blinded scalar k' = k + r 8 l l', random z
      PC_X25519 + 9'd47:
      body = arith(AL0, LANE_ENT, LEN_ENT, 11'd0, 11'd0, 11'd0, ENT) | after(W_FX);
      PC_X25519 + 9'd48: body = ldm(RZ, ENT_Z, LEN_M) | after(W_AL0);
      PC_X25519 + 9'd49: body = ldc(BL, `RPK_EK_BLIND) | length(LEN_BLIND);
      PC_X25519 + 9'd50: body = stm(BL, SCR_BLIND, LEN_BLIND);
      PC_X25519 + 9'd51: body = call(PC_X25519 + 10'd164, PC_X25519 + 10'd169) | after(W_FX);

      // R0 = P = (u z : z) beside the fixed-length scalar, A R mod p = (4 a24 + 2) R mod p
      // for the check, then R0 = 2P and R1 = P by one pass of the step body
      PC_X25519 + 9'd52: body = load(1'b1, RZ, ST_X) | after(W_MM1);
      PC_X25519 + 9'd53: body = load(1'b1, R2, ST_Y);
      PC_X25519 + 9'd54: body = mul(MM1, Z0, 5'd0, CAP_A) | after(W_MM1 | W_FLD);
      PC_X25519 + 9'd55: body = ldm(KB, SCR_K, LEN_BLINDED) | after(W_CONST);
      PC_X25519 + 9'd56: body = ldc(PAD, `RPK_EK_PAD) | length(LEN_BLIND);
      PC_X25519 + 9'd57: body = fl(FL1, ADDI, KB, KB, PAD) | length(LEN_K) | after(W_FX);
      PC_X25519 + 9'd58: body = load(1'b1, UM, ST_Y) | after(W_MM1 | W_FL0);
      PC_X25519 + 9'd59: body = mul(MM1, X0, 5'd0, CAP_A) | after(W_MM1 | W_FLD);
      PC_X25519 + 9'd60: body = stm(KB, SCR_K, LEN_K) | after(W_FL1);
      PC_X25519 + 9'd61: body = fl(FL0, COPY, X1, Z0, 5'd0);
      PC_X25519 + 9'd62: body = fl(FL0, COPY, Z1, ZERO, 5'd0);
      PC_X25519 + 9'd63: body = fl(FL0, ADD, AM, RB, RB);
      PC_X25519 + 9'd64: body = fl(FL0, ADD, AM, AM, AM);
      PC_X25519 + 9'd65: body = fl(FL0, ADD, AM, AM, ONE);
      PC_X25519 + 9'd66: body = fl(FL0, ADD, AM, AM, ONE);
      PC_X25519 + 9'd67:
      body = arith(AL1, LANE_PROBE, LEN_ONE, SCR_K, 11'd0, 11'd0, 11'd0) | offset(`RPK_EOFF_TOP) |
          probe(`RPK_EPCAP_NEXT) | after(W_FX);
      PC_X25519 + 9'd68:
      body = call(PC_X25519 + 10'd74, PC_X25519 + 10'd102) | after(W_MM1 | W_LANES);
      PC_X25519 + 9'd69: body = ctl(`RPK_ECTL_LADDER) | after(W_AL1 | W_MMS | W_LANES);

      // ladder step
      PC_X25519 + 9'd70: body = fl(FL0, CSWAP, 5'd0, X0, X1) | swap(`RPK_ESW_LADDER);
      PC_X25519 + 9'd71: body = fl(FL1, CSWAP, 5'd0, Z0, Z1) | swap(`RPK_ESW_LADDER) | SHIFT;
      PC_X25519 + 9'd72:
      body = arith(AL1, LANE_PROBE, LEN_ONE, SCR_K, 11'd0, 11'd0, 11'd0) | offset(`RPK_EOFF_NEXT) |
          skip(`RPK_ESKIP_PREF) | probe(`RPK_EPCAP_NEXT);
      PC_X25519 + 9'd73:
      body = arith(AL1, LANE_PROBE, LEN_ONE, SCR_K, 11'd0, 11'd0, 11'd0) | offset(`RPK_EOFF_PREV) |
          skip(`RPK_ESKIP_CMP) | probe(`RPK_EPCAP_CMP);
      PC_X25519 + 9'd74: body = fl(FL0, ADD, VA, X0, Z0) | after(W_FL1);
      PC_X25519 + 9'd75: body = fl(FL1, SUB, VB, X0, Z0);
      PC_X25519 + 9'd76: body = fl(FL0, ADD, VC, X1, Z1);
      PC_X25519 + 9'd77: body = fl(FL1, SUB, VD, X1, Z1);

      // AA, BB and DA, CB
      PC_X25519 + 9'd78: body = load(1'b0, VA, ST_A) | after(W_FL0 | W_MM0);
      PC_X25519 + 9'd79: body = load(1'b0, VB, ST_B) | after(W_FL1);
      PC_X25519 + 9'd80: body = mul(MM0, AA, BB, CAP_AB) | after(W_MM0 | W_FLD);
      PC_X25519 + 9'd81: body = load(1'b1, VD, ST_XA) | after(W_MM1);
      PC_X25519 + 9'd82: body = load(1'b1, VA, ST_YA);
      PC_X25519 + 9'd83: body = load(1'b1, VC, ST_XB);
      PC_X25519 + 9'd84: body = load(1'b1, VB, ST_YB);
      PC_X25519 + 9'd85: body = mul(MM1, DA, CB, CAP_AB) | after(W_MM1 | W_FLD);

      // x_2 = AA BB and a24 E
      PC_X25519 + 9'd86: body = fl(FL0, SUB, EE, AA, BB) | after(W_MM0);
      PC_X25519 + 9'd87: body = load(1'b0, BB, ST_YA);
      PC_X25519 + 9'd88: body = load(1'b0, RB, ST_XB);
      PC_X25519 + 9'd89: body = load(1'b0, EE, ST_YB) | after(W_FL0);
      PC_X25519 + 9'd90: body = mul(MM0, X0, AE, CAP_AB) | after(W_MM0 | W_FLD);

      // x_3 = (DA + CB)^2 and (DA - CB)^2
      PC_X25519 + 9'd91: body = fl(FL0, ADD, SS, DA, CB) | after(W_MM1);
      PC_X25519 + 9'd92: body = fl(FL1, SUB, DF, DA, CB);
      PC_X25519 + 9'd93: body = load(1'b1, SS, ST_A) | after(W_FL0);
      PC_X25519 + 9'd94: body = load(1'b1, DF, ST_B) | after(W_FL1);
      PC_X25519 + 9'd95: body = mul(MM1, X1, DF2, CAP_AB) | after(W_MM1 | W_FLD);

      // z_2 = E (AA + a24 E) and z_3 = u (DA - CB)^2
      PC_X25519 + 9'd96:  body = fl(FL0, ADD, VV, AA, AE) | after(W_MM0);
      PC_X25519 + 9'd97:  body = load(1'b0, EE, ST_XA);
      PC_X25519 + 9'd98:  body = load(1'b0, UM, ST_XB);
      PC_X25519 + 9'd99:  body = load(1'b0, VV, ST_YA) | after(W_FL0);
      PC_X25519 + 9'd100: body = load(1'b0, DF2, ST_YB) | after(W_MM1);
      PC_X25519 + 9'd101: body = mul(MM0, Z0, Z1, CAP_AB) | after(W_MM0 | W_FLD);
      PC_X25519 + 9'd102: body = ctl(`RPK_ECTL_NEXT) | after(W_MMS);

      // last swap and second read of the low scalar word
      PC_X25519 + 9'd103: body = fl(FL0, CSWAP, 5'd0, X0, X1) | swap(`RPK_ESW_LADDER);
      PC_X25519 + 9'd104: body = fl(FL1, CSWAP, 5'd0, Z0, Z1) | swap(`RPK_ESW_LADDER) | SHIFT;
      PC_X25519 + 9'd105:
      body = arith(AL1, LANE_PROBE, LEN_ONE, SCR_K, 11'd0, 11'd0, 11'd0) | probe(`RPK_EPCAP_CMP);

      // X0 and Z0 are copied before the relation reads them, so that an upset of
      // either after that read still differs from the copy in the checks of x
      PC_X25519 + 9'd106: body = fl(FL0, COPY, XC, X0, 5'd0);
      PC_X25519 + 9'd107: body = fl(FL1, COPY, ZC, Z0, 5'd0);

      // X0 Z1, X1 Z0 and X0 X1, Z0 Z1
      PC_X25519 + 9'd108: body = load(1'b0, X0, ST_XA) | after(W_LANES);
      PC_X25519 + 9'd109: body = load(1'b0, Z1, ST_YA);
      PC_X25519 + 9'd110: body = load(1'b0, X1, ST_XB);
      PC_X25519 + 9'd111: body = load(1'b0, Z0, ST_YB);
      PC_X25519 + 9'd112: body = mul(MM0, T1, T2, CAP_AB) | after(W_MM0 | W_FLD);
      PC_X25519 + 9'd113: body = load(1'b1, X0, ST_XA);
      PC_X25519 + 9'd114: body = load(1'b1, X1, ST_YA);
      PC_X25519 + 9'd115: body = load(1'b1, Z0, ST_XB);
      PC_X25519 + 9'd116: body = load(1'b1, Z1, ST_YB);
      PC_X25519 + 9'd117: body = mul(MM1, T3, T4, CAP_AB) | after(W_MM1 | W_FLD);

      // (X0 Z1 - X1 Z0)^2, (X0 X1 - Z0 Z1)^2 and (X0 X1 + Z0 Z1)(X0 Z1 + X1 Z0), X0 X1 Z0 Z1
      PC_X25519 + 9'd118: body = fl(FL0, SUB, RA, T1, T2) | after(W_MM0);
      PC_X25519 + 9'd119: body = fl(FL1, ADD, RS, T1, T2);
      PC_X25519 + 9'd120: body = fl(FL0, ADD, RC, T3, T4) | after(W_MM1);
      PC_X25519 + 9'd121: body = fl(FL1, SUB, RD2, T3, T4);
      PC_X25519 + 9'd122: body = load(1'b0, RA, ST_A) | after(W_LANES);
      PC_X25519 + 9'd123: body = load(1'b0, RD2, ST_B);
      PC_X25519 + 9'd124: body = mul(MM0, Q1, Q2, CAP_AB) | after(W_MM0 | W_FLD);
      PC_X25519 + 9'd125: body = load(1'b1, RC, ST_XA);
      PC_X25519 + 9'd126: body = load(1'b1, RS, ST_YA);
      PC_X25519 + 9'd127: body = load(1'b1, T3, ST_XB);
      PC_X25519 + 9'd128: body = load(1'b1, T4, ST_YB);
      PC_X25519 + 9'd129: body = mul(MM1, Q3, Q4, CAP_AB) | after(W_MM1 | W_FLD);

      // u^2 and A X0 X1 Z0 Z1, then u^2 (X0 Z1 - X1 Z0)^2 and the middle term times u
      PC_X25519 + 9'd130: body = load(1'b1, UM, ST_A) | after(W_MM1);
      PC_X25519 + 9'd131: body = load(1'b1, AM, ST_YB);
      PC_X25519 + 9'd132: body = mul(MM1, Q5, Q6, CAP_AB) | after(W_MM1 | W_FLD);
      PC_X25519 + 9'd133: body = fl(FL0, ADD, QS, Q3, Q6) | after(W_MM1);
      PC_X25519 + 9'd134: body = fl(FL0, ADD, QS, QS, Q6);
      PC_X25519 + 9'd135: body = load(1'b0, Q5, ST_YA) | after(W_MM0);
      PC_X25519 + 9'd136: body = load(1'b0, UM, ST_YB);
      PC_X25519 + 9'd137: body = load(1'b0, QS, ST_XB) | after(W_FL0);
      PC_X25519 + 9'd138: body = mul(MM0, TU, TR, CAP_AB) | after(W_MM0 | W_FLD);
      PC_X25519 + 9'd139: body = fl(FL0, SUB, REL, TU, TR) | after(W_MM0);
      PC_X25519 + 9'd140: body = fl(FL0, SUB, REL, REL, TR);
      PC_X25519 + 9'd141: body = fl(FL0, ADD, REL, REL, Q2);
      PC_X25519 + 9'd142:
      body = fl(FL0, CMP, 5'd0, REL, ZERO) | check(`RPK_ECHK_RESULT, `RPK_ECOND_EQ);

      // Z0^(p-2) by the p chain, with its table loads five cycles after each product's issue
      PC_X25519 + 9'd143: body = load(1'b0, Z0, ST_ALL) | chains(`RPK_ECHAIN_P) | after(W_MM0);
      PC_X25519 + 9'd144: body = ctl(`RPK_ECTL_NONE);
      PC_X25519 + 9'd145: body = ctl(`RPK_ECTL_NONE);
      PC_X25519 + 9'd146: body = load(1'b0, 5'd0, ST_Y) | skip(`RPK_ESKIP_PCHAIN);
      PC_X25519 + 9'd147:
      body = mul(MM0, 5'd0, 5'd0, 2'b00) | skip(`RPK_ESKIP_PCHAIN) | after(W_MM0 | W_FLD);
      PC_X25519 + 9'd148: body = ctl(`RPK_ECTL_NEXT);

      // x = X0 / Z0 out of the montgomery domain, checked on MM1 as x Z0 = X0 and
      // x / R against the stored words read back, never zero
      PC_X25519 + 9'd149: body = load(1'b0, X0, ST_YA) | after(W_MM0);
      PC_X25519 + 9'd150: body = mul(MM0, XA, 5'd0, CAP_A) | after(W_MM0 | W_FLD);
      PC_X25519 + 9'd151: body = load(1'b0, XA, ST_XA) | after(W_MM0);
      PC_X25519 + 9'd152: body = mul(MM0, XO, 5'd0, CAP_A) | yone(2'b01) | after(W_MM0 | W_FLD);
      PC_X25519 + 9'd153: body = load(1'b1, XA, ST_XA);
      PC_X25519 + 9'd154: body = load(1'b1, XA, ST_XB);
      PC_X25519 + 9'd155: body = load(1'b1, ZC, ST_YA);
      PC_X25519 + 9'd156: body = load(1'b1, ZC, ST_YB);
      PC_X25519 + 9'd157: body = mul(MM1, CX, CO, CAP_AB) | yone(2'b10) | after(W_MM1 | W_FLD);
      PC_X25519 + 9'd158:
      body = fl(FL0, CMP, 5'd0, XO, ZERO) | check(`RPK_ECHK_RESULT, `RPK_ECOND_NE) |
          after(W_MM0 | W_FL0);
      PC_X25519 + 9'd159: body = stm(XO, RES, LEN_M);
      PC_X25519 + 9'd160: body = ldm(XB, RES, LEN_M);
      PC_X25519 + 9'd161:
      body = fl(FL0, CMP, 5'd0, CX, XC) | check(`RPK_ECHK_RESULT, `RPK_ECOND_EQ) | after(W_MM1);
      PC_X25519 + 9'd162:
      body = fl(FL0, CMP, 5'd0, CO, XB) | check(`RPK_ECHK_RESULT, `RPK_ECOND_EQ) | after(W_FX);
      PC_X25519 + 9'd163: body = ctl(`RPK_ECTL_END) | after(W_ALL);

      // k' = k + r 8 l l' twice, compared before the ladder
      PC_X25519 + 9'd164: body = arith(CONST, WMAC, LEN_BLIND, SCR_BLIND, SCR_D, ENT, SCR_K);
      PC_X25519 + 9'd165: body = arith(CONST, WMAC, LEN_BLIND, SCR_BLIND, SCR_D, ENT, SCR_K2);
      PC_X25519 + 9'd166: body = ldm(KF1, SCR_K, LEN_BLINDED) | after(W_CONST);
      PC_X25519 + 9'd167: body = ldm(KF2, SCR_K2, LEN_BLINDED);
      PC_X25519 + 9'd168:
      body = fl(FL0, CMP, 5'd0, KF1, KF2) | length(LEN_BLINDED) |
          check(`RPK_ECHK_NONE, `RPK_ECOND_SAME) | after(W_FX);
      default: body = {W{1'b0}};
    endcase
  end

endmodule
