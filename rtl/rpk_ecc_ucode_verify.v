`include "rpk_defs.vh"

module rpk_ecc_ucode_verify (
    input  wire [`RPK_EPC_W-1:0] pc,
    output reg  [ `RPK_EI_W-1:0] body
);

  `include "rpk_ecc_ucode.vh"

  always @(*) begin
    case (pc)
      // ecdsa_verify: moduli, W of p and of n
      PC_VERIFY + 10'd0: body = setmod(`RPK_EK_P, 1'b0);
      PC_VERIFY + 10'd1: body = setmod(`RPK_EK_N, 1'b1);
      PC_VERIFY + 10'd2: body = ldc(RP, `RPK_EK_P);
      PC_VERIFY + 10'd3: body = ldc(TW, `RPK_EK_WP);
      PC_VERIFY + 10'd4: body = stm(TW, SCR_W, LEN_ONE);
      PC_VERIFY + 10'd5: body = load(1'b0, RP, ST_N);
      PC_VERIFY + 10'd6: body = load(1'b1, RP, ST_N);
      PC_VERIFY + 10'd7:
      body = arith(MM0, `RPK_MM_LOADW, LEN_ONE, SCR_W, 11'd0, 11'd0, 11'd0) | after(W_FX | W_FLD);
      PC_VERIFY + 10'd8:
      body = arith(MM1, `RPK_MM_LOADW, LEN_ONE, SCR_W, 11'd0, 11'd0, 11'd0) | after(W_FLD);
      PC_VERIFY + 10'd9: body = ldc(SWN, `RPK_EK_WN);
      PC_VERIFY + 10'd10: body = stm(SWN, SCR_WN, LEN_ONE) | after(W_MMS);

      // the digest aside and Q where the point checks of ecdh read it
      PC_VERIFY + 10'd11:
      body = arith(AL0, LANE_COPY, LEN_ENT, IN0, 11'd0, 11'd0, SCR_F) | after(W_FX);
      PC_VERIFY + 10'd12: body = arith(AL0, LANE_COPY, LEN_M, IN1, 11'd0, 11'd0, IN0);
      PC_VERIFY + 10'd13: body = arith(AL0, LANE_COPY, LEN_M, IN1_Y, 11'd0, 11'd0, IN0_Y);
      PC_VERIFY + 10'd14: body = call(PC_ECDH + 10'd9, PC_ECDH + 10'd33) | after(W_AL0);
      PC_VERIFY + 10'd15: body = stm(XS, SCR_QX, LEN_M) | after(W_LANES);
      PC_VERIFY + 10'd16: body = stm(YS, SCR_QY, LEN_M);

      // r and s in [1, n - 1], both 1 after a rejection
      PC_VERIFY + 10'd17: body = ldc(RN, `RPK_EK_N);
      PC_VERIFY + 10'd18: body = ldm(VSR, IN2, LEN_M);
      PC_VERIFY + 10'd19: body = ldm(VSS, IN2_S, LEN_M);
      PC_VERIFY + 10'd20:
      body = arith(AL0, LANE_CONST, LEN_M, 11'd0, 11'd0, 11'd0, SCR_ONE) | imm(`RPK_EIMM_ONE) |
          after(W_FX);
      PC_VERIFY + 10'd21:
      body = fl(FL0, CMP, 5'd0, VSR, RN) | check(`RPK_ECHK_SCALAR, `RPK_ECOND_LT);
      PC_VERIFY + 10'd22:
      body = fl(FL1, CMP, 5'd0, VSR, ZERO) | check(`RPK_ECHK_SCALAR, `RPK_ECOND_NE);
      PC_VERIFY + 10'd23:
      body = fl(FL0, CMP, 5'd0, VSS, RN) | check(`RPK_ECHK_SCALAR, `RPK_ECOND_LT);
      PC_VERIFY + 10'd24:
      body = fl(FL1, CMP, 5'd0, VSS, ZERO) | check(`RPK_ECHK_SCALAR, `RPK_ECOND_NE);
      PC_VERIFY + 10'd25: body = ldm(I1, SCR_ONE, LEN_ONE) | after(W_AL0);
      PC_VERIFY + 10'd26:
      body = fl(FL0, SEL, VRV, VSR, I1) | swap(`RPK_ESW_REJECT) | after(W_FX | W_LANES);
      PC_VERIFY + 10'd27: body = fl(FL1, SEL, VSV, VSS, I1) | swap(`RPK_ESW_REJECT);
      PC_VERIFY + 10'd28: body = stm(VRV, SCR_RV, LEN_M) | after(W_LANES);

      // e from the digest, as for a signature
      PC_VERIFY + 10'd29: body = ldm(EH, SCR_F + 11'd1, LEN_M);
      PC_VERIFY + 10'd30: body = ldm(EL, SCR_F, LEN_ONE);
      PC_VERIFY + 10'd31: body = loop(`RPK_ELOOP_SHIFT) | after(W_FX);
      PC_VERIFY + 10'd32: body = fl(FL0, ADDI, EH, EH, EH);
      PC_VERIFY + 10'd33: body = fl(FL1, ADDI, EL, EL, EL);
      PC_VERIFY + 10'd34: body = ctl(`RPK_ECTL_NEXT);
      PC_VERIFY + 10'd35: body = stm(EL, SCR_T, LEN_M) | after(W_FL1);
      PC_VERIFY + 10'd36: body = ldm(ET, SCR_T + 11'd1, LEN_ONE);
      PC_VERIFY + 10'd37: body = fl(FL0, ADDI, EV, EH, ET) | after(W_FX);
      PC_VERIFY + 10'd38: body = fl(FL0, SUB, EV, EV, RN) | MODN;

      // w = s^(n-2) on multiplier 1 by the n chain, then u1 = e w and u2 = r w
      PC_VERIFY + 10'd39: body = ldc(VR2N, `RPK_EK_R2N);
      PC_VERIFY + 10'd40: body = load(1'b1, RN, ST_N) | after(W_MM1 | W_FX);
      PC_VERIFY + 10'd41:
      body = arith(MM1, `RPK_MM_LOADW, LEN_ONE, SCR_WN, 11'd0, 11'd0, 11'd0) | after(W_FLD);
      PC_VERIFY + 10'd42: body = load(1'b1, VSV, ST_X) | after(W_MM1);
      PC_VERIFY + 10'd43: body = load(1'b1, VR2N, ST_Y);
      PC_VERIFY + 10'd44: body = mul(MM1, VSM, 5'd0, CAP_A) | after(W_MM1 | W_FLD);
      PC_VERIFY + 10'd45: body = load(1'b1, VSM, ST_ALL) | chains(`RPK_ECHAIN_N) | after(W_MM1);
      PC_VERIFY + 10'd46: body = ctl(`RPK_ECTL_NONE);
      PC_VERIFY + 10'd47: body = ctl(`RPK_ECTL_NONE);
      PC_VERIFY + 10'd48: body = load(1'b1, 5'd0, ST_Y) | xskip(`RPK_EXSKIP_NCHAIN);
      PC_VERIFY + 10'd49:
      body = mul(MM1, 5'd0, 5'd0, 2'b00) | xskip(`RPK_EXSKIP_NCHAIN) | after(W_MM1 | W_FLD);
      PC_VERIFY + 10'd50: body = ctl(`RPK_ECTL_NEXT);
      PC_VERIFY + 10'd51: body = load(1'b1, EV, ST_YA) | after(W_MM1 | W_LANES);
      PC_VERIFY + 10'd52: body = load(1'b1, VRV, ST_YB);
      PC_VERIFY + 10'd53: body = mul(MM1, U1, U2, CAP_AB) | after(W_MM1 | W_FLD);

      // u1 as the ladder's scalar with a zero top word, u2 aside, p back into multiplier 1
      PC_VERIFY + 10'd54:
      body = arith(AL0, LANE_CONST, LEN_ENT, 11'd0, 11'd0, 11'd0, SCR_K) | after(W_FX);
      PC_VERIFY + 10'd55: body = stm(U2, SCR_U2, LEN_M) | after(W_MM1 | W_AL0);
      PC_VERIFY + 10'd56: body = stm(U1, SCR_K, LEN_M);
      PC_VERIFY + 10'd57: body = load(1'b1, RP, ST_N);
      PC_VERIFY + 10'd58:
      body = arith(MM1, `RPK_MM_LOADW, LEN_ONE, SCR_W, 11'd0, 11'd0, 11'd0) | after(W_FLD | W_FX);

      // u1 G by the ladder of ecdh with z = 1
      PC_VERIFY + 10'd59: body = ldc(XS, `RPK_EK_GX_M);
      PC_VERIFY + 10'd60: body = ldc(YS, `RPK_EK_GY_M);
      PC_VERIFY + 10'd61: body = fl(FL0, COPY, RZ, I1, 5'd0);
      PC_VERIFY + 10'd62: body = call(PC_ECDH + 10'd45, PC_ECDH + 10'd62) | after(W_ALL);
      PC_VERIFY + 10'd63: body = call(PC_ECDH + 10'd68, PC_ECDH + 10'd178) | after(W_MM1 | W_LANES);
      PC_VERIFY + 10'd64: body = call(PC_ECDH + 10'd63, PC_ECDH + 10'd185);
      PC_VERIFY + 10'd65: body = stm(X0, SCR_P1X, LEN_M) | after(W_LANES | W_AL1);
      PC_VERIFY + 10'd66: body = stm(Y0, SCR_P1Y, LEN_M);
      PC_VERIFY + 10'd67: body = stm(Z0, SCR_P1Z, LEN_M);

      // u2 Q
      PC_VERIFY + 10'd68:
      body = arith(AL0, LANE_CONST, LEN_ENT, 11'd0, 11'd0, 11'd0, SCR_K) | after(W_FX);
      PC_VERIFY + 10'd69: body = arith(AL0, LANE_COPY, LEN_M, SCR_U2, 11'd0, 11'd0, SCR_K);
      PC_VERIFY + 10'd70: body = ldm(XS, SCR_QX, LEN_M) | after(W_AL0);
      PC_VERIFY + 10'd71: body = ldm(YS, SCR_QY, LEN_M);
      PC_VERIFY + 10'd72: body = ldm(RZ, SCR_ONE, LEN_ONE);
      PC_VERIFY + 10'd73: body = ldc(R2, `RPK_EK_R2P);
      PC_VERIFY + 10'd74: body = call(PC_ECDH + 10'd45, PC_ECDH + 10'd62) | after(W_ALL);
      PC_VERIFY + 10'd75: body = call(PC_ECDH + 10'd68, PC_ECDH + 10'd178) | after(W_MM1 | W_LANES);
      PC_VERIFY + 10'd76: body = call(PC_ECDH + 10'd63, PC_ECDH + 10'd185);

      // u1 G + u2 Q by one step of the ecdh ladder and the sums of Y that end it. Its sum
      // lands in R1 whatever its swap, and a short counted loop first ends the ladder's loop
      // state. The step takes Y of R0 as DYP + DYT and Y of R1 as AYP + AYT.
      PC_VERIFY + 10'd77: body = ldm(X1, SCR_P1X, LEN_M) | after(W_LANES | W_AL1);
      PC_VERIFY + 10'd78: body = ldm(AYP, SCR_P1Y, LEN_M);
      PC_VERIFY + 10'd79: body = ldm(Z1, SCR_P1Z, LEN_M);
      PC_VERIFY + 10'd80: body = fl(FL0, COPY, DYP, Y0, 5'd0);
      PC_VERIFY + 10'd81: body = fl(FL1, COPY, DYT, ZERO, 5'd0);
      PC_VERIFY + 10'd82: body = fl(FL0, COPY, AYT, ZERO, 5'd0);
      PC_VERIFY + 10'd83: body = loop(`RPK_ELOOP_SHIFT) | after(W_FX);
      PC_VERIFY + 10'd84: body = ctl(`RPK_ECTL_NEXT);
      PC_VERIFY + 10'd85: body = call(PC_ECDH + 10'd64, PC_ECDH + 10'd181);

      // x(R) by the inversion, affine and on-curve code of ecdh, whose check fails at infinity
      PC_VERIFY + 10'd86: body = fl(FL0, COPY, X0, X1, 5'd0) | after(W_ALL);
      PC_VERIFY + 10'd87: body = fl(FL1, COPY, Y0, Y1, 5'd0);
      PC_VERIFY + 10'd88: body = fl(FL0, COPY, Z0, Z1, 5'd0);
      PC_VERIFY + 10'd89: body = ldc(RN, `RPK_EK_N);
      PC_VERIFY + 10'd90: body = call(PC_ECDH + 10'd185, PC_ECDH + 10'd204) | after(W_LANES);

      // x(R) mod n = r
      PC_VERIFY + 10'd91: body = fl(FL0, SUB, VXR, XO, RN) | MODN | after(W_MM0 | W_FX);
      PC_VERIFY + 10'd92: body = ldm(VRC, SCR_RV, LEN_M);
      PC_VERIFY + 10'd93:
      body = fl(FL0, CMP, 5'd0, VXR, VRC) | check(`RPK_ECHK_RESULT, `RPK_ECOND_EQ) | after(W_FX);
      PC_VERIFY + 10'd94: body = ctl(`RPK_ECTL_END) | after(W_ALL);
      default: body = {W{1'b0}};
    endcase
  end

endmodule
