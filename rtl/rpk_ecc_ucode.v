`include "rpk_defs.vh"

module rpk_ecc_ucode (
    input  wire [`RPK_EPC_W-1:0] pc,
    output wire [   `RPK_EI_W:0] word
);

  wire [`RPK_EI_W-1:0] ecdh_body;
  wire [`RPK_EI_W-1:0] x25519_body;
  wire [`RPK_EI_W-1:0] sign_body;
  wire [`RPK_EI_W-1:0] verify_body;
  reg  [`RPK_EI_W-1:0] body;

  rpk_ecc_ucode_ecdh u_ecdh (
      .pc  (pc),
      .body(ecdh_body)
  );

  rpk_ecc_ucode_x25519 u_x25519 (
      .pc  (pc),
      .body(x25519_body)
  );

  rpk_ecc_ucode_sign u_sign (
      .pc  (pc),
      .body(sign_body)
  );

  rpk_ecc_ucode_verify u_verify (
      .pc  (pc),
      .body(verify_body)
  );

  // each program holds a quarter of the address space
  always @(*) begin
    case (pc[`RPK_EPC_W-1:`RPK_EPC_W-2])
      2'd0: body = ecdh_body;
      2'd1: body = x25519_body;
      2'd2: body = sign_body;
      default: body = verify_body;
    endcase
  end

  // odd parity, so an all-zero word is caught
  assign word = {~^body, body};

endmodule
