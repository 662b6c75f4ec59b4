`include "rpk_defs.vh"

module rpk_dma_window (
    input  wire [`RPK_AXI_AW-`RPK_WIN_SHIFT-1:0] page,
    input  wire [  `RPK_AXI_AW-`RPK_WIN_SHIFT:0] page_up,
    input  wire [  `RPK_AXI_AW-`RPK_WIN_SHIFT:0] page_two,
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
  wire one_below;
  wire two_below;
  wire three_below;
  wire last_below;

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

  // the last page touched must lie below the exclusive limit; an empty or
  // inverted window admits nothing
  assign base_below = less(
      {{(WIDE_W - PAGE_W) {1'b0}}, page}, {{(WIDE_W - PAGE_W) {1'b0}}, win_base}
  );
  assign one_below = less(
      {{(WIDE_W - PAGE_W) {1'b0}}, page}, {{(WIDE_W - PAGE_W) {1'b0}}, win_limit}
  );
  assign two_below = less(
      {{(WIDE_W - PAGE_W - 1) {1'b0}}, page_up}, {{(WIDE_W - PAGE_W) {1'b0}}, win_limit}
  );
  assign three_below = less(
      {{(WIDE_W - PAGE_W - 1) {1'b0}}, page_two}, {{(WIDE_W - PAGE_W) {1'b0}}, win_limit}
  );
  assign last_below = (pages == 2'd1) ? one_below : (pages == 2'd2) ? two_below : three_below;
  assign in_window = !empty && !base_below && last_below;

endmodule
