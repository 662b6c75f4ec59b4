`include "rpk_defs.vh"

module rpk_dma_pack (
    input  wire [`RPK_AXI_DW-1:0] beat,
    input  wire [`RPK_WORD_W-9:0] carry,
    input  wire [            2:0] pad,
    input  wire                   le,
    output wire [`RPK_WORD_W-1:0] word_lo,
    output wire [`RPK_WORD_W-1:0] word_hi
);

  localparam BYTES = `RPK_WORD_W / 8;

  reg [`RPK_AXI_DW-1:0] chunk;
  reg [`RPK_WORD_W-1:0] swap_lo;
  reg [`RPK_WORD_W-1:0] swap_hi;
  wire [`RPK_AXI_DW+`RPK_WORD_W-9:0] joined;
  integer b;

  // a big-endian field is preceded by pad zero bytes so that its words align
  assign joined = {beat, carry};

  always @(*) begin
    case (pad)
      3'd1:    chunk = joined[48+:`RPK_AXI_DW];
      3'd2:    chunk = joined[40+:`RPK_AXI_DW];
      3'd3:    chunk = joined[32+:`RPK_AXI_DW];
      3'd4:    chunk = joined[24+:`RPK_AXI_DW];
      3'd5:    chunk = joined[16+:`RPK_AXI_DW];
      3'd6:    chunk = joined[8+:`RPK_AXI_DW];
      3'd7:    chunk = joined[0+:`RPK_AXI_DW];
      default: chunk = joined[56+:`RPK_AXI_DW];
    endcase
  end

  // byte order
  always @(*) begin
    for (b = 0; b < BYTES; b = b + 1) begin
      swap_lo[8*b+:8] = chunk[8*(BYTES-1-b)+:8];
      swap_hi[8*b+:8] = chunk[`RPK_WORD_W+8*(BYTES-1-b)+:8];
    end
  end

  assign word_lo = le ? chunk[`RPK_WORD_W-1:0] : swap_lo;
  assign word_hi = le ? chunk[`RPK_AXI_DW-1:`RPK_WORD_W] : swap_hi;

endmodule
