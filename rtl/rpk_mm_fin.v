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

  reg [255:0] z_a_reg      [0:15];
  reg [255:0] z_b_reg      [0:15];
  reg [255:0] d_a_reg      [0:15];
  reg [255:0] d_b_reg      [0:15];
  reg         carry_a_reg;
  reg         carry_b_reg;
  reg         borrow_a_reg;
  reg         borrow_b_reg;
  reg         mask_a_reg;
  reg         mask_b_reg;
  reg [ 63:0] keep_reg;

  // resolve four sums, their small carries and the carry from below, one
  // 64-bit word at a time. Each word adds with both carry-ins, and the carry
  // into word w is picked from the words below it, so no carry runs further
  // than 64 bits inside the cycle
  localparam integer WORDS = 4;

  wire           carry_in;
  wire [WORDS:0] word_carry;
  wire [  255:0] resolved;
  wire [   63:0] top_resolved;

  assign carry_in = (chunk_index == 4'd0) ? 1'b0 : (chunk_ctx ? carry_b_reg : carry_a_reg);
  assign word_carry[0] = carry_in;

  genvar w;
  generate
    for (w = 0; w < WORDS; w = w + 1) begin : g_resolve
      wire [64:0] sum_zero = {1'b0, chunk_sum[64*w+:64]} + {62'd0, chunk_carry[3*w+:3]};
      wire [64:0] sum_one = {1'b0, chunk_sum[64*w+:64]} + {62'd0, chunk_carry[3*w+:3]} + 65'd1;

      assign word_carry[w+1] = word_carry[w] ? sum_one[64] : sum_zero[64];
      assign resolved[64*w+:64] = word_carry[w] ? sum_one[63:0] : sum_zero[63:0];
    end
  endgenerate

  assign top_resolved = top_sum + {61'd0, top_carry} + {63'd0, word_carry[WORDS]};

  // quad of N, picked in the resolve cycle
  wire [255:0] chunk_mask;
  reg  [255:0] modulus_quad_reg;

  genvar q;
  generate
    for (q = 0; q < 4; q = q + 1) begin : g_quad_mask
      assign chunk_mask[64*q+:64] = {64{word_mask[{chunk_index, 2'd0}+q]}};
    end
  endgenerate

  reg         sub_valid_reg;
  reg         sub_ctx_reg;
  reg [  3:0] sub_index_reg;
  reg         sub_first_reg;
  reg         sub_last_reg;
  reg [255:0] sub_z_reg;
  reg [ 63:0] sub_top_reg;

  always @(posedge clk) begin
    if (!rst_n || zeroize) begin
      sub_valid_reg <= 1'b0;
      sub_ctx_reg   <= 1'b0;
      sub_index_reg <= 4'd0;
      sub_first_reg <= 1'b0;
      sub_last_reg  <= 1'b0;
    end else begin
      sub_valid_reg <= chunk_valid;
      sub_ctx_reg   <= chunk_ctx;
      sub_index_reg <= chunk_index;
      sub_first_reg <= chunk_index == 4'd0;
      sub_last_reg  <= chunk_last;
    end
  end

  // subtract N with the borrow from below, word-sliced as the resolve
  wire           borrow_in;
  wire [WORDS:0] word_borrow;
  wire [  255:0] difference;
  wire           final_borrow;

  assign borrow_in = !sub_first_reg && (sub_ctx_reg ? borrow_b_reg : borrow_a_reg);
  assign word_borrow[0] = borrow_in;

  generate
    for (w = 0; w < WORDS; w = w + 1) begin : g_subtract
      wire [64:0] diff_zero = {1'b0, sub_z_reg[64*w+:64]} - {1'b0, modulus_quad_reg[64*w+:64]};
      wire [64:0] diff_one = {1'b0, sub_z_reg[64*w+:64]} + {1'b0, ~modulus_quad_reg[64*w+:64]};

      // diff_one is z - n - 1 offset by 2^64, so its top bit is set when
      // nothing is borrowed
      assign word_borrow[w+1] = word_borrow[w] ? !diff_one[64] : diff_zero[64];
      assign difference[64*w+:64] = word_borrow[w] ? diff_one[63:0] : diff_zero[63:0];
    end
  endgenerate

  assign final_borrow = word_borrow[WORDS] && (sub_top_reg == 64'd0);

  integer i;
  always @(posedge clk) begin
    if (zeroize) begin
      for (i = 0; i < 16; i = i + 1) begin
        z_a_reg[i] <= 256'd0;
        z_b_reg[i] <= 256'd0;
        d_a_reg[i] <= 256'd0;
        d_b_reg[i] <= 256'd0;
      end
      carry_a_reg      <= 1'b0;
      carry_b_reg      <= 1'b0;
      borrow_a_reg     <= 1'b0;
      borrow_b_reg     <= 1'b0;
      mask_a_reg       <= 1'b0;
      mask_b_reg       <= 1'b0;
      sub_z_reg        <= 256'd0;
      sub_top_reg      <= 64'd0;
      modulus_quad_reg <= 256'd0;
      keep_reg         <= 64'd0;
    end else begin
      if (chunk_valid && chunk_index == 4'd0) keep_reg <= word_mask;
      if (chunk_valid) begin
        sub_z_reg        <= resolved;
        sub_top_reg      <= top_resolved;
        modulus_quad_reg <= modulus[256*chunk_index+:256] & chunk_mask;
        if (chunk_ctx) begin
          z_b_reg[chunk_index] <= resolved;
          carry_b_reg          <= word_carry[WORDS];
        end else begin
          z_a_reg[chunk_index] <= resolved;
          carry_a_reg          <= word_carry[WORDS];
        end
      end
      if (sub_valid_reg) begin
        if (sub_ctx_reg) begin
          d_b_reg[sub_index_reg] <= difference;
          borrow_b_reg           <= word_borrow[WORDS];
          if (sub_last_reg) mask_b_reg <= final_borrow;
        end else begin
          d_a_reg[sub_index_reg] <= difference;
          borrow_a_reg           <= word_borrow[WORDS];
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
