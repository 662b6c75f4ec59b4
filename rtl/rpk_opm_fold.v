`include "rpk_defs.vh"

module rpk_opm_fold (
    input  wire                   bank,
    input  wire [`RPK_OPM_AW-1:0] addr,
    output wire [ `RPK_ECC_W-1:0] fold
);

  localparam PLACE_W = `RPK_OPM_AW + 1;
  localparam [PLACE_W*`RPK_ECC_W-1:0] COLUMNS = `RPK_OPM_FOLD_COLUMNS;
  localparam [`RPK_ECC_W-1:0] BASE = `RPK_OPM_FOLD_BASE;

  wire [PLACE_W-1:0] place;
  reg [`RPK_ECC_W-1:0] sum;
  integer i;

  assign place = {bank, addr};

  always @(*) begin
    sum = BASE;
    for (i = 0; i < PLACE_W; i = i + 1) begin
      sum = sum ^ (COLUMNS[i*`RPK_ECC_W+:`RPK_ECC_W] & {`RPK_ECC_W{place[i]}});
    end
  end

  assign fold = sum;

endmodule
