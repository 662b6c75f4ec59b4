module rpk_mm_store (
    input  wire          clk,
    input  wire          clear,
    input  wire          word_we,
    input  wire [   5:0] word_addr,
    input  wire [  63:0] word_data,
    input  wire          quad_we,
    input  wire [   3:0] quad_addr,
    input  wire [ 255:0] quad_data,
    input  wire          all_we,
    input  wire [4095:0] all_data,
    output wire [4095:0] words
);

  genvar j;
  generate
    for (j = 0; j < 64; j = j + 1) begin : g_word
      reg [63:0] word_reg;

      always @(posedge clk) begin
        if (clear) word_reg <= 64'd0;
        else if (all_we) word_reg <= all_data[64*j+:64];
        else if (quad_we && {28'd0, quad_addr} == j / 4) word_reg <= quad_data[64*(j%4)+:64];
        else if (word_we && {26'd0, word_addr} == j) word_reg <= word_data;
      end

      assign words[64*j+:64] = word_reg;
    end
  endgenerate

endmodule
