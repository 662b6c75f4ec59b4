module rpk_mm_quot (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         zeroize,
    input  wire [ 63:0] w,
    // copies of w for quarters 1 to 3 of y0 in the y0 W tiles, 48, 32 and
    // 16 bits wide
    input  wire [ 95:0] w_quarters,
    // first quotient of a product
    input  wire         start_valid,
    input  wire         start_ctx,
    input  wire [ 63:0] start_y0,
    input  wire [ 63:0] start_y0_w,
    input  wire [ 63:0] start_x0,
    input  wire [  1:0] start_one,
    // row i of a context, operands of its first column group
    input  wire         row_valid,
    input  wire         row_ctx,
    input  wire         row_first,
    // t and x have one copy for each quarter of n0 and y0, and t_n1 and
    // x_y1 one for each quarter of n1 and y1, as wide as its tiles read
    input  wire [255:0] t,
    input  wire [159:0] t_n1,
    input  wire [255:0] x,
    input  wire [159:0] x_y1,
    input  wire [ 63:0] y0,
    input  wire [ 63:0] y1,
    input  wire [ 63:0] n0,
    input  wire [ 63:0] n1,
    input  wire [ 63:0] x_next,
    // accumulator columns 0 and 1 as row i reads them
    input  wire [ 63:0] acc_sum0_a,
    input  wire [  2:0] acc_carry0_a,
    input  wire [ 63:0] acc_sum1_a,
    input  wire [  2:0] acc_carry1_a,
    input  wire [ 63:0] acc_sum0_b,
    input  wire [  2:0] acc_carry0_b,
    input  wire [ 63:0] acc_sum1_b,
    input  wire [  2:0] acc_carry1_b,
    output wire [ 63:0] quot_a,
    output wire [ 63:0] quot_b
);

  // first quotient as (x0 y0) W, with x0 y0 left in carry-save form for the
  // W tiles of stage 3, and y0 W for the later rows resolved a cycle after
  // its carry-save sum. A context that multiplies by one takes x0 and W
  // itself, chosen after the tiles so that no command input reaches them.
  // The y0 W tiles read start_y0_w, the same word selected apart, so that
  // each select drives the tiles of one product only
  wire [511:0] xy_start_tiles;
  wire [511:0] yw_tiles;
  reg  [511:0] xy_start_tile_reg;
  reg  [511:0] yw_tile_reg;
  wire [895:0] xy_start_rows;
  wire [895:0] yw_rows;
  wire [ 63:0] xy_start_sum;
  wire [ 63:0] xy_start_carry;
  wire [ 63:0] yw_csa_sum;
  wire [ 63:0] yw_csa_carry;
  reg  [ 63:0] yw_sum_reg;
  reg  [ 63:0] yw_carry_reg;
  reg  [ 63:0] yw_a_reg;
  reg  [ 63:0] yw_b_reg;
  reg  [ 63:0] start_x0_reg;
  reg          start1_valid_reg;
  reg          start1_ctx_reg;
  reg          start2_valid_reg;
  reg          start2_ctx_reg;

  rpk_mm_tiles #(
      .LOW(1)
  ) u_xy_start_tiles (
      .a    (start_x0),
      .b    (start_y0),
      .tiles(xy_start_tiles)
  );

  rpk_mm_tiles #(
      .LOW     (1),
      .B_COPIES(4)
  ) u_yw_tiles (
      .a    (start_y0_w),
      .b    ({48'd0, w_quarters[95:80], 32'd0, w_quarters[79:48], 16'd0, w_quarters[47:0], w}),
      .tiles(yw_tiles)
  );

  rpk_mm_rows u_xy_start_rows (
      .tiles(xy_start_tile_reg),
      .rows (xy_start_rows)
  );

  rpk_mm_rows u_yw_rows (
      .tiles(yw_tile_reg),
      .rows (yw_rows)
  );

  rpk_mm_csa #(
      .WIDTH(64),
      .COUNT(7)
  ) u_xy_start_csa (
      .operands({
        xy_start_rows[128*6+:64],
        xy_start_rows[128*5+:64],
        xy_start_rows[128*4+:64],
        xy_start_rows[128*3+:64],
        xy_start_rows[128*2+:64],
        xy_start_rows[128*1+:64],
        xy_start_rows[128*0+:64]
      }),
      .sum(xy_start_sum),
      .carry(xy_start_carry)
  );

  rpk_mm_csa #(
      .WIDTH(64),
      .COUNT(7)
  ) u_yw_csa (
      .operands({
        yw_rows[128*6+:64],
        yw_rows[128*5+:64],
        yw_rows[128*4+:64],
        yw_rows[128*3+:64],
        yw_rows[128*2+:64],
        yw_rows[128*1+:64],
        yw_rows[128*0+:64]
      }),
      .sum(yw_csa_sum),
      .carry(yw_csa_carry)
  );

  always @(posedge clk) begin
    if (!rst_n || zeroize) begin
      start1_valid_reg <= 1'b0;
      start2_valid_reg <= 1'b0;
      start1_ctx_reg   <= 1'b0;
      start2_ctx_reg   <= 1'b0;
    end else begin
      start1_valid_reg <= start_valid;
      start2_valid_reg <= start1_valid_reg;
      start1_ctx_reg   <= start_ctx;
      start2_ctx_reg   <= start1_ctx_reg;
    end
  end

  // The W tiles of stage 3 take their own copies of W, loaded in the second
  // cycle of every product, to split the fanout of W over three sets of
  // tiles. Each set has one copy for each quarter of its other operand, as
  // wide as the quarters that its tiles read, loaded from the copy of w for
  // the same quarter
  reg [63:0] w_sum_reg;
  reg [47:0] w_sum_quarter1_reg;
  reg [31:0] w_sum_quarter2_reg;
  reg [15:0] w_sum_quarter3_reg;
  reg [63:0] w_carry_reg;
  reg [47:0] w_carry_quarter1_reg;
  reg [31:0] w_carry_quarter2_reg;
  reg [15:0] w_carry_quarter3_reg;

  always @(posedge clk) begin
    if (zeroize) begin
      w_sum_reg            <= 64'd0;
      w_sum_quarter1_reg   <= 48'd0;
      w_sum_quarter2_reg   <= 32'd0;
      w_sum_quarter3_reg   <= 16'd0;
      w_carry_reg          <= 64'd0;
      w_carry_quarter1_reg <= 48'd0;
      w_carry_quarter2_reg <= 32'd0;
      w_carry_quarter3_reg <= 16'd0;
    end else begin
      if (start1_valid_reg) begin
        w_sum_reg            <= w;
        w_sum_quarter1_reg   <= w_quarters[47:0];
        w_sum_quarter2_reg   <= w_quarters[79:48];
        w_sum_quarter3_reg   <= w_quarters[95:80];
        w_carry_reg          <= w;
        w_carry_quarter1_reg <= w_quarters[47:0];
        w_carry_quarter2_reg <= w_quarters[79:48];
        w_carry_quarter3_reg <= w_quarters[95:80];
      end
    end
  end

  wire        start1_one = start1_ctx_reg ? start_one[1] : start_one[0];
  wire [63:0] yw_sum = yw_sum_reg;
  wire [63:0] yw_carry = yw_carry_reg;

  // The start tiles load in every cycle and are read only in the cycle after
  // a start. An enable would carry the command's start to every bit
  always @(posedge clk) begin
    if (zeroize) begin
      xy_start_tile_reg <= 512'd0;
      yw_tile_reg       <= 512'd0;
      start_x0_reg      <= 64'd0;
      yw_sum_reg        <= 64'd0;
      yw_carry_reg      <= 64'd0;
      yw_a_reg          <= 64'd0;
      yw_b_reg          <= 64'd0;
    end else begin
      xy_start_tile_reg <= xy_start_tiles;
      yw_tile_reg       <= yw_tiles;
      start_x0_reg      <= start_x0;
      if (start1_valid_reg) begin
        yw_sum_reg   <= yw_csa_sum;
        yw_carry_reg <= yw_csa_carry;
      end
      if (start2_valid_reg) begin
        if (start2_ctx_reg) yw_b_reg <= start_one[1] ? w : yw_sum + yw_carry;
        else yw_a_reg <= start_one[0] ? w : yw_sum + yw_carry;
      end
    end
  end

  // stage 1: products of t with n0 and n1, x with y0 and y1
  wire [511:0] tn0_tiles;
  wire [511:0] tn1_tiles;
  wire [511:0] xy0_tiles;
  wire [511:0] xy1_tiles;
  reg  [511:0] tn0_reg;
  reg  [511:0] tn1_reg;
  reg  [511:0] xy0_reg;
  reg  [511:0] xy1_reg;
  reg  [ 63:0] x_next1_reg;
  reg          q1_valid_reg;
  reg          q1_ctx_reg;
  reg          q1_first_reg;

  rpk_mm_tiles #(
      .LOW   (0),
      .COPIES(4)
  ) u_tn0 (
      .a    (t),
      .b    (n0),
      .tiles(tn0_tiles)
  );

  rpk_mm_tiles #(
      .LOW   (1),
      .COPIES(4)
  ) u_tn1 (
      .a    ({48'd0, t_n1[159:144], 32'd0, t_n1[143:112], 16'd0, t_n1[111:64], t_n1[63:0]}),
      .b    (n1),
      .tiles(tn1_tiles)
  );

  rpk_mm_tiles #(
      .LOW   (0),
      .COPIES(4)
  ) u_xy0 (
      .a    (x),
      .b    (y0),
      .tiles(xy0_tiles)
  );

  rpk_mm_tiles #(
      .LOW   (1),
      .COPIES(4)
  ) u_xy1 (
      .a    ({48'd0, x_y1[159:144], 32'd0, x_y1[143:112], 16'd0, x_y1[111:64], x_y1[63:0]}),
      .b    (y1),
      .tiles(xy1_tiles)
  );

  // stage 2: column 0 and 1 of z + x y + t n in carry-save form
  wire [ 895:0] tn0_rows;
  wire [ 895:0] tn1_rows;
  wire [ 895:0] xy0_rows;
  wire [ 895:0] xy1_rows;
  wire [  63:0] acc_sum0;
  wire [   2:0] acc_carry0;
  wire [  63:0] acc_sum1;
  wire [   2:0] acc_carry1;
  wire [3967:0] column_terms;
  wire [ 127:0] column_sum;
  wire [ 127:0] column_carry;
  reg  [  63:0] column_low_reg;
  reg           q2_valid_reg;

  rpk_mm_rows u_tn0_rows (
      .tiles(tn0_reg),
      .rows (tn0_rows)
  );

  rpk_mm_rows u_tn1_rows (
      .tiles(tn1_reg),
      .rows (tn1_rows)
  );

  rpk_mm_rows u_xy0_rows (
      .tiles(xy0_reg),
      .rows (xy0_rows)
  );

  rpk_mm_rows u_xy1_rows (
      .tiles(xy1_reg),
      .rows (xy1_rows)
  );

  // a context's first row starts from zero
  assign acc_sum0   = q1_first_reg ? 64'd0 : (q1_ctx_reg ? acc_sum0_b : acc_sum0_a);
  assign acc_carry0 = q1_first_reg ? 3'd0 : (q1_ctx_reg ? acc_carry0_b : acc_carry0_a);
  assign acc_sum1   = q1_first_reg ? 64'd0 : (q1_ctx_reg ? acc_sum1_b : acc_sum1_a);
  assign acc_carry1 = q1_first_reg ? 3'd0 : (q1_ctx_reg ? acc_carry1_b : acc_carry1_a);

  genvar r;
  generate
    for (r = 0; r < 7; r = r + 1) begin : g_terms
      assign column_terms[128*r+:128]      = tn0_rows[128*r+:128];
      assign column_terms[128*(7+r)+:128]  = xy0_rows[128*r+:128];
      assign column_terms[128*(14+r)+:128] = {tn1_rows[128*r+:64], 64'd0};
      assign column_terms[128*(21+r)+:128] = {xy1_rows[128*r+:64], 64'd0};
    end
  endgenerate

  assign column_terms[128*28+:128] = {acc_sum1, acc_sum0};
  assign column_terms[128*29+:128] = {125'd0, acc_carry0};
  assign column_terms[128*30+:128] = {61'd0, acc_carry1, 64'd0};

  rpk_mm_csa #(
      .WIDTH(128),
      .COUNT(31)
  ) u_column_csa (
      .operands(column_terms),
      .sum     (column_sum),
      .carry   (column_carry)
  );

  // The operands of stage 3 are chosen a stage early, between the first
  // quotient and a row, and each 16-bit quarter of the W tiles has its own
  // copy of them, so that one register bit drives one tile. A copy holds
  // only the quarters that its tiles read. The Y W word has four copies the
  // same way, one for each quarter of x. The keep list of synthesis holds
  // each copy
  wire        stage3_load = q1_valid_reg || start1_valid_reg;
  wire        start_ctx_or_row = start1_valid_reg ? start1_ctx_reg : q1_ctx_reg;
  wire [63:0] start_sum = start1_one ? start_x0_reg : xy_start_sum;
  wire [63:0] start_carry = start1_one ? 64'd0 : xy_start_carry;
  wire [63:0] high_sum_next = start1_valid_reg ? start_sum : column_sum[127:64];
  wire [63:0] high_carry_next = start1_valid_reg ? start_carry : column_carry[127:64];
  wire [63:0] next_x_next = start1_valid_reg ? 64'd0 : x_next1_reg;
  wire [63:0] next_yw_next = start_ctx_or_row ? yw_b_reg : yw_a_reg;
  reg  [63:0] high_sum_reg;
  reg  [47:0] high_sum_quarter1_reg;
  reg  [31:0] high_sum_quarter2_reg;
  reg  [15:0] high_sum_quarter3_reg;
  reg  [63:0] high_carry_reg;
  reg  [47:0] high_carry_quarter1_reg;
  reg  [31:0] high_carry_quarter2_reg;
  reg  [15:0] high_carry_quarter3_reg;
  reg  [63:0] next_x_reg;
  reg  [47:0] next_x_quarter1_reg;
  reg  [31:0] next_x_quarter2_reg;
  reg  [15:0] next_x_quarter3_reg;
  reg  [63:0] next_yw_reg;
  reg  [47:0] next_yw_quarter1_reg;
  reg  [31:0] next_yw_quarter2_reg;
  reg  [15:0] next_yw_quarter3_reg;
  reg         next_ctx_reg;

  always @(posedge clk) begin
    if (zeroize) begin
      high_sum_reg            <= 64'd0;
      high_sum_quarter1_reg   <= 48'd0;
      high_sum_quarter2_reg   <= 32'd0;
      high_sum_quarter3_reg   <= 16'd0;
      high_carry_reg          <= 64'd0;
      high_carry_quarter1_reg <= 48'd0;
      high_carry_quarter2_reg <= 32'd0;
      high_carry_quarter3_reg <= 16'd0;
      next_x_reg              <= 64'd0;
      next_x_quarter1_reg     <= 48'd0;
      next_x_quarter2_reg     <= 32'd0;
      next_x_quarter3_reg     <= 16'd0;
      next_yw_reg             <= 64'd0;
      next_yw_quarter1_reg    <= 48'd0;
      next_yw_quarter2_reg    <= 32'd0;
      next_yw_quarter3_reg    <= 16'd0;
      next_ctx_reg            <= 1'b0;
    end else if (stage3_load) begin
      high_sum_reg            <= high_sum_next;
      high_sum_quarter1_reg   <= high_sum_next[47:0];
      high_sum_quarter2_reg   <= high_sum_next[31:0];
      high_sum_quarter3_reg   <= high_sum_next[15:0];
      high_carry_reg          <= high_carry_next;
      high_carry_quarter1_reg <= high_carry_next[47:0];
      high_carry_quarter2_reg <= high_carry_next[31:0];
      high_carry_quarter3_reg <= high_carry_next[15:0];
      next_x_reg              <= next_x_next;
      next_x_quarter1_reg     <= next_x_next[47:0];
      next_x_quarter2_reg     <= next_x_next[31:0];
      next_x_quarter3_reg     <= next_x_next[15:0];
      next_yw_reg             <= next_yw_next;
      next_yw_quarter1_reg    <= next_yw_next[47:0];
      next_yw_quarter2_reg    <= next_yw_next[31:0];
      next_yw_quarter3_reg    <= next_yw_next[15:0];
      next_ctx_reg            <= start_ctx_or_row;
    end
  end

  // stage 3, where the low word of the sum is zero and so carries out
  // exactly when its sum half is non-zero. The high halves go to the W tiles
  // unresolved
  wire         low_nonzero;
  wire [511:0] sw_tiles;
  wire [511:0] cw_tiles;
  wire [511:0] xw_tiles;
  reg  [511:0] sw_reg;
  reg  [511:0] cw_reg;
  reg  [511:0] xw_reg;
  reg          low_nonzero_reg;
  reg          q3_valid_reg;
  reg          q3_ctx_reg;

  assign low_nonzero = !start2_valid_reg && (column_low_reg != 64'd0);

  rpk_mm_tiles #(
      .LOW     (1),
      .COPIES  (4),
      .B_COPIES(4)
  ) u_sw (
      .a({
        48'd0,
        high_sum_quarter3_reg,
        32'd0,
        high_sum_quarter2_reg,
        16'd0,
        high_sum_quarter1_reg,
        high_sum_reg
      }),
      .b({
        48'd0, w_sum_quarter3_reg, 32'd0, w_sum_quarter2_reg, 16'd0, w_sum_quarter1_reg, w_sum_reg
      }),
      .tiles(sw_tiles)
  );

  rpk_mm_tiles #(
      .LOW     (1),
      .COPIES  (4),
      .B_COPIES(4)
  ) u_cw (
      .a({
        48'd0,
        high_carry_quarter3_reg,
        32'd0,
        high_carry_quarter2_reg,
        16'd0,
        high_carry_quarter1_reg,
        high_carry_reg
      }),
      .b({
        48'd0,
        w_carry_quarter3_reg,
        32'd0,
        w_carry_quarter2_reg,
        16'd0,
        w_carry_quarter1_reg,
        w_carry_reg
      }),
      .tiles(cw_tiles)
  );

  rpk_mm_tiles #(
      .LOW     (1),
      .COPIES  (4),
      .B_COPIES(4)
  ) u_xw (
      .a({
        48'd0,
        next_x_quarter3_reg,
        32'd0,
        next_x_quarter2_reg,
        16'd0,
        next_x_quarter1_reg,
        next_x_reg
      }),
      .b({
        48'd0,
        next_yw_quarter3_reg,
        32'd0,
        next_yw_quarter2_reg,
        16'd0,
        next_yw_quarter1_reg,
        next_yw_reg
      }),
      .tiles(xw_tiles)
  );

  // stage 4: quotient in carry-save form
  wire [ 895:0] sw_rows;
  wire [ 895:0] cw_rows;
  wire [ 895:0] xw_rows;
  wire [1407:0] quot_terms;
  wire [  63:0] quot_sum;
  wire [  63:0] quot_carry;
  reg  [  63:0] quot_sum_reg;
  reg  [  63:0] quot_carry_reg;
  reg           q4_valid_reg;
  reg           q4_ctx_reg;

  rpk_mm_rows u_sw_rows (
      .tiles(sw_reg),
      .rows (sw_rows)
  );

  rpk_mm_rows u_cw_rows (
      .tiles(cw_reg),
      .rows (cw_rows)
  );

  rpk_mm_rows u_xw_rows (
      .tiles(xw_reg),
      .rows (xw_rows)
  );

  generate
    for (r = 0; r < 7; r = r + 1) begin : g_quot_terms
      assign quot_terms[64*r+:64]      = sw_rows[128*r+:64];
      assign quot_terms[64*(7+r)+:64]  = cw_rows[128*r+:64];
      assign quot_terms[64*(14+r)+:64] = xw_rows[128*r+:64];
    end
  endgenerate

  assign quot_terms[64*21+:64] = low_nonzero_reg ? w_carry_reg : 64'd0;

  // high halves of the low products and the low half of the carry word are
  // not needed
  wire unused_halves = ^{
    yw_rows[895:832], yw_rows[767:704], yw_rows[639:576], yw_rows[511:448],
    yw_rows[383:320], yw_rows[255:192], yw_rows[127:64],
    xy_start_rows[895:832], xy_start_rows[767:704], xy_start_rows[639:576],
    xy_start_rows[511:448], xy_start_rows[383:320], xy_start_rows[255:192],
    xy_start_rows[127:64],
    tn1_rows[895:832], tn1_rows[767:704], tn1_rows[639:576], tn1_rows[511:448],
    tn1_rows[383:320], tn1_rows[255:192], tn1_rows[127:64],
    xy1_rows[895:832], xy1_rows[767:704], xy1_rows[639:576], xy1_rows[511:448],
    xy1_rows[383:320], xy1_rows[255:192], xy1_rows[127:64],
    sw_rows[895:832], sw_rows[767:704], sw_rows[639:576], sw_rows[511:448],
    sw_rows[383:320], sw_rows[255:192], sw_rows[127:64],
    cw_rows[895:832], cw_rows[767:704], cw_rows[639:576], cw_rows[511:448],
    cw_rows[383:320], cw_rows[255:192], cw_rows[127:64],
    xw_rows[895:832], xw_rows[767:704], xw_rows[639:576], xw_rows[511:448],
    xw_rows[383:320], xw_rows[255:192], xw_rows[127:64],
    column_carry[63:0]
  };

  rpk_mm_csa #(
      .WIDTH(64),
      .COUNT(22)
  ) u_quot_csa (
      .operands(quot_terms),
      .sum     (quot_sum),
      .carry   (quot_carry)
  );

  // stage 5: resolved quotient
  reg [63:0] quot_a_reg;
  reg [63:0] quot_b_reg;

  always @(posedge clk) begin
    if (!rst_n || zeroize) begin
      q1_valid_reg <= 1'b0;
      q2_valid_reg <= 1'b0;
      q3_valid_reg <= 1'b0;
      q4_valid_reg <= 1'b0;
      q1_ctx_reg   <= 1'b0;
      q1_first_reg <= 1'b0;
      q3_ctx_reg   <= 1'b0;
      q4_ctx_reg   <= 1'b0;
    end else begin
      q1_valid_reg <= row_valid;
      q2_valid_reg <= q1_valid_reg;
      q3_valid_reg <= q2_valid_reg || start2_valid_reg;
      q4_valid_reg <= q3_valid_reg;
      q1_ctx_reg   <= row_ctx;
      q1_first_reg <= row_first;
      q3_ctx_reg   <= next_ctx_reg;
      q4_ctx_reg   <= q3_ctx_reg;
    end
  end

  always @(posedge clk) begin
    if (zeroize) begin
      tn0_reg         <= 512'd0;
      tn1_reg         <= 512'd0;
      xy0_reg         <= 512'd0;
      xy1_reg         <= 512'd0;
      x_next1_reg     <= 64'd0;
      column_low_reg  <= 64'd0;
      sw_reg          <= 512'd0;
      cw_reg          <= 512'd0;
      xw_reg          <= 512'd0;
      low_nonzero_reg <= 1'b0;
      quot_sum_reg    <= 64'd0;
      quot_carry_reg  <= 64'd0;
      quot_a_reg      <= 64'd0;
      quot_b_reg      <= 64'd0;
    end else begin
      if (row_valid) begin
        tn0_reg     <= tn0_tiles;
        tn1_reg     <= tn1_tiles;
        xy0_reg     <= xy0_tiles;
        xy1_reg     <= xy1_tiles;
        x_next1_reg <= x_next;
      end
      if (q1_valid_reg) begin
        column_low_reg <= column_sum[63:0];
      end
      if (q2_valid_reg || start2_valid_reg) begin
        sw_reg          <= sw_tiles;
        cw_reg          <= cw_tiles;
        xw_reg          <= xw_tiles;
        low_nonzero_reg <= low_nonzero;
      end
      if (q3_valid_reg) begin
        quot_sum_reg   <= quot_sum;
        quot_carry_reg <= quot_carry;
      end
      if (q4_valid_reg) begin
        if (q4_ctx_reg) quot_b_reg <= quot_sum_reg + quot_carry_reg;
        else quot_a_reg <= quot_sum_reg + quot_carry_reg;
      end
    end
  end

  assign quot_a = quot_a_reg;
  assign quot_b = quot_b_reg;

endmodule
