  // each program ROM uses a part of these declarations
  /* verilator lint_off UNUSEDPARAM */
  localparam W = `RPK_EI_W;
  localparam AW = `RPK_OPM_AW;

  // entry points
  localparam [`RPK_EPC_W-1:0] PC_ECDH = `RPK_EPC_ECDH;
  localparam [`RPK_EPC_W-1:0] PC_X25519 = `RPK_EPC_X25519;
  localparam [`RPK_EPC_W-1:0] PC_SIGN = `RPK_EPC_SIGN;
  localparam [`RPK_EPC_W-1:0] PC_VERIFY = `RPK_EPC_VERIFY;

  // units
  localparam [3:0] MM0 = `RPK_EU_MM0;
  localparam [3:0] MM1 = `RPK_EU_MM1;
  localparam [3:0] AL0 = `RPK_EU_AL0;
  localparam [3:0] AL1 = `RPK_EU_AL1;
  localparam [3:0] CONST = `RPK_EU_CONST;
  localparam [3:0] KEY = `RPK_EU_KEY;
  localparam [3:0] FL0 = `RPK_EU_FL0;
  localparam [3:0] FL1 = `RPK_EU_FL1;
  localparam [3:0] FX = `RPK_EU_FX;
  localparam [3:0] FLD = `RPK_EU_FLD;
  localparam [3:0] NONE = `RPK_EU_NONE;

  // wait masks
  localparam [`RPK_EUNITS-1:0] W_MM0 = 10'd1 << `RPK_EU_MM0;
  localparam [`RPK_EUNITS-1:0] W_MM1 = 10'd1 << `RPK_EU_MM1;
  localparam [`RPK_EUNITS-1:0] W_AL0 = 10'd1 << `RPK_EU_AL0;
  localparam [`RPK_EUNITS-1:0] W_AL1 = 10'd1 << `RPK_EU_AL1;
  localparam [`RPK_EUNITS-1:0] W_CONST = 10'd1 << `RPK_EU_CONST;
  localparam [`RPK_EUNITS-1:0] W_KEY = 10'd1 << `RPK_EU_KEY;
  localparam [`RPK_EUNITS-1:0] W_FL0 = 10'd1 << `RPK_EU_FL0;
  localparam [`RPK_EUNITS-1:0] W_FL1 = 10'd1 << `RPK_EU_FL1;
  localparam [`RPK_EUNITS-1:0] W_FX = 10'd1 << `RPK_EU_FX;
  localparam [`RPK_EUNITS-1:0] W_FLD = 10'd1 << `RPK_EU_FLD;
  localparam [`RPK_EUNITS-1:0] W_LANES = W_FL0 | W_FL1;
  localparam [`RPK_EUNITS-1:0] W_MMS = W_MM0 | W_MM1;
  localparam [`RPK_EUNITS-1:0] W_ALL = 10'h3ff;

  // operations
  localparam [3:0] ADD = `RPK_FOP_ADD;
  localparam [3:0] SUB = `RPK_FOP_SUB;
  localparam [3:0] CMP = `RPK_FOP_CMP;
  localparam [3:0] COPY = `RPK_FOP_COPY;
  localparam [3:0] SEL = `RPK_FOP_SEL;
  localparam [3:0] CSWAP = `RPK_FOP_CSWAP;
  localparam [3:0] ADDI = `RPK_FOP_ADDI;
  localparam [3:0] SUBI = `RPK_FOP_SUBI;
  localparam [3:0] KEY_PUB = `RPK_KEY_PUB;
  localparam [3:0] KEY_SEC = `RPK_KEY_SEC;
  localparam [3:0] LANE_SEL = `RPK_LANE_SEL;
  localparam [3:0] LANE_PROBE = `RPK_LANE_PROBE;
  localparam [3:0] LANE_CONST = `RPK_LANE_CONST;
  localparam [3:0] LANE_ENT = `RPK_LANE_ENT;
  localparam [3:0] WMAC = `RPK_CONST_WMAC;
  localparam [3:0] LANE_COPY = `RPK_LANE_COPY;
  localparam [3:0] LANE_DBL = `RPK_LANE_DBL;
  localparam [3:0] LANE_MODADD = `RPK_LANE_MODADD;

  // lengths
  localparam [2:0] LEN_M = `RPK_ELEN_M;
  localparam [2:0] LEN_ENT = `RPK_ELEN_ENT;
  localparam [2:0] LEN_ONE = `RPK_ELEN_ONE;
  localparam [2:0] LEN_BLIND = `RPK_ELEN_BLIND;
  localparam [2:0] LEN_K = `RPK_ELEN_K;
  localparam [2:0] LEN_BLINDED = `RPK_ELEN_BLINDED;

  // multiplier stores
  localparam [4:0] ST_N = 5'd1 << `RPK_SEL_N;
  localparam [4:0] ST_XA = 5'd1 << `RPK_SEL_XA;
  localparam [4:0] ST_YA = 5'd1 << `RPK_SEL_YA;
  localparam [4:0] ST_XB = 5'd1 << `RPK_SEL_XB;
  localparam [4:0] ST_YB = 5'd1 << `RPK_SEL_YB;
  localparam [4:0] ST_A = ST_XA | ST_YA;
  localparam [4:0] ST_B = ST_XB | ST_YB;
  localparam [4:0] ST_X = ST_XA | ST_XB;
  localparam [4:0] ST_Y = ST_YA | ST_YB;
  localparam [4:0] ST_ALL = ST_A | ST_B;

  // captured contexts
  localparam [1:0] CAP_A = 2'b01;
  localparam [1:0] CAP_AB = 2'b11;

  // operand memory
  localparam [AW-1:0] IN0 = `RPK_LAY_ECC_IN0;
  localparam [AW-1:0] IN0_Y = `RPK_LAY_ECC_IN0 + `RPK_LAY_ECC_Y;
  localparam [AW-1:0] KEYV = `RPK_LAY_ECC_KEY;
  localparam [AW-1:0] RES = `RPK_LAY_ECC_RES;
  localparam [AW-1:0] ENT = `RPK_LAY_ECC_ENT;
  localparam [AW-1:0] ENT_Z = `RPK_LAY_ECC_ENT + 11'd1;
  localparam [AW-1:0] SCR_W = `RPK_LAY_ECC_SCR_W;
  localparam [AW-1:0] SCR_ONE = `RPK_LAY_ECC_SCR_ONE;
  localparam [AW-1:0] SCR_D = `RPK_LAY_ECC_SCR_D;
  localparam [AW-1:0] SCR_BLIND = `RPK_LAY_ECC_SCR_BLIND;
  localparam [AW-1:0] SCR_K = `RPK_LAY_ECC_SCR_K;
  localparam [AW-1:0] RES_S = `RPK_LAY_ECC_RES + `RPK_LAY_ECC_Y;
  localparam [AW-1:0] ENT_C = `RPK_LAY_ECC_ENT_C;
  localparam [AW-1:0] SCR_WN = `RPK_LAY_ECC_SCR_WN;
  localparam [AW-1:0] SCR_NM1 = `RPK_LAY_ECC_SCR_NM1;
  localparam [AW-1:0] SCR_ACC = `RPK_LAY_ECC_SCR_ACC;
  localparam [AW-1:0] SCR_CW = `RPK_LAY_ECC_SCR_CW;
  localparam [AW-1:0] SCR_T = `RPK_LAY_ECC_SCR_T;
  localparam [AW-1:0] SCR_E = `RPK_LAY_ECC_SCR_E;
  localparam [AW-1:0] SCR_KN = `RPK_LAY_ECC_SCR_KN;
  localparam [AW-1:0] IN1 = `RPK_LAY_ECC_IN1;
  localparam [AW-1:0] IN1_Y = `RPK_LAY_ECC_IN1 + `RPK_LAY_ECC_Y;
  localparam [AW-1:0] IN2 = `RPK_LAY_ECC_IN2;
  localparam [AW-1:0] IN2_S = `RPK_LAY_ECC_IN2 + `RPK_LAY_ECC_Y;
  localparam [AW-1:0] SCR_F = `RPK_LAY_ECC_SCR_NM1;
  localparam [AW-1:0] SCR_QX = `RPK_LAY_ECC_SCR_ACC;
  localparam [AW-1:0] SCR_QY = `RPK_LAY_ECC_SCR_CW;
  localparam [AW-1:0] SCR_RV = `RPK_LAY_ECC_SCR_E;
  localparam [AW-1:0] SCR_U2 = `RPK_LAY_ECC_SCR_KN;
  localparam [AW-1:0] SCR_P1X = `RPK_LAY_ECC_SCR_P1;
  localparam [AW-1:0] SCR_P1Y = `RPK_LAY_ECC_SCR_P1 + 11'd16;
  localparam [AW-1:0] SCR_P1Z = `RPK_LAY_ECC_SCR_P1 + 11'd32;

  // field registers kept through a job
  localparam [4:0] RP = 5'd0;
  localparam [4:0] RB = 5'd1;
  localparam [4:0] ZERO = 5'd2;
  localparam [4:0] ONE = 5'd3;
  localparam [4:0] X0 = 5'd4;
  localparam [4:0] Y0 = 5'd5;
  localparam [4:0] Z0 = 5'd6;
  localparam [4:0] X1 = 5'd7;
  localparam [4:0] Y1 = 5'd8;
  localparam [4:0] Z1 = 5'd9;

  // prologue and epilogue of ecdh
  localparam [4:0] TW = 5'd10;
  localparam [4:0] QX = 5'd11;
  localparam [4:0] QY = 5'd12;
  localparam [4:0] R2 = 5'd13;
  localparam [4:0] XM = 5'd14;
  localparam [4:0] YM = 5'd15;
  localparam [4:0] GXM = 5'd16;
  localparam [4:0] GYM = 5'd17;
  localparam [4:0] XX = 5'd18;
  localparam [4:0] YY = 5'd19;
  localparam [4:0] XXX = 5'd20;
  localparam [4:0] LIN = 5'd21;
  localparam [4:0] RHS = 5'd22;
  localparam [4:0] XS = 5'd23;
  localparam [4:0] YS = 5'd24;
  localparam [4:0] RN = 5'd25;
  localparam [4:0] RD = 5'd26;
  localparam [4:0] RZ = 5'd27;
  localparam [4:0] BL = 5'd28;
  localparam [4:0] KB = 5'd28;
  localparam [4:0] PAD = 5'd30;
  localparam [4:0] XA = 5'd10;
  localparam [4:0] YA = 5'd11;
  localparam [4:0] XO = 5'd12;

  // ladder step of ecdh, A for the addition R0 + R1 and D for the doubling 2 R0.
  // Values whose lives do not overlap share a register. DYP, DYT, AYP and AYT live on
  // into the next step, which adds them into Y0 and Y1.
  localparam [4:0] AS1 = 5'd10;
  localparam [4:0] AX3 = 5'd10;
  localparam [4:0] AX3T = 5'd10;
  localparam [4:0] AXZ = 5'd10;
  localparam [4:0] AY3 = 5'd10;
  localparam [4:0] AZ3F = 5'd10;
  localparam [4:0] DYT = 5'd10;
  localparam [4:0] AS2 = 5'd11;
  localparam [4:0] AYT = 5'd11;
  localparam [4:0] DXZ2 = 5'd11;
  localparam [4:0] DY3 = 5'd11;
  localparam [4:0] DY3F = 5'd11;
  localparam [4:0] DY3T = 5'd11;
  localparam [4:0] AY3F = 5'd12;
  localparam [4:0] AYP = 5'd12;
  localparam [4:0] AYY = 5'd12;
  localparam [4:0] DZS = 5'd12;
  localparam [4:0] DZS2 = 5'd12;
  localparam [4:0] DT0 = 5'd13;
  localparam [4:0] DT0E = 5'd13;
  localparam [4:0] DXS = 5'd13;
  localparam [4:0] DYP = 5'd13;
  localparam [4:0] DYY = 5'd13;
  localparam [4:0] AS3 = 5'd14;
  localparam [4:0] AS5 = 5'd14;
  localparam [4:0] AXT = 5'd14;
  localparam [4:0] AXZS = 5'd14;
  localparam [4:0] DZ3 = 5'd14;
  localparam [4:0] DZ3C = 5'd14;
  localparam [4:0] DZ3F = 5'd14;
  localparam [4:0] ABY = 5'd15;
  localparam [4:0] AY3B = 5'd15;
  localparam [4:0] DXT = 5'd15;
  localparam [4:0] DXZ = 5'd15;
  localparam [4:0] DZ2 = 5'd15;
  localparam [4:0] DZ3T = 5'd15;
  localparam [4:0] AXX = 5'd16;
  localparam [4:0] AY3C = 5'd16;
  localparam [4:0] AZT = 5'd16;
  localparam [4:0] DZ3D = 5'd16;
  localparam [4:0] AS6 = 5'd17;
  localparam [4:0] DT0D = 5'd17;
  localparam [4:0] DXX = 5'd17;
  localparam [4:0] AT4 = 5'd18;
  localparam [4:0] AYZS = 5'd18;
  localparam [4:0] AZP = 5'd18;
  localparam [4:0] AZZ = 5'd18;
  localparam [4:0] AXP = 5'd19;
  localparam [4:0] DZZ = 5'd19;
  localparam [4:0] AS4 = 5'd20;
  localparam [4:0] AYZ = 5'd20;
  localparam [4:0] AT3 = 5'd21;
  localparam [4:0] AXY = 5'd21;
  localparam [4:0] AT0 = 5'd22;
  localparam [4:0] AT0D = 5'd22;
  localparam [4:0] ABZ = 5'd23;
  localparam [4:0] DX3 = 5'd23;
  localparam [4:0] DY3D = 5'd23;
  localparam [4:0] AX3D = 5'd24;
  localparam [4:0] AX3F = 5'd24;
  localparam [4:0] DBZ = 5'd24;
  localparam [4:0] AT0E = 5'd25;
  localparam [4:0] AY3D = 5'd25;
  localparam [4:0] DBX = 5'd25;
  localparam [4:0] AZ2 = 5'd26;
  localparam [4:0] AZ3T = 5'd26;
  localparam [4:0] DXP = 5'd26;
  localparam [4:0] AXYS = 5'd27;
  localparam [4:0] DZP = 5'd27;
  localparam [4:0] DXY = 5'd28;
  localparam [4:0] DYZ = 5'd29;

  // x25519: u in the montgomery domain, integer constants of the clamp
  localparam [4:0] UM = 5'd5;
  localparam [4:0] AM = 5'd8;
  localparam [4:0] RU = 5'd11;
  localparam [4:0] RK = 5'd12;
  localparam [4:0] PM2 = 5'd14;
  localparam [4:0] NINE = 5'd15;
  localparam [4:0] C2 = 5'd16;
  localparam [4:0] C4 = 5'd17;
  localparam [4:0] C8 = 5'd18;
  localparam [4:0] C1 = 5'd19;
  localparam [4:0] C19 = 5'd20;
  localparam [4:0] T255 = 5'd21;
  localparam [4:0] T254 = 5'd22;
  localparam [4:0] PICK = 5'd23;
  localparam [4:0] KC = 5'd24;
  localparam [4:0] UM0 = 5'd25;
  localparam [4:0] C19M = 5'd26;

  // x25519 ladder step after RFC 7748, X0 Z0 is (x_2, z_2) and X1 Z1 is (x_3, z_3)
  localparam [4:0] VA = 5'd10;
  localparam [4:0] VB = 5'd11;
  localparam [4:0] VC = 5'd12;
  localparam [4:0] VD = 5'd13;
  localparam [4:0] AA = 5'd14;
  localparam [4:0] BB = 5'd15;
  localparam [4:0] DA = 5'd16;
  localparam [4:0] CB = 5'd17;
  localparam [4:0] EE = 5'd18;
  localparam [4:0] AE = 5'd19;
  localparam [4:0] SS = 5'd20;
  localparam [4:0] DF = 5'd21;
  localparam [4:0] VV = 5'd22;
  localparam [4:0] DF2 = 5'd23;

  // relation of the final pair and u
  localparam [4:0] T1 = 5'd10;
  localparam [4:0] T2 = 5'd11;
  localparam [4:0] T3 = 5'd12;
  localparam [4:0] T4 = 5'd13;
  localparam [4:0] RA = 5'd14;
  localparam [4:0] RS = 5'd15;
  localparam [4:0] RC = 5'd16;
  localparam [4:0] RD2 = 5'd17;
  localparam [4:0] Q1 = 5'd18;
  localparam [4:0] Q2 = 5'd19;
  localparam [4:0] Q3 = 5'd20;
  localparam [4:0] Q4 = 5'd21;
  localparam [4:0] Q5 = 5'd22;
  localparam [4:0] Q6 = 5'd23;
  localparam [4:0] QS = 5'd24;
  localparam [4:0] TU = 5'd25;
  localparam [4:0] TR = 5'd26;
  localparam [4:0] REL = 5'd27;

  // checks of x in ecdh and x25519, and the x25519 copies of X0 and Z0 before its relation check
  localparam [4:0] XB = 5'd28;
  localparam [4:0] CX = 5'd15;
  localparam [4:0] CO = 5'd16;
  localparam [4:0] XC = 5'd29;
  localparam [4:0] ZC = 5'd31;

  // ecdsa_sign before the ladder: digest, nonce and range of d
  localparam [4:0] SWN = 5'd11;
  localparam [4:0] EH = 5'd12;
  localparam [4:0] EL = 5'd14;
  localparam [4:0] ET = 5'd15;
  localparam [4:0] EV = 5'd16;
  localparam [4:0] I1 = 5'd17;
  localparam [4:0] NM1 = 5'd18;
  localparam [4:0] KK = 5'd19;

  // ecdsa_sign after the ladder: k^-1 beside 1/Z, then r, s and their check
  localparam [4:0] R2N = 5'd26;
  localparam [4:0] KN = 5'd28;
  localparam [4:0] KM = 5'd29;
  localparam [4:0] SR = 5'd31;
  localparam [4:0] SD = 5'd13;
  localparam [4:0] SE = 5'd14;
  localparam [4:0] ONN = 5'd15;
  localparam [4:0] KIM = 5'd16;
  localparam [4:0] RM = 5'd17;
  localparam [4:0] RDP = 5'd18;
  localparam [4:0] WS = 5'd19;
  localparam [4:0] SG = 5'd20;
  localparam [4:0] K2 = 5'd21;
  localparam [4:0] D2 = 5'd22;
  localparam [4:0] E2 = 5'd23;
  localparam [4:0] R2R = 5'd24;
  localparam [4:0] LHS = 5'd27;
  localparam [4:0] RDC = 5'd28;
  localparam [4:0] E2R = 5'd30;
  localparam [4:0] CHK = 5'd11;
  localparam [4:0] S2R = 5'd25;
  localparam [4:0] RNX = 5'd12;
  localparam [4:0] XR2 = 5'd29;
  localparam [4:0] RR2 = 5'd9;

  // ecdsa_verify: r and s as read and as used, w = s^-1, u1 and u2
  localparam [4:0] VSR = 5'd26;
  localparam [4:0] VSS = 5'd28;
  localparam [4:0] VRV = 5'd29;
  localparam [4:0] VSV = 5'd30;
  localparam [4:0] VR2N = 5'd31;
  localparam [4:0] VSM = 5'd18;
  localparam [4:0] U1 = 5'd19;
  localparam [4:0] U2 = 5'd20;
  localparam [4:0] VXR = 5'd31;
  localparam [4:0] VRC = 5'd26;

  // inversion chains, whose x of the p chain is Z0; second formation of a blinded scalar
  localparam [4:0] NX = 5'd18;
  localparam [4:0] KF1 = 5'd29;
  localparam [4:0] KF2 = 5'd31;
  localparam [AW-1:0] SCR_K2 = `RPK_LAY_ECC_SCR_K2;

  // nonce fold: F and 2^s, 2^(64m) - (n - 1)
  localparam [4:0] FC = 5'd20;
  localparam [4:0] NG = 5'd21;
  localparam [AW-1:0] SCR_NEG = `RPK_LAY_ECC_SCR_NEG;

  // instruction builders
  function [W-1:0] fl;
    input [3:0] unit;
    input [3:0] op;
    input [4:0] d;
    input [4:0] a;
    input [4:0] b;
    begin
      fl = {W{1'b0}};
      fl[`RPK_EI_UNIT] = unit;
      fl[`RPK_EI_OP] = op;
      fl[`RPK_EI_LEN] = LEN_M;
      fl[`RPK_EI_D] = {6'd0, d};
      fl[`RPK_EI_A] = {6'd0, a};
      fl[`RPK_EI_B] = {6'd0, b};
    end
  endfunction

  function [W-1:0] ldm;
    input [4:0] d;
    input [AW-1:0] addr;
    input [2:0] len;
    begin
      ldm = fl(FX, `RPK_FOP_LDM, d, 5'd0, 5'd0);
      ldm[`RPK_EI_N] = addr;
      ldm[`RPK_EI_LEN] = len;
    end
  endfunction

  function [W-1:0] stm;
    input [4:0] a;
    input [AW-1:0] addr;
    input [2:0] len;
    begin
      stm = fl(FX, `RPK_FOP_STM, 5'd0, a, 5'd0);
      stm[`RPK_EI_N] = addr;
      stm[`RPK_EI_LEN] = len;
    end
  endfunction

  function [W-1:0] ldc;
    input [4:0] d;
    input [3:0] k;
    begin
      ldc = fl(FX, `RPK_FOP_LDC, d, 5'd0, 5'd0);
      ldc[`RPK_EI_K] = k;
    end
  endfunction

  function [W-1:0] setmod;
    input [3:0] k;
    input modn;
    begin
      setmod = fl(FX, `RPK_FOP_SETMOD, 5'd0, 5'd0, 5'd0);
      setmod[`RPK_EI_K] = k;
      setmod[`RPK_EI_MODN] = modn;
    end
  endfunction

  function [W-1:0] load;
    input mm;
    input [4:0] a;
    input [4:0] stores;
    begin
      load = fl(FLD, `RPK_FOP_LOAD, 5'd0, a, 5'd0);
      load[`RPK_EI_MM] = mm;
      load[`RPK_EI_SEL] = stores;
    end
  endfunction

  // product of both contexts, captured into the file
  function [W-1:0] mul;
    input [3:0] mm;
    input [4:0] cap_a;
    input [4:0] cap_b;
    input [1:0] en;
    begin
      mul = fl(mm, `RPK_MM_MUL, cap_a, 5'd0, cap_b);
      mul[`RPK_EI_CAP] = en;
    end
  endfunction

  function [W-1:0] arith;
    input [3:0] unit;
    input [3:0] op;
    input [2:0] len;
    input [AW-1:0] a;
    input [AW-1:0] b;
    input [AW-1:0] n;
    input [AW-1:0] d;
    begin
      arith = {W{1'b0}};
      arith[`RPK_EI_UNIT] = unit;
      arith[`RPK_EI_OP] = op;
      arith[`RPK_EI_LEN] = len;
      arith[`RPK_EI_A] = a;
      arith[`RPK_EI_B] = b;
      arith[`RPK_EI_N] = n;
      arith[`RPK_EI_D] = d;
    end
  endfunction

  function [W-1:0] ctl;
    input [2:0] op;
    begin
      ctl = {W{1'b0}};
      ctl[`RPK_EI_UNIT] = NONE;
      ctl[`RPK_EI_CTL] = op;
    end
  endfunction

  // modifiers, or'ed into an instruction
  function [W-1:0] after;
    input [`RPK_EUNITS-1:0] mask;
    begin
      after = {W{1'b0}};
      after[`RPK_EI_WAIT] = mask;
    end
  endfunction

  // waits for the older of the two products of each multiplier in mask. It
  // takes the same unit masks as after, of which only the multipliers' bits apply
  /* verilator lint_off UNUSEDSIGNAL */
  function [W-1:0] older;
    input [`RPK_EUNITS-1:0] mask;
    begin
      older = {W{1'b0}};
      older[`RPK_EI_OLDER] = mask[1:0];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function [W-1:0] swap;
    input [2:0] source;
    begin
      swap = {W{1'b0}};
      swap[`RPK_EI_SWAP] = source;
    end
  endfunction

  function [W-1:0] check;
    input [1:0] group;
    input [1:0] cond;
    begin
      check = {W{1'b0}};
      check[`RPK_EI_CHK] = group;
      check[`RPK_EI_COND] = cond;
    end
  endfunction

  function [W-1:0] kbit;
    input [2:0] index;
    begin
      kbit = {W{1'b0}};
      kbit[`RPK_EI_SWAP] = `RPK_ESW_KBIT;
      kbit[`RPK_EI_BIT] = index;
    end
  endfunction

  function [W-1:0] probe;
    input [2:0] kind;
    begin
      probe = {W{1'b0}};
      probe[`RPK_EI_PCAP] = kind;
    end
  endfunction

  function [W-1:0] skip;
    input [1:0] cond;
    begin
      skip = {W{1'b0}};
      skip[`RPK_EI_SKIP] = cond;
    end
  endfunction

  function [W-1:0] offset;
    input [1:0] kind;
    begin
      offset = {W{1'b0}};
      offset[`RPK_EI_OFF] = kind;
    end
  endfunction

  function [W-1:0] imm;
    input [1:0] source;
    begin
      imm = {W{1'b0}};
      imm[`RPK_EI_IMM] = source;
    end
  endfunction

  function [W-1:0] length;
    input [2:0] len;
    begin
      length = {W{1'b0}};
      length[`RPK_EI_LEN] = len;
    end
  endfunction

  function [W-1:0] yone;
    input [1:0] contexts;
    begin
      yone = {W{1'b0}};
      yone[`RPK_EI_YONE] = contexts;
    end
  endfunction

  function [W-1:0] xskip;
    input [1:0] cond;
    begin
      xskip = {W{1'b0}};
      xskip[`RPK_EI_XSKIP] = cond;
    end
  endfunction

  // enters the inversion loop over the rounds of the chains named by kind
  function [W-1:0] chains;
    input [3:0] kind;
    begin
      chains = {W{1'b0}};
      chains[`RPK_EI_CTL] = `RPK_ECTL_FERMAT;
      chains[`RPK_EI_K] = kind;
    end
  endfunction

  function [W-1:0] loop;
    input [3:0] kind;
    begin
      loop = ctl(`RPK_ECTL_LOOP);
      loop[`RPK_EI_K] = kind;
    end
  endfunction

  // runs the other program from target until it would reach exit
  function [W-1:0] call;
    input [`RPK_EPC_W-1:0] target;
    input [`RPK_EPC_W-1:0] exit;
    begin
      call = ctl(`RPK_ECTL_CALL);
      call[`RPK_EI_A] = {{(AW - `RPK_EPC_W) {1'b0}}, target};
      call[`RPK_EI_B] = {{(AW - `RPK_EPC_W) {1'b0}}, exit};
    end
  endfunction

  localparam [W-1:0] MODN = {{(W - `RPK_EI_MODN - 1) {1'b0}}, 1'b1, {`RPK_EI_MODN{1'b0}}};

  localparam [W-1:0] SHIFT = {{(W - `RPK_EI_SHIFT - 1) {1'b0}}, 1'b1, {`RPK_EI_SHIFT{1'b0}}};
  /* verilator lint_on UNUSEDPARAM */
