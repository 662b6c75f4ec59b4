module rpk_mm_fin (
    input  wire          clk,
    input  wire          rst_n,
    input  wire          zeroize,
    // one chunk of four columns of a finished accumulator
    input  wire          chunk_valid,
    input  wire          chunk_ctx,
    input  wire [   3:0] chunk_index,
    input  wire          chunk_last,
    input  wire [ 255:0] chunk_sum,
    input  wire [  11:0] chunk_carry,
    input  wire [  63:0] top_sum,
    input  wire [   2:0] top_carry,
    input  wire [4095:0] modulus,
    input  wire [  63:0] word_mask,
    // selected results
    input  wire          read0_ctx,
    input  wire [   3:0] read0_quad,
    output wire [ 255:0] read0_data,
    input  wire          read1_ctx,
    input  wire [   3:0] read1_quad,
    output wire [ 255:0] read1_data,
    output wire [4095:0] result_a,
    output wire [4095:0] result_b
);

  reg  [255:0] z_a_reg      [0:15];
  reg  [255:0] z_b_reg      [0:15];
  reg  [255:0] d_a_reg      [0:15];
  reg  [255:0] d_b_reg      [0:15];
  reg          carry_a_reg;
  reg          carry_b_reg;
  reg          borrow_a_reg;
  reg          borrow_b_reg;
  reg          mask_a_reg;
  reg          mask_b_reg;
  reg  [ 63:0] keep_reg;

  // resolve four sums, their small carries and the carry from below
  wire         carry_in;
  wire [256:0] resolved;
  wire [ 63:0] top_resolved;

  assign carry_in = (chunk_index == 4'd0) ? 1'b0 : (chunk_ctx ? carry_b_reg : carry_a_reg);
  assign resolved = {1'b0, chunk_sum} +
                    {62'd0, chunk_carry[11:9], 61'd0, chunk_carry[8:6], 61'd0,
                     chunk_carry[5:3], 61'd0, chunk_carry[2:0]} +
                    {256'd0, carry_in};
  assign top_resolved = top_sum + {61'd0, top_carry} + {63'd0, resolved[256]};

  reg         sub_valid_reg;
  reg         sub_ctx_reg;
  reg [  3:0] sub_index_reg;
  reg         sub_last_reg;
  reg [255:0] sub_z_reg;
  reg [ 63:0] sub_top_reg;

  always @(posedge clk) begin
    if (!rst_n || zeroize) begin
      sub_valid_reg <= 1'b0;
      sub_ctx_reg   <= 1'b0;
      sub_index_reg <= 4'd0;
      sub_last_reg  <= 1'b0;
    end else begin
      sub_valid_reg <= chunk_valid;
      sub_ctx_reg   <= chunk_ctx;
      sub_index_reg <= chunk_index;
      sub_last_reg  <= chunk_last;
    end
  end

  // subtract N with the borrow from below
  wire [255:0] modulus_quad;
  wire [255:0] quad_mask;
  wire         borrow_in;
  wire [256:0] difference;
  wire         final_borrow;

  genvar q;
  generate
    for (q = 0; q < 4; q = q + 1) begin : g_quad_mask
      assign quad_mask[64*q+:64] = {64{word_mask[{sub_index_reg, 2'd0}+q]}};
    end
  endgenerate

  assign modulus_quad = modulus[256*sub_index_reg+:256] & quad_mask;
  assign borrow_in = (sub_index_reg == 4'd0) ? 1'b0 : (sub_ctx_reg ? borrow_b_reg : borrow_a_reg);
  assign difference = {1'b0, sub_z_reg} - {1'b0, modulus_quad} - {256'd0, borrow_in};
  assign final_borrow = difference[256] && (sub_top_reg == 64'd0);

  integer i;
  always @(posedge clk) begin
    if (zeroize) begin
      for (i = 0; i < 16; i = i + 1) begin
        z_a_reg[i] <= 256'd0;
        z_b_reg[i] <= 256'd0;
        d_a_reg[i] <= 256'd0;
        d_b_reg[i] <= 256'd0;
      end
      carry_a_reg  <= 1'b0;
      carry_b_reg  <= 1'b0;
      borrow_a_reg <= 1'b0;
      borrow_b_reg <= 1'b0;
      mask_a_reg   <= 1'b0;
      mask_b_reg   <= 1'b0;
      sub_z_reg    <= 256'd0;
      sub_top_reg  <= 64'd0;
      keep_reg     <= 64'd0;
    end else begin
      if (chunk_valid && chunk_index == 4'd0) keep_reg <= word_mask;
      if (chunk_valid) begin
        sub_z_reg   <= resolved[255:0];
        sub_top_reg <= top_resolved;
        if (chunk_ctx) begin
          z_b_reg[chunk_index] <= resolved[255:0];
          carry_b_reg          <= resolved[256];
        end else begin
          z_a_reg[chunk_index] <= resolved[255:0];
          carry_a_reg          <= resolved[256];
        end
      end
      if (sub_valid_reg) begin
        if (sub_ctx_reg) begin
          d_b_reg[sub_index_reg] <= difference[255:0];
          borrow_b_reg           <= difference[256];
          if (sub_last_reg) mask_b_reg <= final_borrow;
        end else begin
          d_a_reg[sub_index_reg] <= difference[255:0];
          borrow_a_reg           <= difference[256];
          if (sub_last_reg) mask_a_reg <= final_borrow;
        end
      end
    end
  end

  // a final borrow keeps z, and otherwise z - N is taken. Words at and above
  // m read as zero by an m held from the product, so that a later command
  // cannot change a result that is still streaming
  wire [255:0] mask_a = {256{mask_a_reg}};
  wire [255:0] mask_b = {256{mask_b_reg}};

  generate
    for (q = 0; q < 16; q = q + 1) begin : g_result
      wire [255:0] keep = {
        {64{keep_reg[4*q+3]}}, {64{keep_reg[4*q+2]}}, {64{keep_reg[4*q+1]}}, {64{keep_reg[4*q]}}
      };
      assign result_a[256*q+:256] = ((z_a_reg[q] & mask_a) | (d_a_reg[q] & ~mask_a)) & keep;
      assign result_b[256*q+:256] = ((z_b_reg[q] & mask_b) | (d_b_reg[q] & ~mask_b)) & keep;
    end
  endgenerate

  assign read0_data = read0_ctx ? result_b[256*read0_quad+:256] : result_a[256*read0_quad+:256];
  assign read1_data = read1_ctx ? result_b[256*read1_quad+:256] : result_a[256*read1_quad+:256];

endmodule
