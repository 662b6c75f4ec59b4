`include "rpk_defs.vh"

module rpk_job_spans (
    input  wire [   `RPK_OP_W-1:0] opcode,
    input  wire [`RPK_CLASS_W-1:0] class_code,
    output reg  [ `RPK_SPAN_W-1:0] t_val,
    output reg  [ `RPK_SPAN_W-1:0] t_seq
);

  localparam W = `RPK_SPAN_W;
  localparam CLASSES = 8;

  // T_SEQ of the ECC sequencer, as the specification's table gives it
  localparam [W-1:0] T_SEQ_ECDH_P256 = 24'd79334;
  localparam [W-1:0] T_SEQ_ECDH_P384 = 24'd181395;
  localparam [W-1:0] T_SEQ_ECDH_P521 = 24'd327905;
  localparam [W-1:0] T_SEQ_X25519 = 24'd101796;
  localparam [W-1:0] T_SEQ_SIGN_P256 = 24'd80953;
  localparam [W-1:0] T_SEQ_SIGN_P384 = 24'd183022;
  localparam [W-1:0] T_SEQ_SIGN_P521 = 24'd329551;
  localparam [W-1:0] T_SEQ_VERIFY_P256 = 24'd159649;
  localparam [W-1:0] T_SEQ_VERIFY_P384 = 24'd363609;
  localparam [W-1:0] T_SEQ_VERIFY_P521 = 24'd655383;
  localparam [W-1:0] T_VAL_ECC = 24'd1;

  // command latencies
  function integer ceil4;
    input integer m;
    ceil4 = (m + 3) / 4;
  endfunction

  function integer row;
    input integer m;
    row = (2 * ceil4(m) > 6) ? 2 * ceil4(m) : 6;
  endfunction

  function integer probe;
    input integer m;
    probe = m + 6;
  endfunction

  function integer cmp;
    input integer m;
    cmp = 2 * m + 6;
  endfunction

  // a compare longer than a lane command runs as two, the words above the limit second
  function integer cmp_split;
    input integer m;
    cmp_split = (m <= `RPK_MAX_M) ? cmp(m) + 1 : (cmp(`RPK_MAX_M) + 1) + (cmp(m - `RPK_MAX_M) + 1);
  endfunction

  function integer lane3;
    input integer m;
    lane3 = 3 * m + 6;
  endfunction

  function integer add3;
    input integer m;
    add3 = 4 * m + 6;
  endfunction

  function integer wmac;
    input integer m;
    wmac = 3 * m + 13;
  endfunction

  function integer load;
    input integer m;
    load = m + 4;
  endfunction

  function integer mul;
    input integer m;
    mul = m * row(m) + 2 * ceil4(m) + 14 - row(m);
  endfunction

  function integer mul_out;
    input integer m;
    mul_out = mul(m) + 2 * m + 2;
  endfunction

  function integer r2;
    input integer m;
    r2 = m * m + 4 * m + 6 + 2 * (load(m) + 1) + 7 * (mul(m) + 1);
  endfunction

  function integer r2prep;
    input integer m;
    r2prep = m * m + 5 * m + 6;
  endfunction

  function integer pair;
    input integer m;
    pair = 1 + 2 * (load(m) + 1) + (mul_out(m) + 1);
  endfunction

  function integer after;
    input integer m;
    after = 1 + (2 * m + 3) + (mul_out(m) + 1);
  endfunction

  // schedules of the RSA and DH opcodes at class l
  function integer pub_val;
    input integer l;
    pub_val = (probe(8 * l) + 1) + (cmp(8 * l) + 1) + (probe(2) + 1) + 1;
  endfunction

  function integer pub_seq;
    input integer l;
    integer m;
    begin
      m = 8 * l;
      pub_seq = 65 + (load(m) + 1) + 6 + (r2(m) + 1) + (load(m) + 1) + 18 * (mul(m) + 1) +
          (mul_out(m) + 1) + 1;
    end
  endfunction

  function integer crt_val;
    input integer l;
    integer m;
    integer h;
    begin
      m = 8 * l;
      h = 4 * l;
      crt_val = (8 * l + 8) + (probe(m) + 1) + (cmp(m) + 1) + (probe(2) + 1) + (36 * l + 7) +
          (probe(m) + 1) + 5 * (lane3(h) + 1) + 2 * (lane3(m) + 1) + 2 * (probe(h) + 1) +
          2 * ((probe(h) + 1) + (lane3(h) + 1) + (probe(h) + 1)) + (probe(h) + 1) + (cmp(h) + 1) +
          2 * ((probe(m) + 1) + (cmp(m) + 1)) + 1;
    end
  endfunction

  function integer dh_val;
    input integer l;
    integer m;
    begin
      m = 8 * l;
      dh_val = (8 * l + 8) + 2 * (probe(m) + 1) + (lane3(m) + 1) + (probe(m) + 1) + (36 * l + 7) +
          (probe(m) + 1) + 3 * (lane3(m) + 1) + (probe(m) + 1) + (lane3(m) + 1) + (probe(m) + 1) +
          2 * ((probe(m) + 1) + (cmp(m) + 1)) + 1;
    end
  endfunction

  function integer crt_seq;
    input integer l;
    integer m;
    integer k;
    integer steps;
    begin
      m = 8 * l;
      k = 4 * l;
      steps = 64 * (k + 1) + 1;
      crt_seq = 1 + (probe(1) + 1) + 3 * 65 + 2 * (load(m) + 1) + 2 * 6 + 2 * (load(m) + 1) + pair(m) +
          2 * (cmp(m) + 1) + 3 * (add3(m) + 1) + 2 * (load(m) + 1) + pair(m) + 3 * (cmp(m) + 1) +
          5 * (load(k) + 1) + 2 * 6 + 2 * (r2prep(k) + 1) + 7 * (mul(k) + 1) + 2 * after(k) +
          2 * (load(k) + 1) + (probe(2) + 1) + (probe(k) + 1) + 2 * (lane3(k) + 1) +
          4 * (wmac(k) + 1) + 2 * (cmp(k + 1) + 1) + 12 * (load(k) + 1) + after(k) + 2 * (add3(k) + 1) +
          2 * (probe(k + 2) + 1) + 1 + steps * (mul(k) + 1) + 1 + 5 * (load(k) + 1) +
          3 * (mul_out(k) + 1) + (add3(k) + 1) + k * (wmac(k) + 1) + 10 * (load(m) + 1) + 2 * 6 + 3 +
          18 * (mul(m) + 1) + after(m) + 3 * (cmp(m) + 1) + 1 + (mul(m) + 1) + (mul_out(m) + 1) + 1;
    end
  endfunction

  function integer dh_seq;
    input integer l;
    integer m;
    integer steps;
    begin
      m = 8 * l;
      steps = 64 * (m + 1) + 1;
      dh_seq = 1 + 65 + 2 * (load(m) + 1) + 2 * 6 + 2 * (load(m) + 1) + pair(m) + 2 * (cmp(m) + 1) +
          3 * (add3(m) + 1) + 2 * (load(m) + 1) + pair(m) + 3 * (cmp(m) + 1) + (r2(m) + 1) +
          (load(m) + 1) + 2 * (mul_out(m) + 1) + (probe(1) + 1) + (probe(m) + 1) + (lane3(m) + 1) +
          2 * (wmac(m) + 1) + cmp_split(m + 1) + 6 * (load(m) + 1) + (mul_out(m) + 1) +
          2 * (probe(1) + 1) + 1 + steps * (mul(m) + 1) + 1 + 7 * (load(m) + 1) + 2 * (mul(m) + 1) +
          4 * (mul_out(m) + 1) + 3 * (cmp(m) + 1) + 1;
    end
  endfunction

  // one word of each schedule per class, class 1 in the lowest
  wire [CLASSES*W-1:0] pub_val_all;
  wire [CLASSES*W-1:0] pub_seq_all;
  wire [CLASSES*W-1:0] crt_val_all;
  wire [CLASSES*W-1:0] crt_seq_all;
  wire [CLASSES*W-1:0] dh_val_all;
  wire [CLASSES*W-1:0] dh_seq_all;

  genvar l;
  generate
    for (l = 1; l <= CLASSES; l = l + 1) begin : gen_class
      localparam integer PUB_VAL = pub_val(l);
      localparam integer PUB_SEQ = pub_seq(l);
      localparam integer CRT_VAL = crt_val(l);
      localparam integer CRT_SEQ = crt_seq(l);
      localparam integer DH_VAL = dh_val(l);
      localparam integer DH_SEQ = dh_seq(l);

      assign pub_val_all[(l-1)*W+:W] = PUB_VAL[W-1:0];
      assign pub_seq_all[(l-1)*W+:W] = PUB_SEQ[W-1:0];
      assign crt_val_all[(l-1)*W+:W] = CRT_VAL[W-1:0];
      assign crt_seq_all[(l-1)*W+:W] = CRT_SEQ[W-1:0];
      assign dh_val_all[(l-1)*W+:W] = DH_VAL[W-1:0];
      assign dh_seq_all[(l-1)*W+:W] = DH_SEQ[W-1:0];
    end
  endgenerate

  // a class or curve outside the table gives 0, which no done can meet
  wire       class_in = (class_code >= `RPK_CLASS_MIN) && (class_code <= `RPK_CLASS_MAX);
  wire [2:0] index = class_code[2:0] - 3'd1;

  always @(*) begin
    t_val = {W{1'b0}};
    t_seq = {W{1'b0}};
    case (opcode)
      `RPK_OP_RSA_PUBLIC: begin
        if (class_in) begin
          t_val = pub_val_all[index*W+:W];
          t_seq = pub_seq_all[index*W+:W];
        end
      end
      `RPK_OP_RSA_CRT: begin
        if (class_in) begin
          t_val = crt_val_all[index*W+:W];
          t_seq = crt_seq_all[index*W+:W];
        end
      end
      `RPK_OP_DH_MODEXP: begin
        if (class_in) begin
          t_val = dh_val_all[index*W+:W];
          t_seq = dh_seq_all[index*W+:W];
        end
      end
      `RPK_OP_ECDH: begin
        t_val = T_VAL_ECC;
        case (class_code)
          8'd1: t_seq = T_SEQ_ECDH_P256;
          8'd2: t_seq = T_SEQ_ECDH_P384;
          8'd3: t_seq = T_SEQ_ECDH_P521;
          default: t_val = {W{1'b0}};
        endcase
      end
      `RPK_OP_X25519: begin
        t_val = T_VAL_ECC;
        case (class_code)
          8'd4: t_seq = T_SEQ_X25519;
          default: t_val = {W{1'b0}};
        endcase
      end
      `RPK_OP_ECDSA_SIGN: begin
        t_val = T_VAL_ECC;
        case (class_code)
          8'd1: t_seq = T_SEQ_SIGN_P256;
          8'd2: t_seq = T_SEQ_SIGN_P384;
          8'd3: t_seq = T_SEQ_SIGN_P521;
          default: t_val = {W{1'b0}};
        endcase
      end
      `RPK_OP_ECDSA_VERIFY: begin
        t_val = T_VAL_ECC;
        case (class_code)
          8'd1: t_seq = T_SEQ_VERIFY_P256;
          8'd2: t_seq = T_SEQ_VERIFY_P384;
          8'd3: t_seq = T_SEQ_VERIFY_P521;
          default: t_val = {W{1'b0}};
        endcase
      end
      default: ;
    endcase
  end

endmodule
