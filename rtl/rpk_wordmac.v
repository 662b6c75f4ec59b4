`include "rpk_defs.vh"

module rpk_wordmac (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   in_valid,
    input  wire                   in_first,
    input  wire [`RPK_WORD_W-1:0] in_x,
    input  wire [`RPK_WORD_W-1:0] in_y,
    input  wire [`RPK_WORD_W-1:0] in_add,
    output wire                   out_valid,
    output wire [`RPK_WORD_W-1:0] out_word,
    output wire [`RPK_WORD_W-1:0] out_carry,
    input  wire                   zeroize
);

  localparam WORD_W = `RPK_WORD_W;
  localparam DIGIT_W = 8;
  localparam DIGITS = WORD_W / DIGIT_W;
  localparam PP_W = 2 * DIGIT_W;
  localparam COLUMNS = 2 * DIGITS;
  localparam COL_W = DIGIT_W + 4;
  localparam PROD_W = 2 * WORD_W;
  localparam STAGES = 5;

  // valid, first and addend travel with the product
  reg     [STAGES-1:0] valid_reg;
  reg     [STAGES-2:0] first_reg;
  reg     [WORD_W-1:0] add_reg        [              0:1];
  reg     [WORD_W-1:0] x_reg;
  reg     [WORD_W-1:0] y_reg;
  reg     [  PP_W-1:0] pp_reg         [0:DIGITS*DIGITS-1];
  reg     [ COL_W-1:0] column_reg     [      0:COLUMNS-1];
  reg     [WORD_W-1:0] sum_low_reg;
  reg                  sum_carry_reg;
  reg     [WORD_W-1:0] sum_high_reg;
  reg     [WORD_W-1:0] low_reg;
  reg     [       1:0] low_carry_reg;
  reg     [WORD_W-1:0] high_reg;
  reg     [WORD_W-1:0] carry_word_reg;

  wire    [  PP_W-1:0] pp             [0:DIGITS*DIGITS-1];
  reg     [ COL_W-1:0] column_sum     [      0:COLUMNS-1];
  reg     [PROD_W-1:0] digits;
  reg     [PROD_W-1:0] spills;
  wire    [  WORD_W:0] sum_low;
  wire    [  WORD_W:0] accumulate;
  // the high half and the carry word never carry out
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [  WORD_W:0] sum_high;
  wire    [  WORD_W:0] carry_sum;
  /* verilator lint_on UNUSEDSIGNAL */

  integer              i;
  integer              j;

  `include "rpk_block_sum.vh"

  // 8x8 digit products
  genvar gi;
  genvar gj;
  generate
    for (gi = 0; gi < DIGITS; gi = gi + 1) begin : gen_row
      for (gj = 0; gj < DIGITS; gj = gj + 1) begin : gen_col
        assign pp[gi*DIGITS+gj] = x_reg[gi*DIGIT_W+:DIGIT_W] * y_reg[gj*DIGIT_W+:DIGIT_W];
      end
    end
  endgenerate

  // column sums of 8-bit digits: the low halves of the products at i + j = k, the high
  // halves at i + j = k - 1 and the addend, at most sixteen terms
  always @(*) begin
    for (i = 0; i < COLUMNS; i = i + 1) begin
      column_sum[i] = {COL_W{1'b0}};
    end
    for (i = 0; i < DIGITS; i = i + 1) begin
      for (j = 0; j < DIGITS; j = j + 1) begin
        column_sum[i+j]   = column_sum[i+j] + {4'h0, pp_reg[i*DIGITS+j][DIGIT_W-1:0]};
        column_sum[i+j+1] = column_sum[i+j+1] + {4'h0, pp_reg[i*DIGITS+j][PP_W-1:DIGIT_W]};
      end
      column_sum[i] = column_sum[i] + {4'h0, add_reg[1][i*DIGIT_W+:DIGIT_W]};
    end
  end

  // columns to two rows, the spill of each column under the digit of the next
  always @(*) begin
    digits = {PROD_W{1'b0}};
    spills = {PROD_W{1'b0}};
    for (i = 0; i < COLUMNS; i = i + 1) begin
      digits[i*DIGIT_W+:DIGIT_W] = column_reg[i][DIGIT_W-1:0];
    end
    for (i = 0; i < COLUMNS - 1; i = i + 1) begin
      spills[(i+1)*DIGIT_W+:DIGIT_W] = {4'h0, column_reg[i][COL_W-1:DIGIT_W]};
    end
  end

  // the halves are summed apart, and the carry between them waits for the accumulate
  assign sum_low    = block_sum(digits[WORD_W-1:0], spills[WORD_W-1:0], 1'b0);
  assign sum_high   = block_sum(digits[PROD_W-1:WORD_W], spills[PROD_W-1:WORD_W], 1'b0);

  // accumulate the carry word of the previous product, which a first product skips
  assign accumulate = block_sum(sum_low_reg, carry_word_reg, 1'b0);
  assign carry_sum  = block_sum(high_reg, {{(WORD_W - 2) {1'b0}}, low_carry_reg}, 1'b0);

  always @(posedge clk) begin
    if (!rst_n || zeroize) begin
      valid_reg <= {STAGES{1'b0}};
    end else begin
      valid_reg <= {valid_reg[STAGES-2:0], in_valid};
    end
  end

  always @(posedge clk) begin
    if (zeroize) begin
      first_reg  <= {(STAGES - 1) {1'b0}};
      add_reg[0] <= {WORD_W{1'b0}};
      add_reg[1] <= {WORD_W{1'b0}};
      x_reg      <= {WORD_W{1'b0}};
      y_reg      <= {WORD_W{1'b0}};
      for (i = 0; i < DIGITS * DIGITS; i = i + 1) begin
        pp_reg[i] <= {PP_W{1'b0}};
      end
      for (i = 0; i < COLUMNS; i = i + 1) begin
        column_reg[i] <= {COL_W{1'b0}};
      end
      sum_low_reg <= {WORD_W{1'b0}};
      sum_carry_reg <= 1'b0;
      sum_high_reg <= {WORD_W{1'b0}};
      low_reg <= {WORD_W{1'b0}};
      low_carry_reg <= 2'b00;
      high_reg <= {WORD_W{1'b0}};
      carry_word_reg <= {WORD_W{1'b0}};
    end else begin
      first_reg  <= {first_reg[STAGES-3:0], in_first};
      add_reg[0] <= in_add;
      add_reg[1] <= add_reg[0];
      x_reg      <= in_x;
      y_reg      <= in_y;
      for (i = 0; i < DIGITS * DIGITS; i = i + 1) begin
        pp_reg[i] <= pp[i];
      end
      for (i = 0; i < COLUMNS; i = i + 1) begin
        column_reg[i] <= column_sum[i];
      end
      sum_low_reg   <= sum_low[WORD_W-1:0];
      sum_carry_reg <= sum_low[WORD_W];
      sum_high_reg  <= sum_high[WORD_W-1:0];
      if (valid_reg[STAGES-2]) begin
        if (first_reg[STAGES-2]) begin
          low_reg <= sum_low_reg;
          low_carry_reg <= {1'b0, sum_carry_reg};
        end else begin
          low_reg <= accumulate[WORD_W-1:0];
          low_carry_reg <= {1'b0, accumulate[WORD_W]} + {1'b0, sum_carry_reg};
        end
        high_reg <= sum_high_reg;
      end
      if (valid_reg[STAGES-1]) begin
        carry_word_reg <= carry_sum[WORD_W-1:0];
      end
    end
  end

  assign out_valid = valid_reg[STAGES-1];
  assign out_word  = low_reg;
  assign out_carry = carry_word_reg;

endmodule
