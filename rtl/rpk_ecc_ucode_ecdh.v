`include "rpk_defs.vh"

module rpk_ecc_ucode_ecdh (
    input  wire [`RPK_EPC_W-1:0] pc,
    output reg  [ `RPK_EI_W-1:0] body
);

  `include "rpk_ecc_ucode.vh"

  always @(*) begin
    case (pc)
      // ecdh: key check, moduli and W
      PC_ECDH + 9'd0: body = arith(KEY, KEY_PUB, LEN_M, 11'd0, 11'd0, 11'd0, KEYV);
      PC_ECDH + 9'd1: body = setmod(`RPK_EK_P, 1'b0);
      PC_ECDH + 9'd2: body = ldc(RP, `RPK_EK_P);
      PC_ECDH + 9'd3: body = ldc(TW, `RPK_EK_WP);
      PC_ECDH + 9'd4: body = stm(TW, SCR_W, LEN_ONE) | after(W_KEY);
      PC_ECDH + 9'd5: body = load(1'b0, RP, ST_N);
      PC_ECDH + 9'd6: body = load(1'b1, RP, ST_N);
      PC_ECDH + 9'd7:
      body = arith(MM0, `RPK_MM_LOADW, LEN_ONE, SCR_W, 11'd0, 11'd0, 11'd0) | after(W_FX | W_FLD);
      PC_ECDH + 9'd8:
      body = arith(MM1, `RPK_MM_LOADW, LEN_ONE, SCR_W, 11'd0, 11'd0, 11'd0) | after(W_FLD);

      // peer point, range checks
      PC_ECDH + 9'd9:  body = ldm(QX, IN0, LEN_M) | after(W_MMS);
      PC_ECDH + 9'd10: body = ldm(QY, IN0_Y, LEN_M);
      PC_ECDH + 9'd11: body = ldc(ONE, `RPK_EK_ONEP);
      PC_ECDH + 9'd12: body = ldc(RB, `RPK_EK_B_M);
      PC_ECDH + 9'd13: body = ldc(R2, `RPK_EK_R2P);
      PC_ECDH + 9'd14: body = fl(FL0, CMP, 5'd0, QX, RP) | check(`RPK_ECHK_POINT, `RPK_ECOND_LT);
      PC_ECDH + 9'd15: body = fl(FL1, CMP, 5'd0, QY, RP) | check(`RPK_ECHK_POINT, `RPK_ECOND_LT);
      PC_ECDH + 9'd16: body = fl(FL0, SUB, ZERO, ONE, ONE);

      // montgomery domain, on-curve check
      PC_ECDH + 9'd17: body = load(1'b0, QX, ST_XA) | after(W_MM0);
      PC_ECDH + 9'd18: body = load(1'b0, QY, ST_XB);
      PC_ECDH + 9'd19: body = load(1'b0, R2, ST_Y) | after(W_FX);
      PC_ECDH + 9'd20: body = mul(MM0, XM, YM, CAP_AB) | after(W_FLD);
      PC_ECDH + 9'd21: body = ldc(GXM, `RPK_EK_GX_M);
      PC_ECDH + 9'd22: body = ldc(GYM, `RPK_EK_GY_M);
      PC_ECDH + 9'd23: body = mul(MM0, XX, YY, CAP_AB);
      PC_ECDH + 9'd24: body = fl(FL0, ADD, LIN, XM, XM);
      PC_ECDH + 9'd25: body = fl(FL0, ADD, LIN, LIN, XM);
      PC_ECDH + 9'd26: body = fl(FL0, SUB, LIN, RB, LIN);
      PC_ECDH + 9'd27: body = load(1'b0, XM, ST_YA) | after(W_MM0);
      PC_ECDH + 9'd28: body = mul(MM0, XXX, 5'd0, CAP_A) | after(W_FLD);
      PC_ECDH + 9'd29: body = fl(FL0, ADD, RHS, XXX, LIN) | after(W_MM0);
      PC_ECDH + 9'd30: body = fl(FL0, CMP, 5'd0, YY, RHS) | check(`RPK_ECHK_POINT, `RPK_ECOND_EQ);

      // a rejected point runs on G, and the key store then writes the scalar 1
      PC_ECDH + 9'd31: body = fl(FL0, SEL, XS, XM, GXM) | swap(`RPK_ESW_POINT) | after(W_LANES);
      PC_ECDH + 9'd32: body = fl(FL1, SEL, YS, YM, GYM) | swap(`RPK_ESW_POINT);
      PC_ECDH + 9'd33:
      body = arith(KEY, KEY_SEC, LEN_M, 11'd0, 11'd0, 11'd0, KEYV) | imm(`RPK_EIMM_POINT) |
          after(W_FX | W_LANES);

      // scalar range, dummy scalar 1 on failure
      PC_ECDH + 9'd34: body = ldc(RN, `RPK_EK_N);
      PC_ECDH + 9'd35: body = ldm(RD, KEYV, LEN_M) | after(W_KEY);
      PC_ECDH + 9'd36:
      body = fl(FL0, CMP, 5'd0, RD, RN) | check(`RPK_ECHK_SCALAR, `RPK_ECOND_LT) | after(W_FX);
      PC_ECDH + 9'd37: body = fl(FL1, CMP, 5'd0, RD, ZERO) | check(`RPK_ECHK_SCALAR, `RPK_ECOND_NE);
      PC_ECDH + 9'd38:
      body = arith(AL0, LANE_CONST, LEN_M, 11'd0, 11'd0, 11'd0, SCR_ONE) | imm(`RPK_EIMM_ONE);
      PC_ECDH + 9'd39:
      body = arith(AL0, LANE_SEL, LEN_M, KEYV, SCR_ONE, 11'd0, SCR_D) | swap(`RPK_ESW_REJECT) |
          after(W_LANES);

      // blinded scalar k' = d + r n, random z
      PC_ECDH + 9'd40: body = arith(AL0, LANE_ENT, LEN_ENT, 11'd0, 11'd0, 11'd0, ENT);
      PC_ECDH + 9'd41: body = ldm(RZ, ENT_Z, LEN_M) | after(W_AL0);
      PC_ECDH + 9'd42: body = ldc(BL, `RPK_EK_BLIND) | length(LEN_BLIND);
      PC_ECDH + 9'd43: body = stm(BL, SCR_BLIND, LEN_BLIND);
      PC_ECDH + 9'd44: body = call(PC_ECDH + 10'd201, PC_ECDH + 10'd206) | after(W_FX | W_AL0);

      // start point P = (x z, y z, z) into R0 beside the fixed-length scalar k' + pad, whose
      // bit L stands for the ladder's first step
      PC_ECDH + 9'd45: body = load(1'b1, RZ, ST_X) | after(W_MM1);
      PC_ECDH + 9'd46: body = load(1'b1, R2, ST_Y);
      PC_ECDH + 9'd47: body = mul(MM1, Z0, 5'd0, CAP_A) | after(W_FLD);
      PC_ECDH + 9'd48: body = ldm(KB, SCR_K, LEN_BLINDED) | after(W_CONST);
      PC_ECDH + 9'd49: body = ldc(PAD, `RPK_EK_PAD) | length(LEN_BLIND);
      PC_ECDH + 9'd50: body = fl(FL0, ADDI, KB, KB, PAD) | length(LEN_K) | after(W_FX);
      PC_ECDH + 9'd51: body = load(1'b1, XS, ST_YA) | after(W_MM1);
      PC_ECDH + 9'd52: body = load(1'b1, Z0, ST_XB);
      PC_ECDH + 9'd53: body = load(1'b1, YS, ST_YB);
      PC_ECDH + 9'd54: body = mul(MM1, X0, Y0, CAP_AB) | after(W_FLD);
      PC_ECDH + 9'd55: body = stm(KB, SCR_K, LEN_K) | after(W_FL0);

      // R1 = (0 : z : 0). One pass of the step body without its swaps and probes leaves
      // 2P in R0 and P in R1, and the ladder enters as after a set bit above the scalar.
      // The pass keeps the swap of Z, whose bits are still clear from the job start or
      // from the last shift of the previous ladder, so it swaps nothing.
      PC_ECDH + 9'd56: body = fl(FL1, COPY, Y1, Z0, 5'd0);
      PC_ECDH + 9'd57: body = fl(FL0, COPY, X1, ZERO, 5'd0);
      PC_ECDH + 9'd58: body = fl(FL0, COPY, Z1, ZERO, 5'd0);
      PC_ECDH + 9'd59:
      body = arith(AL1, LANE_PROBE, LEN_ONE, SCR_K, 11'd0, 11'd0, 11'd0) | offset(`RPK_EOFF_TOP) |
          probe(`RPK_EPCAP_NEXT) | after(W_FX);
      PC_ECDH + 9'd60: body = call(PC_ECDH + 10'd66, PC_ECDH + 10'd175) | after(W_MM1 | W_LANES);
      PC_ECDH + 9'd61: body = ctl(`RPK_ECTL_LADDER) | after(W_AL1 | W_MMS | W_LANES);

      // ladder step: swap, then R1 = R0 + R1 on MM0 and R0 = 2 R0 on MM1, each
      // multiplier taking the other's products where its own wait on the lanes
      PC_ECDH + 9'd62: body = fl(FL0, CSWAP, 5'd0, X0, X1) | swap(`RPK_ESW_LADDER);
      PC_ECDH + 9'd63: body = fl(FL1, CSWAP, 5'd0, Y0, Y1) | swap(`RPK_ESW_LADDER);
      PC_ECDH + 9'd64:
      body = arith(AL1, LANE_PROBE, LEN_ONE, SCR_K, 11'd0, 11'd0, 11'd0) | offset(`RPK_EOFF_NEXT) |
          skip(`RPK_ESKIP_PREF) | probe(`RPK_EPCAP_NEXT);
      PC_ECDH + 9'd65:
      body = arith(AL1, LANE_PROBE, LEN_ONE, SCR_K, 11'd0, 11'd0, 11'd0) | offset(`RPK_EOFF_PREV) |
          skip(`RPK_ESKIP_CMP) | probe(`RPK_EPCAP_CMP);

      // X0 X0, Y0 Y0 and X0 X1, Y0 Y1
      PC_ECDH + 9'd66: body = load(1'b1, X0, ST_A) | after(W_FL0 | W_MM1);
      PC_ECDH + 9'd67: body = load(1'b1, Y0, ST_B) | after(W_FL1);
      PC_ECDH + 9'd68: body = mul(MM1, DT0, DT1, CAP_AB) | after(W_FLD);
      PC_ECDH + 9'd69: body = fl(FL0, CSWAP, 5'd0, Z0, Z1) | swap(`RPK_ESW_LADDER) | SHIFT;
      PC_ECDH + 9'd70: body = load(1'b0, X0, ST_XA) | after(W_MM0);
      PC_ECDH + 9'd71: body = load(1'b0, X1, ST_YA);
      PC_ECDH + 9'd72: body = load(1'b0, Y0, ST_XB);
      PC_ECDH + 9'd73: body = load(1'b0, Y1, ST_YB);
      PC_ECDH + 9'd74: body = mul(MM0, AT0, AT1, CAP_AB) | after(W_FLD);
      PC_ECDH + 9'd75: body = fl(FL1, ADD, S1, X0, Y0);
      PC_ECDH + 9'd76: body = fl(FL0, ADD, S2, X1, Y1);
      PC_ECDH + 9'd77: body = fl(FL1, ADD, S3, Y0, Z0);
      PC_ECDH + 9'd78: body = fl(FL0, ADD, S4, Y1, Z1);
      PC_ECDH + 9'd79: body = fl(FL1, ADD, S5, X0, Z0);
      PC_ECDH + 9'd80: body = fl(FL0, ADD, S6, X1, Z1);

      // Z0 Z0, X0 Y0 and Z0 Z1, S1 S2
      PC_ECDH + 9'd81: body = load(1'b1, Z0, ST_A) | after(W_MM1);
      PC_ECDH + 9'd82: body = load(1'b1, X0, ST_XB);
      PC_ECDH + 9'd83: body = load(1'b1, Y0, ST_YB);
      PC_ECDH + 9'd84: body = mul(MM1, DT2, DT3, CAP_AB) | after(W_FLD);
      PC_ECDH + 9'd85: body = load(1'b0, Z0, ST_XA) | after(W_MM0 | W_LANES);
      PC_ECDH + 9'd86: body = load(1'b0, Z1, ST_YA);
      PC_ECDH + 9'd87: body = load(1'b0, S1, ST_XB);
      PC_ECDH + 9'd88: body = load(1'b0, S2, ST_YB);
      PC_ECDH + 9'd89: body = mul(MM0, AT2, AT3, CAP_AB) | after(W_FLD);

      // X0 Z0, Y0 Z0 and b t2 of both formulas
      PC_ECDH + 9'd90:  body = load(1'b1, X0, ST_XA) | after(W_MM1);
      PC_ECDH + 9'd91:  body = load(1'b1, Y0, ST_XB);
      PC_ECDH + 9'd92:  body = load(1'b1, Z0, ST_Y);
      PC_ECDH + 9'd93:  body = mul(MM1, DZ3, DYZ, CAP_AB) | after(W_FLD);
      PC_ECDH + 9'd94:  body = fl(FL0, ADD, DT3, DT3, DT3);
      PC_ECDH + 9'd95:  body = fl(FL1, ADD, DT2T, DT2, DT2);
      PC_ECDH + 9'd96:  body = fl(FL1, ADD, DT2T, DT2T, DT2);
      PC_ECDH + 9'd97:  body = fl(FL0, ADD, DT0T, DT0, DT0);
      PC_ECDH + 9'd98:  body = fl(FL0, ADD, DT0T, DT0T, DT0);
      PC_ECDH + 9'd99:  body = load(1'b0, RB, ST_X) | after(W_MM0);
      PC_ECDH + 9'd100: body = load(1'b0, AT2, ST_YA);
      PC_ECDH + 9'd101: body = load(1'b0, DT2, ST_YB);
      PC_ECDH + 9'd102: body = mul(MM0, AZ3, DY3, CAP_AB) | after(W_FLD);
      PC_ECDH + 9'd103: body = fl(FL1, ADD, AU, AT0, AT1);
      PC_ECDH + 9'd104: body = fl(FL1, SUB, AT3, AT3, AU);
      PC_ECDH + 9'd105: body = fl(FL0, ADD, AV, AT1, AT2);
      PC_ECDH + 9'd106: body = fl(FL0, ADD, AW3, AT0, AT2);
      PC_ECDH + 9'd107: body = fl(FL1, ADD, AT2T, AT2, AT2);
      PC_ECDH + 9'd108: body = fl(FL1, ADD, AT2T, AT2T, AT2);
      PC_ECDH + 9'd109: body = fl(FL0, ADD, T0P, AT0, AT0);
      PC_ECDH + 9'd110: body = fl(FL0, ADD, T0P, T0P, AT0);
      PC_ECDH + 9'd111: body = fl(FL0, SUB, T0P, T0P, AT2T) | after(W_FL1);

      // S3 S4, S5 S6 and t3 t0, 2 Y0 Z0 Y0 Y0
      PC_ECDH + 9'd112: body = fl(FL1, ADD, DZ3, DZ3, DZ3) | after(W_MM1);
      PC_ECDH + 9'd113: body = fl(FL1, ADD, DYZ, DYZ, DYZ);
      PC_ECDH + 9'd114: body = load(1'b1, S3, ST_XA);
      PC_ECDH + 9'd115: body = load(1'b1, S4, ST_YA);
      PC_ECDH + 9'd116: body = load(1'b1, S5, ST_XB);
      PC_ECDH + 9'd117: body = load(1'b1, S6, ST_YB);
      PC_ECDH + 9'd118: body = mul(MM1, AT4, AX3, CAP_AB) | after(W_FLD);
      PC_ECDH + 9'd119: body = load(1'b0, AT3, ST_XA) | after(W_MM0 | W_LANES);
      PC_ECDH + 9'd120: body = load(1'b0, T0P, ST_YA);
      PC_ECDH + 9'd121: body = load(1'b0, DYZ, ST_XB);
      PC_ECDH + 9'd122: body = load(1'b0, DT1, ST_YB);
      PC_ECDH + 9'd123: body = mul(MM0, P42, P32, CAP_AB) | after(W_FLD);

      // X3 and Y3 of the doubling
      PC_ECDH + 9'd124: body = fl(FL0, SUB, DY3, DY3, DZ3);
      PC_ECDH + 9'd125: body = fl(FL0, ADD, DX3, DY3, DY3);
      PC_ECDH + 9'd126: body = fl(FL0, ADD, DY3, DX3, DY3);
      PC_ECDH + 9'd127: body = fl(FL0, SUB, DX3, DT1, DY3);
      PC_ECDH + 9'd128: body = fl(FL1, ADD, DYN, DT1, DY3) | after(W_FL0);

      // b Y3 of the addition and b Z3 of the doubling
      PC_ECDH + 9'd129: body = fl(FL1, SUB, AY3, AX3, AW3) | after(W_MM1);
      PC_ECDH + 9'd130: body = fl(FL0, SUB, AT4, AT4, AV);
      PC_ECDH + 9'd131: body = load(1'b1, RB, ST_X);
      PC_ECDH + 9'd132: body = load(1'b1, DZ3, ST_YB);
      PC_ECDH + 9'd133: body = load(1'b1, AY3, ST_YA) | after(W_FL1);
      PC_ECDH + 9'd134: body = mul(MM1, AY3B, DZ3B, CAP_AB) | after(W_FLD | W_LANES);

      // X3 and Z3 of the addition
      PC_ECDH + 9'd135: body = fl(FL0, SUB, AXX, AY3, AZ3);
      PC_ECDH + 9'd136: body = fl(FL0, ADD, AU6, AXX, AXX);
      PC_ECDH + 9'd137: body = fl(FL0, ADD, AXX, AXX, AU6);
      PC_ECDH + 9'd138: body = fl(FL0, SUB, AZF, AT1, AXX);
      PC_ECDH + 9'd139: body = fl(FL1, ADD, AXF, AT1, AXX) | after(W_FL0);

      // X3 Y3, X3 t3 of the doubling
      PC_ECDH + 9'd140: body = load(1'b0, DX3, ST_X) | after(W_MM0);
      PC_ECDH + 9'd141: body = load(1'b0, DYN, ST_YA);
      PC_ECDH + 9'd142: body = load(1'b0, DT3, ST_YB);
      PC_ECDH + 9'd143: body = mul(MM0, P14, P15, CAP_AB) | after(W_FLD);
      PC_ECDH + 9'd144: body = fl(FL0, ADD, Z0, P32, P32);
      PC_ECDH + 9'd145: body = fl(FL0, ADD, Z0, Z0, Z0);

      // X3 Z3, t3 X3 of the addition
      PC_ECDH + 9'd146: body = load(1'b1, AXF, ST_XA | ST_YB) | after(W_MM1 | W_LANES);
      PC_ECDH + 9'd147: body = load(1'b1, AZF, ST_YA);
      PC_ECDH + 9'd148: body = load(1'b1, AT3, ST_XB);
      PC_ECDH + 9'd149: body = mul(MM1, P37, P39, CAP_AB) | after(W_FLD);

      // Y3 of the addition, Z3 and t0 of the doubling
      PC_ECDH + 9'd150: body = fl(FL0, SUB, AY3B, AY3B, AT2T);
      PC_ECDH + 9'd151: body = fl(FL1, SUB, DZC, DZ3B, DT2T);
      PC_ECDH + 9'd152: body = fl(FL0, SUB, AY3B, AY3B, AT0);
      PC_ECDH + 9'd153: body = fl(FL1, SUB, DZC, DZC, DT0);
      PC_ECDH + 9'd154: body = fl(FL0, ADD, AU7, AY3B, AY3B);
      PC_ECDH + 9'd155: body = fl(FL1, ADD, DU5, DZC, DZC);
      PC_ECDH + 9'd156: body = fl(FL0, ADD, AY3B, AU7, AY3B);
      PC_ECDH + 9'd157: body = fl(FL1, ADD, DZC, DZC, DU5);
      PC_ECDH + 9'd158: body = fl(FL1, SUB, DT0T, DT0T, DT2T);

      // t4 Z3 of the addition
      PC_ECDH + 9'd159: body = load(1'b0, AT4, ST_XA) | after(W_MM0);
      PC_ECDH + 9'd160: body = load(1'b0, AZF, ST_YA);
      PC_ECDH + 9'd161: body = mul(MM0, P41, 5'd0, CAP_A) | after(W_FLD);

      // t0 Z3, 2 Y0 Z0 Z3 of the doubling
      PC_ECDH + 9'd162: body = load(1'b1, DZC, ST_Y) | after(W_MM1 | W_LANES);
      PC_ECDH + 9'd163: body = load(1'b1, DT0T, ST_XA);
      PC_ECDH + 9'd164: body = load(1'b1, DYZ, ST_XB);
      PC_ECDH + 9'd165: body = mul(MM1, P26, P30, CAP_AB) | after(W_FLD);

      // t4 Y3, t0 Y3 of the addition
      PC_ECDH + 9'd166: body = fl(FL0, ADD, Z1, P41, P42) | after(W_MM0);
      PC_ECDH + 9'd167: body = load(1'b0, AY3B, ST_Y);
      PC_ECDH + 9'd168: body = load(1'b0, AT4, ST_XA);
      PC_ECDH + 9'd169: body = load(1'b0, T0P, ST_XB);
      PC_ECDH + 9'd170: body = mul(MM0, P35, P36, CAP_AB) | after(W_FLD);

      // new R0 and R1
      PC_ECDH + 9'd171: body = fl(FL0, ADD, Y0, P14, P26) | after(W_MM1);
      PC_ECDH + 9'd172: body = fl(FL1, SUB, X0, P15, P30);
      PC_ECDH + 9'd173: body = fl(FL0, ADD, Y1, P37, P36) | after(W_MM0);
      PC_ECDH + 9'd174: body = fl(FL1, SUB, X1, P39, P35);
      PC_ECDH + 9'd175: body = ctl(`RPK_ECTL_NEXT) | after(W_LANES);

      // last swap and second read of the low scalar word
      PC_ECDH + 9'd176: body = fl(FL0, CSWAP, 5'd0, X0, X1) | swap(`RPK_ESW_LADDER);
      PC_ECDH + 9'd177: body = fl(FL1, CSWAP, 5'd0, Y0, Y1) | swap(`RPK_ESW_LADDER);
      PC_ECDH + 9'd178: body = fl(FL0, CSWAP, 5'd0, Z0, Z1) | swap(`RPK_ESW_LADDER) | SHIFT;
      PC_ECDH + 9'd179:
      body = arith(AL1, LANE_PROBE, LEN_ONE, SCR_K, 11'd0, 11'd0, 11'd0) | probe(`RPK_EPCAP_CMP);

      // Z0^(p-2) by the p chain on both contexts. A table load waits five cycles after the
      // product's issue, which the two empty words give.
      PC_ECDH + 9'd180:
      body = load(1'b0, Z0, ST_ALL) | chains(`RPK_ECHAIN_P) | after(W_FL0 | W_MM0);
      PC_ECDH + 9'd181: body = ctl(`RPK_ECTL_NONE);
      PC_ECDH + 9'd182: body = ctl(`RPK_ECTL_NONE);
      PC_ECDH + 9'd183: body = load(1'b0, 5'd0, ST_Y) | skip(`RPK_ESKIP_PCHAIN);
      PC_ECDH + 9'd184: body = mul(MM0, 5'd0, 5'd0, 2'b00) | skip(`RPK_ESKIP_PCHAIN) | after(W_FLD);
      PC_ECDH + 9'd185: body = ctl(`RPK_ECTL_NEXT);

      // affine x and y, on-curve check of the result
      PC_ECDH + 9'd186: body = load(1'b0, X0, ST_YA) | after(W_MM0);
      PC_ECDH + 9'd187: body = load(1'b0, Y0, ST_YB);
      PC_ECDH + 9'd188: body = mul(MM0, XA, YA, CAP_AB) | after(W_FLD);
      PC_ECDH + 9'd189: body = mul(MM0, XX, YY, CAP_AB);
      PC_ECDH + 9'd190: body = fl(FL0, ADD, LIN, XA, XA) | after(W_MM0);
      PC_ECDH + 9'd191: body = fl(FL0, ADD, LIN, LIN, XA);
      PC_ECDH + 9'd192: body = fl(FL0, SUB, LIN, RB, LIN);
      PC_ECDH + 9'd193: body = load(1'b0, XA, ST_YA) | after(W_MM0);
      PC_ECDH + 9'd194: body = mul(MM0, XXX, 5'd0, CAP_A) | after(W_FLD);
      PC_ECDH + 9'd195: body = fl(FL0, ADD, RHS, XXX, LIN) | after(W_MM0);
      PC_ECDH + 9'd196: body = fl(FL0, CMP, 5'd0, YY, RHS) | check(`RPK_ECHK_RESULT, `RPK_ECOND_EQ);

      // out of the montgomery domain into RES
      PC_ECDH + 9'd197: body = load(1'b0, XA, ST_XA);
      PC_ECDH + 9'd198: body = mul(MM0, XO, 5'd0, CAP_A) | yone(2'b01) | after(W_FLD);
      PC_ECDH + 9'd199: body = stm(XO, RES, LEN_M) | after(W_MM0);
      PC_ECDH + 9'd200: body = ctl(`RPK_ECTL_END) | after(W_ALL);

      // k' = d + r n twice, compared before the ladder
      PC_ECDH + 9'd201: body = arith(CONST, WMAC, LEN_BLIND, SCR_BLIND, SCR_D, ENT, SCR_K);
      PC_ECDH + 9'd202: body = arith(CONST, WMAC, LEN_BLIND, SCR_BLIND, SCR_D, ENT, SCR_K2);
      PC_ECDH + 9'd203: body = ldm(KF1, SCR_K, LEN_BLINDED) | after(W_CONST);
      PC_ECDH + 9'd204: body = ldm(KF2, SCR_K2, LEN_BLINDED);
      PC_ECDH + 9'd205:
      body = fl(FL0, CMP, 5'd0, KF1, KF2) | length(LEN_BLINDED) |
          check(`RPK_ECHK_NONE, `RPK_ECOND_SAME) | after(W_FX);
      default: body = {W{1'b0}};
    endcase
  end

endmodule
