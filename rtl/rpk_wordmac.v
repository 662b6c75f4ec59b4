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
  localparam TILE_W = 16;
  localparam TILES = WORD_W / TILE_W;
  localparam PP_W = 2 * TILE_W;
  localparam ROW_W = WORD_W + TILE_W;
  localparam PROD_W = 2 * WORD_W;
  localparam STAGES = 5;

  // valid, first and addend travel with the product
  reg  [STAGES-1:0] valid_reg;
  reg  [STAGES-2:0] first_reg;
  reg  [WORD_W-1:0] add_reg        [     0:STAGES-2];
  reg  [WORD_W-1:0] x_reg;
  reg  [WORD_W-1:0] y_reg;
  reg  [  PP_W-1:0] pp_reg         [0:TILES*TILES-1];
  reg  [ ROW_W-1:0] row_reg        [      0:TILES-1];
  reg  [PROD_W-1:0] prod_reg;
  reg  [WORD_W-1:0] low_reg;
  reg  [       1:0] low_carry_reg;
  reg  [WORD_W-1:0] high_reg;
  reg  [WORD_W-1:0] carry_word_reg;

  wire [  PP_W-1:0] pp             [0:TILES*TILES-1];
  reg  [ ROW_W-1:0] row_sum        [      0:TILES-1];
  reg  [PROD_W-1:0] prod_sum;
  wire [WORD_W-1:0] carry_in;
  wire [WORD_W+1:0] low_sum;

  // 16x16 tiles
  genvar gi;
  genvar gj;
  generate
    for (gi = 0; gi < TILES; gi = gi + 1) begin : gen_row
      for (gj = 0; gj < TILES; gj = gj + 1) begin : gen_col
        rpk_mul16 u_tile (
            .a(x_reg[gi*TILE_W+:TILE_W]),
            .b(y_reg[gj*TILE_W+:TILE_W]),
            .p(pp[gi*TILES+gj])
        );
      end
    end
  endgenerate

  // partial product reduction
  integer i;
  integer j;

  always @(*) begin
    for (i = 0; i < TILES; i = i + 1) begin
      row_sum[i] = {ROW_W{1'b0}};
      for (j = 0; j < TILES; j = j + 1) begin
        row_sum[i] = row_sum[i] + ({{(ROW_W - PP_W) {1'b0}}, pp_reg[i*TILES+j]} << (j * TILE_W));
      end
    end
    prod_sum = {PROD_W{1'b0}};
    for (i = 0; i < TILES; i = i + 1) begin
      prod_sum = prod_sum + ({{(PROD_W - ROW_W) {1'b0}}, row_reg[i]} << (i * TILE_W));
    end
  end

  // accumulate, with the carry word of the previous product unless first
  assign carry_in = first_reg[STAGES-2] ? {WORD_W{1'b0}} : carry_word_reg;
  assign low_sum  = {2'b00, prod_reg[WORD_W-1:0]} + {2'b00, add_reg[STAGES-2]} + {2'b00, carry_in};

  always @(posedge clk) begin
    if (!rst_n || zeroize) begin
      valid_reg <= {STAGES{1'b0}};
    end else begin
      valid_reg <= {valid_reg[STAGES-2:0], in_valid};
    end
  end

  always @(posedge clk) begin
    if (zeroize) begin
      first_reg <= {(STAGES - 1) {1'b0}};
      for (i = 0; i < STAGES - 1; i = i + 1) begin
        add_reg[i] <= {WORD_W{1'b0}};
      end
      x_reg <= {WORD_W{1'b0}};
      y_reg <= {WORD_W{1'b0}};
      for (i = 0; i < TILES * TILES; i = i + 1) begin
        pp_reg[i] <= {PP_W{1'b0}};
      end
      for (i = 0; i < TILES; i = i + 1) begin
        row_reg[i] <= {ROW_W{1'b0}};
      end
      prod_reg <= {PROD_W{1'b0}};
      low_reg <= {WORD_W{1'b0}};
      low_carry_reg <= 2'b00;
      high_reg <= {WORD_W{1'b0}};
      carry_word_reg <= {WORD_W{1'b0}};
    end else begin
      first_reg  <= {first_reg[STAGES-3:0], in_first};
      add_reg[0] <= in_add;
      for (i = 1; i < STAGES - 1; i = i + 1) begin
        add_reg[i] <= add_reg[i-1];
      end
      x_reg <= in_x;
      y_reg <= in_y;
      for (i = 0; i < TILES * TILES; i = i + 1) begin
        pp_reg[i] <= pp[i];
      end
      for (i = 0; i < TILES; i = i + 1) begin
        row_reg[i] <= row_sum[i];
      end
      prod_reg <= prod_sum;
      if (valid_reg[STAGES-2]) begin
        low_reg <= low_sum[WORD_W-1:0];
        low_carry_reg <= low_sum[WORD_W+1:WORD_W];
        high_reg <= prod_reg[PROD_W-1:WORD_W];
      end
      if (valid_reg[STAGES-1]) begin
        carry_word_reg <= high_reg + {{(WORD_W - 2) {1'b0}}, low_carry_reg};
      end
    end
  end

  assign out_valid = valid_reg[STAGES-1];
  assign out_word  = low_reg;
  assign out_carry = carry_word_reg;

endmodule
