module rpk_mm_rows (
    input  wire [511:0] tiles,
    output wire [895:0] rows
);

  wire [31:0] t00 = tiles[32*0+:32];
  wire [31:0] t01 = tiles[32*1+:32];
  wire [31:0] t02 = tiles[32*2+:32];
  wire [31:0] t03 = tiles[32*3+:32];
  wire [31:0] t10 = tiles[32*4+:32];
  wire [31:0] t11 = tiles[32*5+:32];
  wire [31:0] t12 = tiles[32*6+:32];
  wire [31:0] t13 = tiles[32*7+:32];
  wire [31:0] t20 = tiles[32*8+:32];
  wire [31:0] t21 = tiles[32*9+:32];
  wire [31:0] t22 = tiles[32*10+:32];
  wire [31:0] t23 = tiles[32*11+:32];
  wire [31:0] t30 = tiles[32*12+:32];
  wire [31:0] t31 = tiles[32*13+:32];
  wire [31:0] t32 = tiles[32*14+:32];
  wire [31:0] t33 = tiles[32*15+:32];

  // tiles on one diagonal parity do not overlap, so they share a row
  assign rows[128*0+:128] = {t33, t13, t02, t00};
  assign rows[128*1+:128] = {32'd0, t22, t11, 32'd0};
  assign rows[128*2+:128] = {32'd0, t31, t20, 32'd0};
  assign rows[128*3+:128] = {16'd0, t23, t03, t01, 16'd0};
  assign rows[128*4+:128] = {16'd0, t32, t12, t10, 16'd0};
  assign rows[128*5+:128] = {48'd0, t21, 48'd0};
  assign rows[128*6+:128] = {48'd0, t30, 48'd0};

endmodule
