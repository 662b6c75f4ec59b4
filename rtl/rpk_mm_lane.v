module rpk_mm_lane (
    input  wire         clk,
    input  wire         zeroize,
    input  wire [127:0] a,
    input  wire [127:0] a_high,
    input  wire [255:0] b,
    output wire [127:0] product
);

  wire [511:0] tiles;
  wire [895:0] rows;
  wire [127:0] sum;
  wire [127:0] carry;

  reg  [511:0] tile_reg;
  reg  [127:0] sum_reg;
  reg  [127:0] carry_reg;
  reg  [127:0] product_reg;

  // each 16-bit quarter of b has its own copy of a, two in a for the low
  // half and two in a_high for the high half, and each quarter of a has its
  // own copy of b
  rpk_mm_tiles #(
      .LOW     (0),
      .COPIES  (4),
      .B_COPIES(4)
  ) u_tiles (
      .a    ({a_high, a}),
      .b    (b),
      .tiles(tiles)
  );

  rpk_mm_rows u_rows (
      .tiles(tile_reg),
      .rows (rows)
  );

  rpk_mm_csa #(
      .WIDTH(128),
      .COUNT(7)
  ) u_csa (
      .operands(rows),
      .sum     (sum),
      .carry   (carry)
  );

  // tiles, carry-save pair, product
  always @(posedge clk) begin
    if (zeroize) begin
      tile_reg    <= 512'd0;
      sum_reg     <= 128'd0;
      carry_reg   <= 128'd0;
      product_reg <= 128'd0;
    end else begin
      tile_reg    <= tiles;
      sum_reg     <= sum;
      carry_reg   <= carry;
      product_reg <= sum_reg + carry_reg;
    end
  end

  assign product = product_reg;

endmodule
