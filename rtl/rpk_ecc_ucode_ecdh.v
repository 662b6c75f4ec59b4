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
      PC_ECDH + 9'd20: body = mul(MM0, XM, YM, CAP_AB) | after(W_MM0 | W_FLD);
      PC_ECDH + 9'd21: body = ldc(GXM, `RPK_EK_GX_M);
      PC_ECDH + 9'd22: body = ldc(GYM, `RPK_EK_GY_M);
      PC_ECDH + 9'd23: body = mul(MM0, XX, YY, CAP_AB) | after(W_MM0);
      PC_ECDH + 9'd24: body = fl(FL0, ADD, LIN, XM, XM);
      PC_ECDH + 9'd25: body = fl(FL0, ADD, LIN, LIN, XM);
      PC_ECDH + 9'd26: body = fl(FL0, SUB, LIN, RB, LIN);
      PC_ECDH + 9'd27: body = load(1'b0, XM, ST_YA) | after(W_MM0);
      PC_ECDH + 9'd28: body = mul(MM0, XXX, 5'd0, CAP_A) | after(W_MM0 | W_FLD);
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
      PC_ECDH + 9'd44: body = call(PC_ECDH + 10'd212, PC_ECDH + 10'd217) | after(W_FX | W_AL0);

      // start point P = (x z, y z, z) into R0 beside the fixed-length scalar k' + pad, whose
      // bit L stands for the ladder's first step
      PC_ECDH + 9'd45: body = load(1'b1, RZ, ST_X) | after(W_MM1);
      PC_ECDH + 9'd46: body = load(1'b1, R2, ST_Y);
      PC_ECDH + 9'd47: body = mul(MM1, Z0, 5'd0, CAP_A) | after(W_MM1 | W_FLD);
      PC_ECDH + 9'd48: body = ldm(KB, SCR_K, LEN_BLINDED) | after(W_CONST);
      PC_ECDH + 9'd49: body = ldc(PAD, `RPK_EK_PAD) | length(LEN_BLIND);
      PC_ECDH + 9'd50: body = fl(FL0, ADDI, KB, KB, PAD) | length(LEN_K) | after(W_FX);
      PC_ECDH + 9'd51: body = load(1'b1, XS, ST_YA) | after(W_MM1);
      PC_ECDH + 9'd52: body = load(1'b1, Z0, ST_XB);
      PC_ECDH + 9'd53: body = load(1'b1, YS, ST_YB);
      PC_ECDH + 9'd54: body = mul(MM1, X0, DYP, CAP_AB) | after(W_MM1 | W_FLD);
      PC_ECDH + 9'd55: body = stm(KB, SCR_K, LEN_K) | after(W_FL0);

      // R1 = (0 : z : 0). The Y of R0 is held as DYP + DYT and the Y of R1 as AYP + AYT, the
      // sums that the step body forms first. One pass of the body without its swaps and probes
      // leaves 2P in R0 and P in R1, and the ladder enters as after a set bit above the scalar.
      // The pass keeps the swap of Y, whose bits are still clear from the job start or
      // from the last shift of the previous ladder, so it swaps nothing.
      PC_ECDH + 9'd56: body = fl(FL1, COPY, AYP, Z0, 5'd0);
      PC_ECDH + 9'd57: body = fl(FL0, COPY, X1, ZERO, 5'd0);
      PC_ECDH + 9'd58: body = fl(FL0, COPY, Z1, ZERO, 5'd0);
      PC_ECDH + 9'd59: body = fl(FL1, COPY, DYT, ZERO, 5'd0);
      PC_ECDH + 9'd60: body = fl(FL0, COPY, AYT, ZERO, 5'd0);
      PC_ECDH + 9'd61:
      body = arith(AL1, LANE_PROBE, LEN_ONE, SCR_K, 11'd0, 11'd0, 11'd0) | offset(`RPK_EOFF_TOP) |
          probe(`RPK_EPCAP_NEXT) | after(W_FX);
      PC_ECDH + 9'd62: body = call(PC_ECDH + 10'd68, PC_ECDH + 10'd178) | after(W_MM1 | W_LANES);
      PC_ECDH + 9'd63: body = ctl(`RPK_ECTL_LADDER) | after(W_AL1 | W_MMS | W_LANES);

      // ladder step: R1 = R0 + R1 and R0 = 2 R0 on both multipliers, two products held
      // on each. The first products read X and Z only, so the sums that finish Y0 and Y1 of
      // the step before, the swap of Y and the shift follow them.
      PC_ECDH + 9'd64: body = fl(FL0, CSWAP, 5'd0, X0, X1) | swap(`RPK_ESW_LADDER) | after(W_FL1);
      PC_ECDH + 9'd65: body = fl(FL1, CSWAP, 5'd0, Z0, Z1) | swap(`RPK_ESW_LADDER);
      PC_ECDH + 9'd66:
      body = arith(AL1, LANE_PROBE, LEN_ONE, SCR_K, 11'd0, 11'd0, 11'd0) | offset(`RPK_EOFF_NEXT) |
          skip(`RPK_ESKIP_PREF) | probe(`RPK_EPCAP_NEXT);
      PC_ECDH + 9'd67:
      body = arith(AL1, LANE_PROBE, LEN_ONE, SCR_K, 11'd0, 11'd0, 11'd0) | offset(`RPK_EOFF_PREV) |
          skip(`RPK_ESKIP_CMP) | probe(`RPK_EPCAP_CMP);
      PC_ECDH + 9'd68: body = load(1'b1, X0, ST_X) | after(W_FL0);
      PC_ECDH + 9'd69: body = load(1'b1, X1, ST_YA);
      PC_ECDH + 9'd70: body = load(1'b1, Z0, ST_YB) | after(W_FL1);
      PC_ECDH + 9'd71: body = fl(FL0, ADD, AS5, X0, Z0);

      // X0 X1 and X0 Z0
      PC_ECDH + 9'd72: body = mul(MM1, AXX, DXZ, CAP_AB) | after(W_FLD);
      PC_ECDH + 9'd73: body = load(1'b0, Z0, ST_XA | ST_XB | ST_YB);
      PC_ECDH + 9'd74: body = fl(FL1, ADD, AS6, X1, Z1);
      PC_ECDH + 9'd75: body = load(1'b0, Z1, ST_YA);

      // Z0 Z1 and Z0 Z0
      PC_ECDH + 9'd76: body = mul(MM0, AZZ, DZZ, CAP_AB) | after(W_FLD);

      // Y0 and Y1 of the step before
      PC_ECDH + 9'd77: body = fl(FL0, ADD, Y0, DYP, DYT) | older(W_MM0 | W_MM1);
      PC_ECDH + 9'd78: body = fl(FL1, ADD, Y1, AYP, AYT);

      // operands of X0 X0 and (X0 + Z0)(X1 + Z1), the swap of Y and the shift
      PC_ECDH + 9'd79: body = load(1'b0, X0, ST_A);
      PC_ECDH + 9'd80: body = load(1'b0, AS5, ST_XB);
      PC_ECDH + 9'd81: body = load(1'b0, AS6, ST_YB);
      PC_ECDH + 9'd82:
      body = fl(FL0, CSWAP, 5'd0, Y0, Y1) | swap(`RPK_ESW_LADDER) | SHIFT | after(W_FL1);
      PC_ECDH + 9'd83: body = load(1'b1, Y0, ST_XA | ST_XB | ST_YB) | after(W_FL0);
      PC_ECDH + 9'd84: body = fl(FL0, ADD, AS1, X0, Y0);
      PC_ECDH + 9'd85: body = load(1'b1, Y1, ST_YA);
      PC_ECDH + 9'd86: body = fl(FL1, ADD, AS2, X1, Y1);

      // Y0 Y1 and Y0 Y0
      PC_ECDH + 9'd87: body = mul(MM1, AYY, DYY, CAP_AB) | after(W_FLD);
      PC_ECDH + 9'd88: body = fl(FL0, ADD, AS3, Y0, Z0);
      PC_ECDH + 9'd89: body = load(1'b1, AS1, ST_XA);

      // X0 X0 and (X0 + Z0)(X1 + Z1)
      PC_ECDH + 9'd90:  body = mul(MM0, DXX, AXZ, CAP_AB);
      PC_ECDH + 9'd91:  body = fl(FL1, ADD, AS4, Y1, Z1);
      PC_ECDH + 9'd92:  body = load(1'b1, AS2, ST_YA);
      PC_ECDH + 9'd93:  body = load(1'b1, AS3, ST_XB) | after(W_FL0);
      PC_ECDH + 9'd94:  body = load(1'b0, RB, ST_X);
      PC_ECDH + 9'd95:  body = load(1'b1, AS4, ST_YB) | after(W_FL1);
      PC_ECDH + 9'd96:  body = fl(FL0, ADD, DXZ2, DXZ, DXZ) | older(W_MM1);
      PC_ECDH + 9'd97:  body = load(1'b0, AZZ, ST_YA) | older(W_MM0);
      PC_ECDH + 9'd98:  body = fl(FL1, ADD, AXZS, AXX, AZZ);
      PC_ECDH + 9'd99:  body = load(1'b0, DZZ, ST_YB);
      PC_ECDH + 9'd100: body = fl(FL0, ADD, DZ2, DZZ, DZZ);

      // (X0 + Y0)(X1 + Y1) and (Y0 + Z0)(Y1 + Z1)
      PC_ECDH + 9'd101: body = mul(MM1, AXY, AYZ, CAP_AB);
      PC_ECDH + 9'd102: body = fl(FL1, SUB, AT0D, AXX, AZZ);
      PC_ECDH + 9'd103: body = fl(FL0, ADD, DZ3T, DZ2, DZZ);
      PC_ECDH + 9'd104: body = load(1'b1, RB, ST_X);

      // b t2 of both formulas
      PC_ECDH + 9'd105: body = mul(MM0, ABZ, DBZ, CAP_AB);
      PC_ECDH + 9'd106: body = load(1'b1, DXZ2, ST_YA);
      PC_ECDH + 9'd107: body = fl(FL1, ADD, AT0E, AT0D, AT0D);
      PC_ECDH + 9'd108: body = load(1'b0, X0, ST_XA);
      PC_ECDH + 9'd109: body = fl(FL0, ADD, AZ2, AZZ, AZZ);
      PC_ECDH + 9'd110: body = load(1'b0, Y0, ST_Y);
      PC_ECDH + 9'd111: body = load(1'b0, Z0, ST_XB);
      PC_ECDH + 9'd112: body = fl(FL1, ADD, AXYS, AXX, AYY) | older(W_MM1);
      PC_ECDH + 9'd113: body = fl(FL0, ADD, AT0, AT0E, AT0D);
      PC_ECDH + 9'd114: body = fl(FL1, SUB, AY3, AXZ, AXZS) | older(W_MM0);
      PC_ECDH + 9'd115: body = fl(FL0, ADD, DZ3C, DZ3T, DXX);
      PC_ECDH + 9'd116: body = load(1'b1, AY3, ST_YB) | after(W_FL1);

      // b 2 X0 Z0, and b Y3 of the addition
      PC_ECDH + 9'd117: body = mul(MM1, DBX, ABY, CAP_AB) | after(W_FLD);

      // X0 Y0 and Y0 Z0
      PC_ECDH + 9'd118: body = mul(MM0, DXY, DYZ, CAP_AB);
      PC_ECDH + 9'd119: body = fl(FL0, ADD, AZ3T, AZ2, AZZ);
      PC_ECDH + 9'd120: body = fl(FL1, ADD, AYZS, AYY, AZZ);
      PC_ECDH + 9'd121: body = load(1'b1, DYY, ST_XA);
      PC_ECDH + 9'd122: body = load(1'b0, AT0, ST_YB);
      PC_ECDH + 9'd123: body = fl(FL0, ADD, AY3C, AZ3T, AXX);
      PC_ECDH + 9'd124: body = fl(FL1, SUB, AT3, AXY, AXYS) | older(W_MM1);
      PC_ECDH + 9'd125: body = fl(FL0, SUB, DY3, DBZ, DXZ2) | older(W_MM0);
      PC_ECDH + 9'd126: body = load(1'b0, AT3, ST_XB) | after(W_FL1);
      PC_ECDH + 9'd127: body = fl(FL1, SUB, AX3, AY3, ABZ);
      PC_ECDH + 9'd128: body = fl(FL0, ADD, DY3D, DY3, DY3);
      PC_ECDH + 9'd129: body = fl(FL1, ADD, AX3D, AX3, AX3);
      PC_ECDH + 9'd130: body = fl(FL0, ADD, DY3T, DY3D, DY3);
      PC_ECDH + 9'd131: body = fl(FL1, ADD, AX3T, AX3D, AX3);
      PC_ECDH + 9'd132: body = fl(FL0, SUB, DX3, DYY, DY3T);
      PC_ECDH + 9'd133: body = fl(FL1, ADD, AX3F, AYY, AX3T);
      PC_ECDH + 9'd134: body = fl(FL0, SUB, DZ3, DBX, DZ3C) | after(W_MM1);
      PC_ECDH + 9'd135: body = load(1'b0, DYZ, ST_XA) | after(W_MM0);
      PC_ECDH + 9'd136: body = fl(FL1, SUB, AY3B, ABY, AY3C);
      PC_ECDH + 9'd137: body = load(1'b1, DYZ, ST_YA);
      PC_ECDH + 9'd138: body = load(1'b1, DX3, ST_XB);
      PC_ECDH + 9'd139: body = fl(FL0, ADD, DZ3D, DZ3, DZ3);
      PC_ECDH + 9'd140: body = load(1'b1, DXY, ST_YB);
      PC_ECDH + 9'd141: body = fl(FL1, ADD, AY3D, AY3B, AY3B);

      // Y0 Y0 Y0 Z0 and X3 X0 Y0 of the doubling
      PC_ECDH + 9'd142: body = mul(MM1, DZP, DXP, CAP_AB) | after(W_FLD);
      PC_ECDH + 9'd143: body = fl(FL0, ADD, DZ3F, DZ3D, DZ3);
      PC_ECDH + 9'd144: body = load(1'b1, AT3, ST_XA);
      PC_ECDH + 9'd145: body = fl(FL1, SUB, AZ3F, AYY, AX3T);
      PC_ECDH + 9'd146: body = load(1'b1, AX3F, ST_YA);
      PC_ECDH + 9'd147: body = load(1'b0, DZ3F, ST_YA) | after(W_FL0);
      PC_ECDH + 9'd148: body = fl(FL0, ADD, AY3F, AY3D, AY3B);

      // Y0 Z0 Z3 of the doubling, t3 t0 of the addition
      PC_ECDH + 9'd149: body = mul(MM0, DXT, AZT, CAP_AB) | after(W_FLD);
      PC_ECDH + 9'd150: body = fl(FL1, SUB, AT4, AYZ, AYZS);
      PC_ECDH + 9'd151: body = load(1'b1, AZ3F, ST_YB);
      PC_ECDH + 9'd152: body = load(1'b0, AY3F, ST_Y) | after(W_FL0);
      PC_ECDH + 9'd153: body = fl(FL0, SUB, DT0D, DXX, DZZ);
      PC_ECDH + 9'd154: body = load(1'b0, AT4, ST_X) | after(W_FL1);
      PC_ECDH + 9'd155: body = fl(FL1, ADD, DY3F, DYY, DY3T);
      PC_ECDH + 9'd156: body = load(1'b1, AT4, ST_XB);
      PC_ECDH + 9'd157: body = fl(FL0, ADD, DT0E, DT0D, DT0D);

      // t3 X3 and t4 Z3 of the addition
      PC_ECDH + 9'd158: body = mul(MM1, AXP, AZP, CAP_AB) | after(W_FLD);
      PC_ECDH + 9'd159: body = load(1'b1, DZ3F, ST_YA);
      PC_ECDH + 9'd160: body = fl(FL0, ADD, DT0, DT0E, DT0D);
      PC_ECDH + 9'd161: body = load(1'b1, AT0, ST_XB);
      PC_ECDH + 9'd162: body = load(1'b1, AY3F, ST_YB);

      // t4 Y3 of the addition
      PC_ECDH + 9'd163: body = mul(MM0, AXT, 5'd0, CAP_A);
      PC_ECDH + 9'd164: body = load(1'b1, DT0, ST_XA) | after(W_FL0);
      PC_ECDH + 9'd165: body = fl(FL0, ADD, DZS, DZP, DZP) | older(W_MM1);
      PC_ECDH + 9'd166: body = load(1'b0, DX3, ST_XA);
      PC_ECDH + 9'd167: body = load(1'b0, DY3F, ST_YA) | after(W_FL1);
      PC_ECDH + 9'd168: body = load(1'b0, AX3F, ST_XB);
      PC_ECDH + 9'd169: body = fl(FL0, ADD, DZS2, DZS, DZS);
      PC_ECDH + 9'd170: body = load(1'b0, AZ3F, ST_YB);

      // t0 Z3 of the doubling, t0 Y3 of the addition
      PC_ECDH + 9'd171: body = mul(MM1, DYT, AYT, CAP_AB);
      PC_ECDH + 9'd172: body = fl(FL1, SUB, DXS, DXP, DXT) | older(W_MM0);
      PC_ECDH + 9'd173: body = fl(FL0, ADD, Z0, DZS2, DZS2);
      PC_ECDH + 9'd174: body = fl(FL1, ADD, X0, DXS, DXS);

      // X3 Y3 of the doubling, X3 Z3 of the addition
      PC_ECDH + 9'd175: body = mul(MM0, DYP, AYP, CAP_AB) | after(W_FLD);
      PC_ECDH + 9'd176: body = fl(FL0, ADD, Z1, AZP, AZT) | older(W_MM1);
      PC_ECDH + 9'd177: body = fl(FL0, SUB, X1, AXP, AXT) | older(W_MM0);
      PC_ECDH + 9'd178: body = ctl(`RPK_ECTL_NEXT);

      // y sums of the last step, last swap and second read of the low scalar word
      PC_ECDH + 9'd179: body = fl(FL0, ADD, Y0, DYP, DYT) | after(W_MMS | W_LANES);
      PC_ECDH + 9'd180: body = fl(FL1, ADD, Y1, AYP, AYT);
      PC_ECDH + 9'd181: body = fl(FL0, CSWAP, 5'd0, X0, X1) | swap(`RPK_ESW_LADDER);
      PC_ECDH + 9'd182: body = fl(FL1, CSWAP, 5'd0, Y0, Y1) | swap(`RPK_ESW_LADDER);
      PC_ECDH + 9'd183: body = fl(FL0, CSWAP, 5'd0, Z0, Z1) | swap(`RPK_ESW_LADDER) | SHIFT;
      PC_ECDH + 9'd184:
      body = arith(AL1, LANE_PROBE, LEN_ONE, SCR_K, 11'd0, 11'd0, 11'd0) | probe(`RPK_EPCAP_CMP);

      // Z0^(p-2) by the p chain on both contexts. A table load waits five cycles after the
      // product's issue, which the two empty words give.
      PC_ECDH + 9'd185:
      body = load(1'b0, Z0, ST_ALL) | chains(`RPK_ECHAIN_P) | after(W_FL0 | W_MM0);
      PC_ECDH + 9'd186: body = ctl(`RPK_ECTL_NONE);
      PC_ECDH + 9'd187: body = ctl(`RPK_ECTL_NONE);
      PC_ECDH + 9'd188: body = load(1'b0, 5'd0, ST_Y) | skip(`RPK_ESKIP_PCHAIN);
      PC_ECDH + 9'd189:
      body = mul(MM0, 5'd0, 5'd0, 2'b00) | skip(`RPK_ESKIP_PCHAIN) | after(W_MM0 | W_FLD);
      PC_ECDH + 9'd190: body = ctl(`RPK_ECTL_NEXT);

      // affine x and y, on-curve check of the result
      PC_ECDH + 9'd191: body = load(1'b0, X0, ST_YA) | after(W_MM0);
      PC_ECDH + 9'd192: body = load(1'b0, Y0, ST_YB);
      PC_ECDH + 9'd193: body = mul(MM0, XA, YA, CAP_AB) | after(W_MM0 | W_FLD);
      PC_ECDH + 9'd194: body = mul(MM0, XX, YY, CAP_AB) | after(W_MM0);
      PC_ECDH + 9'd195: body = fl(FL0, ADD, LIN, XA, XA) | after(W_MM0);
      PC_ECDH + 9'd196: body = fl(FL0, ADD, LIN, LIN, XA);
      PC_ECDH + 9'd197: body = fl(FL0, SUB, LIN, RB, LIN);
      PC_ECDH + 9'd198: body = load(1'b0, XA, ST_YA) | after(W_MM0);
      PC_ECDH + 9'd199: body = mul(MM0, XXX, 5'd0, CAP_A) | after(W_MM0 | W_FLD);
      PC_ECDH + 9'd200: body = fl(FL0, ADD, RHS, XXX, LIN) | after(W_MM0);
      PC_ECDH + 9'd201: body = fl(FL0, CMP, 5'd0, YY, RHS) | check(`RPK_ECHK_RESULT, `RPK_ECOND_EQ);

      // out of the montgomery domain into RES
      PC_ECDH + 9'd202: body = load(1'b0, XA, ST_XA);
      PC_ECDH + 9'd203: body = mul(MM0, XO, 5'd0, CAP_A) | yone(2'b01) | after(W_MM0 | W_FLD);

      // x checked on MM1 as x Z0 = X0 and x / R against the stored words read back. The
      // on-curve check reads x for the last time before its conversion, so only x Z0 sees
      // an upset of x in the file between the two. The ECDSA calls exit at word 204, so this
      // runs in ECDH alone.
      PC_ECDH + 9'd204: body = load(1'b1, XA, ST_X);
      PC_ECDH + 9'd205: body = load(1'b1, Z0, ST_Y);
      PC_ECDH + 9'd206: body = mul(MM1, CX, CO, CAP_AB) | yone(2'b10) | after(W_MM1 | W_FLD);
      PC_ECDH + 9'd207: body = stm(XO, RES, LEN_M) | after(W_MM0);
      PC_ECDH + 9'd208: body = ldm(XB, RES, LEN_M);
      PC_ECDH + 9'd209:
      body = fl(FL0, CMP, 5'd0, CX, X0) | check(`RPK_ECHK_RESULT, `RPK_ECOND_EQ) | after(W_MM1);
      PC_ECDH + 9'd210:
      body = fl(FL1, CMP, 5'd0, CO, XB) | check(`RPK_ECHK_RESULT, `RPK_ECOND_EQ) | after(W_FX);
      PC_ECDH + 9'd211: body = ctl(`RPK_ECTL_END) | after(W_ALL);

      // k' = d + r n twice, compared before the ladder
      PC_ECDH + 9'd212: body = arith(CONST, WMAC, LEN_BLIND, SCR_BLIND, SCR_D, ENT, SCR_K);
      PC_ECDH + 9'd213: body = arith(CONST, WMAC, LEN_BLIND, SCR_BLIND, SCR_D, ENT, SCR_K2);
      PC_ECDH + 9'd214: body = ldm(KF1, SCR_K, LEN_BLINDED) | after(W_CONST);
      PC_ECDH + 9'd215: body = ldm(KF2, SCR_K2, LEN_BLINDED);
      PC_ECDH + 9'd216:
      body = fl(FL0, CMP, 5'd0, KF1, KF2) | length(LEN_BLINDED) |
          check(`RPK_ECHK_NONE, `RPK_ECOND_SAME) | after(W_FX);
      default: body = {W{1'b0}};
    endcase
  end

endmodule
