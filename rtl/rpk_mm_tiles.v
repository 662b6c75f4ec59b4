module rpk_mm_tiles #(
    parameter LOW      = 0,
    parameter COPIES   = 1,
    parameter B_COPIES = 1
) (
    // a low product reads only the quarters of a copy below its diagonal
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [  64*COPIES-1:0] a,
    input  wire [64*B_COPIES-1:0] b,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [          511:0] tiles
);

  // tile (p, q) is a_p * b_q at bit 16 (p + q), and a low product keeps p + q <= 3
  genvar p, q;
  generate
    for (p = 0; p < 4; p = p + 1) begin : g_row
      for (q = 0; q < 4; q = q + 1) begin : g_col
        if (LOW == 0 || p + q <= 3) begin : g_tile
          // copy q * COPIES / 4 of a feeds column q, and copy p * B_COPIES / 4
          // of b feeds row p
          rpk_mul16 u_mul (
              .a(a[64*(q*COPIES/4)+16*p+:16]),
              .b(b[64*(p*B_COPIES/4)+16*q+:16]),
              .p(tiles[32*(4*p+q)+:32])
          );
        end else begin : g_none
          assign tiles[32*(4*p+q)+:32] = 32'd0;
        end
      end
    end
  endgenerate

endmodule
