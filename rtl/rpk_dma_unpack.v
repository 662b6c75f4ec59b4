`include "rpk_defs.vh"

module rpk_dma_unpack (
    input  wire [`RPK_WORD_W-1:0] word_0,
    input  wire [`RPK_WORD_W-1:0] word_1,
    input  wire [`RPK_WORD_W-1:0] word_2,
    input  wire [            2:0] pad,
    input  wire                   le,
    input  wire [`RPK_AXI_SW-1:0] strb,
    output wire [`RPK_AXI_DW-1:0] beat
);

  localparam BYTES = `RPK_WORD_W / 8;

  reg [`RPK_WORD_W-1:0] order_0;
  reg [`RPK_WORD_W-1:0] order_1;
  reg [`RPK_WORD_W-9:0] order_2;
  reg [`RPK_AXI_DW-1:0] chunk;
  reg [`RPK_AXI_DW-1:0] keep;
  wire [`RPK_AXI_DW+`RPK_WORD_W-9:0] joined;
  integer b;

  // memory byte order
  always @(*) begin
    for (b = 0; b < BYTES; b = b + 1) begin
      order_0[8*b+:8] = le ? word_0[8*b+:8] : word_0[8*(BYTES-1-b)+:8];
      order_1[8*b+:8] = le ? word_1[8*b+:8] : word_1[8*(BYTES-1-b)+:8];
    end
    for (b = 0; b < BYTES - 1; b = b + 1) begin
      order_2[8*b+:8] = le ? word_2[8*b+:8] : word_2[8*(BYTES-1-b)+:8];
    end
  end

  // drop the pad bytes ahead of a big-endian field
  assign joined = {order_2, order_1, order_0};

  always @(*) begin
    case (pad)
      3'd1:    chunk = joined[8+:`RPK_AXI_DW];
      3'd2:    chunk = joined[16+:`RPK_AXI_DW];
      3'd3:    chunk = joined[24+:`RPK_AXI_DW];
      3'd4:    chunk = joined[32+:`RPK_AXI_DW];
      3'd5:    chunk = joined[40+:`RPK_AXI_DW];
      3'd6:    chunk = joined[48+:`RPK_AXI_DW];
      3'd7:    chunk = joined[56+:`RPK_AXI_DW];
      default: chunk = joined[0+:`RPK_AXI_DW];
    endcase
  end

  // bytes outside the field read zero
  always @(*) begin
    for (b = 0; b < `RPK_AXI_SW; b = b + 1) begin
      keep[8*b+:8] = {8{strb[b]}};
    end
  end

  assign beat = chunk & keep;

endmodule
