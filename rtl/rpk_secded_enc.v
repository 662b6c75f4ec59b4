`include "rpk_defs.vh"

module rpk_secded_enc (
    input  wire [`RPK_WORD_W-1:0] data,
    output wire [`RPK_CODE_W-1:0] code
);

  localparam [`RPK_WORD_W*`RPK_ECC_W-1:0] H = `RPK_SECDED_H;

  reg [`RPK_ECC_W-1:0] check;
  integer i;

  always @(*) begin
    check = {`RPK_ECC_W{1'b0}};
    for (i = 0; i < `RPK_WORD_W; i = i + 1) begin
      check = check ^ (H[i*`RPK_ECC_W+:`RPK_ECC_W] & {`RPK_ECC_W{data[i]}});
    end
  end

  assign code = {check, data};

endmodule
