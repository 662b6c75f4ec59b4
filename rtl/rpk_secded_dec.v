`include "rpk_defs.vh"

module rpk_secded_dec (
    input  wire [`RPK_CODE_W-1:0] code,
    output wire [`RPK_WORD_W-1:0] data,
    output wire [`RPK_CODE_W-1:0] code_fixed,
    output wire                   single_err,
    output wire                   double_err
);

  localparam [`RPK_WORD_W*`RPK_ECC_W-1:0] H = `RPK_SECDED_H;

  reg [`RPK_ECC_W-1:0] syndrome;
  reg [`RPK_CODE_W-1:0] flip;
  integer i;

  // syndrome, check bits are the unit columns
  always @(*) begin
    syndrome = code[`RPK_CODE_W-1:`RPK_WORD_W];
    for (i = 0; i < `RPK_WORD_W; i = i + 1) begin
      syndrome = syndrome ^ (H[i*`RPK_ECC_W+:`RPK_ECC_W] & {`RPK_ECC_W{code[i]}});
    end
  end

  // error location
  always @(*) begin
    flip = {`RPK_CODE_W{1'b0}};
    for (i = 0; i < `RPK_WORD_W; i = i + 1) begin
      flip[i] = (syndrome == H[i*`RPK_ECC_W+:`RPK_ECC_W]);
    end
    for (i = 0; i < `RPK_ECC_W; i = i + 1) begin
      flip[`RPK_WORD_W+i] = (syndrome == ({{(`RPK_ECC_W - 1) {1'b0}}, 1'b1} << i));
    end
  end

  // odd syndromes that match no column are treated as uncorrectable
  assign single_err = |flip;
  assign double_err = (syndrome != {`RPK_ECC_W{1'b0}}) && !single_err;
  assign code_fixed = code ^ flip;
  assign data = code_fixed[`RPK_WORD_W-1:0];

endmodule
