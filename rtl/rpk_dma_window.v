`include "rpk_defs.vh"

module rpk_dma_window (
    input  wire [`RPK_AXI_AW-`RPK_WIN_SHIFT-1:0] page,
    input  wire [                           1:0] pages,
    input  wire                                  empty,
    input  wire [`RPK_AXI_AW-`RPK_WIN_SHIFT-1:0] win_base,
    input  wire [`RPK_AXI_AW-`RPK_WIN_SHIFT-1:0] win_limit,
    output wire                                  in_window
);

  localparam PAGE_W = `RPK_AXI_AW - `RPK_WIN_SHIFT;
  localparam PART_W = 10;
  localparam PARTS = 4;
  localparam WIDE_W = PART_W * PARTS;

  wire base_below;
  wire first_below;
  wire second_on_limit;
  wire third_on_limit;

  // Each compare is split in parts of ten bits joined by a short tree, so
  // that no carry runs the whole width in the issue cycle.
  function less;
    input [WIDE_W-1:0] a;
    input [WIDE_W-1:0] b;
    reg [PARTS-1:0] lt;
    reg [PARTS-1:1] eq;
    integer i;
    begin
      for (i = 0; i < PARTS; i = i + 1) begin
        lt[i] = a[i*PART_W+:PART_W] < b[i*PART_W+:PART_W];
      end
      for (i = 1; i < PARTS; i = i + 1) begin
        eq[i] = a[i*PART_W+:PART_W] == b[i*PART_W+:PART_W];
      end
      less = lt[3] || (eq[3] && lt[2]) || (eq[3] && eq[2] && lt[1]) || (eq[3] && eq[2] && eq[1] && lt[0]);
    end
  endfunction

  // Whether a + 2^k equals b modulo the width, checked bit by bit without a
  // carry chain: the carry into each bit is taken from b and checked against
  // the bit below. A sum that wraps lies below a, which the limit compare
  // already refuses.
  function sum_is;
    input [PAGE_W-1:0] a;
    input [PAGE_W-1:0] b;
    input integer k;
    reg [PAGE_W-1:0] carry;
    reg ok;
    integer i;
    begin
      carry = a ^ b;
      ok = 1'b1;
      for (i = 0; i < PAGE_W; i = i + 1) begin
        if (i < k) begin
          ok = ok && !carry[i];
        end else if (i == k) begin
          ok = ok && carry[i];
        end else begin
          ok = ok && (carry[i] == (a[i-1] && carry[i-1]));
        end
      end
      sum_is = ok;
    end
  endfunction

  // The last page touched must lie below the exclusive limit. The first page
  // is compared, and a second or third page is below the limit unless the
  // page before it is the last below. An empty or inverted window admits
  // nothing.
  assign base_below = less(
      {{(WIDE_W - PAGE_W) {1'b0}}, page}, {{(WIDE_W - PAGE_W) {1'b0}}, win_base}
  );
  assign first_below = less(
      {{(WIDE_W - PAGE_W) {1'b0}}, page}, {{(WIDE_W - PAGE_W) {1'b0}}, win_limit}
  );
  assign second_on_limit = sum_is(page, win_limit, 0);
  assign third_on_limit = sum_is(page, win_limit, 1);
  assign in_window = !empty && !base_below && first_below && !((pages != 2'd1) && second_on_limit) &&
      !((pages == 2'd3) && third_on_limit);

endmodule
