`include "rpk_defs.vh"

module rpk_eccseq_codes (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   starting,
    input  wire                   x25519,
    input  wire                   sign,
    input  wire                   verify,
    input  wire                   checking,
    input  wire [            1:0] check_group,
    input  wire                   check_ok,
    input  wire                   finishing,
    input  wire                   clean,
    output wire [`RPK_GATE_W-1:0] gate,
    output wire [`RPK_GATE_W-1:0] gate_n,
    output wire [ `RPK_ERR_W-1:0] err,
    output wire                   point_bad_t,
    output wire                   point_bad_f,
    output wire                   reject_t,
    output wire                   reject_f,
    output wire                   scalar_bad_t,
    output wire                   scalar_bad_f,
    output wire                   point_pass,
    output wire                   code_mismatch
);

  localparam CODE_W = `RPK_ECODE_W;
  localparam [CODE_W-1:0] PASS = `RPK_ECODE_PASS;
  localparam [CODE_W-1:0] FAIL = `RPK_ECODE_FAIL;

  // check codes of the point, the scalar and the result, with complements;
  // group 0 is no check and stays failed
  reg [     CODE_W-1:0] code_reg     [0:3];
  reg [     CODE_W-1:0] code_n_reg   [0:3];
  reg [            3:0] failed_reg;
  reg [`RPK_GATE_W-1:0] gate_reg;
  reg [`RPK_GATE_W-1:0] gate_n_reg;
  reg [ `RPK_ERR_W-1:0] err_reg;
  reg                   sign_reg;
  reg                   sign_n_reg;
  reg                   verify_reg;
  reg                   verify_n_reg;

  assign code_mismatch = (code_reg[1] != ~code_n_reg[1]) || (code_reg[2] != ~code_n_reg[2]) ||
                         (code_reg[3] != ~code_n_reg[3]) || (sign_reg != !sign_n_reg) ||
                         (verify_reg != !verify_n_reg);

  // a group passes once a compare of it passed and none failed; the groups
  // that x25519 lacks pass from its start
  integer g;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (g = 0; g <= 3; g = g + 1) begin
        code_reg[g]   <= FAIL;
        code_n_reg[g] <= ~FAIL;
      end
      failed_reg <= 4'b1111;
    end else if (starting) begin
      for (g = 0; g <= 3; g = g + 1) begin
        code_reg[g]   <= FAIL;
        code_n_reg[g] <= ~FAIL;
      end
      failed_reg <= 4'b0000;
      if (x25519) begin
        code_reg[`RPK_ECHK_POINT]    <= PASS;
        code_n_reg[`RPK_ECHK_POINT]  <= ~PASS;
        code_reg[`RPK_ECHK_SCALAR]   <= PASS;
        code_n_reg[`RPK_ECHK_SCALAR] <= ~PASS;
      end
    end else if (checking) begin
      code_reg[check_group]   <= (check_ok && !failed_reg[check_group]) ? PASS : FAIL;
      code_n_reg[check_group] <= (check_ok && !failed_reg[check_group]) ? ~PASS : ~FAIL;
      failed_reg[check_group] <= failed_reg[check_group] || !check_ok;
    end
  end

  // rails of the rejected point and of a rejected point or scalar
  assign scalar_bad_t = (code_reg[`RPK_ECHK_SCALAR] != PASS);
  assign scalar_bad_f = (code_n_reg[`RPK_ECHK_SCALAR] == ~PASS);

  assign point_bad_t = (code_reg[`RPK_ECHK_POINT] != PASS);
  assign point_bad_f = (code_n_reg[`RPK_ECHK_POINT] == ~PASS);
  assign reject_t = point_bad_t || scalar_bad_t;
  assign reject_f = point_bad_f && scalar_bad_f;
  assign point_pass = (code_reg[`RPK_ECHK_POINT] == PASS);

  // release gate, each rail from its own copy of the codes
  wire all_pass = (code_reg[1] == PASS) && (code_reg[2] == PASS) && (code_reg[3] == PASS) && clean;
  wire all_pass_n = (code_n_reg[1] == ~PASS) && (code_n_reg[2] == ~PASS) &&
                    (code_n_reg[3] == ~PASS) && clean;

  // The point group of ecdsa_sign holds r != 0 and s != 0, and its scalar group the
  // range of d. The scalar group of ecdsa_verify holds the range of r and s.
  wire result_bad = (code_reg[`RPK_ECHK_RESULT] != PASS);

  always @(posedge clk) begin
    if (!rst_n) begin
      sign_reg     <= 1'b0;
      sign_n_reg   <= 1'b1;
      verify_reg   <= 1'b0;
      verify_n_reg <= 1'b1;
    end else if (starting) begin
      sign_reg     <= sign;
      sign_n_reg   <= !sign;
      verify_reg   <= verify;
      verify_n_reg <= !verify;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      gate_reg   <= `RPK_GATE_SHUT;
      gate_n_reg <= ~`RPK_GATE_SHUT;
      err_reg    <= `RPK_ERR_CHECK;
    end else if (starting) begin
      gate_reg   <= `RPK_GATE_SHUT;
      gate_n_reg <= ~`RPK_GATE_SHUT;
      err_reg    <= `RPK_ERR_CHECK;
    end else if (finishing) begin
      gate_reg   <= all_pass ? `RPK_GATE_OPEN : `RPK_GATE_SHUT;
      gate_n_reg <= all_pass_n ? ~`RPK_GATE_OPEN : ~`RPK_GATE_SHUT;
      if (sign_reg && scalar_bad_t) begin
        err_reg <= `RPK_ERR_BAD_SCALAR;
      end else if (sign_reg && point_bad_t) begin
        err_reg <= `RPK_ERR_BAD_NONCE;
      end else if (point_bad_t) begin
        err_reg <= `RPK_ERR_BAD_POINT;
      end else if (verify_reg && (scalar_bad_t || result_bad)) begin
        err_reg <= `RPK_ERR_BAD_SIGNATURE;
      end else if (scalar_bad_t) begin
        err_reg <= `RPK_ERR_BAD_SCALAR;
      end else if (!all_pass) begin
        err_reg <= `RPK_ERR_CHECK;
      end else begin
        err_reg <= `RPK_ERR_OK;
      end
    end
  end

  assign gate = gate_reg;
  assign gate_n = gate_n_reg;
  assign err = err_reg;

endmodule
