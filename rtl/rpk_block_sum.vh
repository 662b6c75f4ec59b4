  // A word sum with a carry in, formed in 16-bit blocks with and without a carry in and
  // chosen by the carry out of the block below, so no carry chain runs past a block.
  // Synthesis may otherwise build a word-long ripple where it expects time to spare.
  function [`RPK_WORD_W:0] block_sum;
    input [`RPK_WORD_W-1:0] block_a;
    input [`RPK_WORD_W-1:0] block_b;
    input block_carry_in;
    integer block_k;
    reg [16:0] block_plain;
    // the low bit of the sum with a carry in only carries it
    /* verilator lint_off UNUSEDSIGNAL */
    reg [17:0] block_plus_one;
    /* verilator lint_on UNUSEDSIGNAL */
    reg block_carry;
    begin
      block_carry = block_carry_in;
      for (block_k = 0; block_k < `RPK_WORD_W / 16; block_k = block_k + 1) begin
        block_plain = {1'b0, block_a[block_k*16+:16]} + {1'b0, block_b[block_k*16+:16]};
        block_plus_one = {1'b0, block_a[block_k*16+:16], 1'b1} +
            {1'b0, block_b[block_k*16+:16], 1'b1};
        block_sum[block_k*16+:16] = block_carry ? block_plus_one[16:1] : block_plain[15:0];
        block_carry = block_carry ? block_plus_one[17] : block_plain[16];
      end
      block_sum[`RPK_WORD_W] = block_carry;
    end
  endfunction
