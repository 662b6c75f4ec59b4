`include "rpk_defs.vh"

module rpk_dma_window (
    input  wire [`RPK_AXI_AW-1:0] addr,
    input  wire [           12:0] bytes,
    input  wire [`RPK_AXI_AW-1:0] win_base,
    input  wire [`RPK_AXI_AW-1:0] win_limit,
    output wire                   in_window
);

  wire [`RPK_AXI_AW:0] access_end;

  assign access_end = {1'b0, addr} + {{(`RPK_AXI_AW - 12) {1'b0}}, bytes};

  // limit is exclusive; an empty or inverted window admits nothing
  assign in_window  = (bytes != 13'd0) && (addr >= win_base) && (access_end <= {1'b0, win_limit});

endmodule
