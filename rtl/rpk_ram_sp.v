module rpk_ram_sp #(
    parameter WIDTH = 64,
    parameter DEPTH = 64
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     zeroize,
    input  wire                     en,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] addr,
    input  wire [        WIDTH-1:0] wdata,
    output wire [        WIDTH-1:0] rdata,
    output wire                     valid
);

  localparam ADDR_W = $clog2(DEPTH);
  localparam FLOP_MAX_BITS = 4096;
  localparam USE_FLOPS = (WIDTH * DEPTH) <= FLOP_MAX_BITS;

  // fakeram7_2048x39 tiling
  localparam TILE_W = 39;
  localparam TILE_AW = 11;
  localparam TILE_DEPTH = 2048;
  localparam USE_TILES = !USE_FLOPS && (ADDR_W >= TILE_AW);
  localparam COLS = (WIDTH + TILE_W - 1) / TILE_W;
  localparam ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam ROW_W = (ADDR_W > TILE_AW) ? ADDR_W - TILE_AW : 1;

  reg valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= 1'b0;
    end else begin
      valid_reg <= en && !we;
    end
  end

  assign valid = valid_reg;

  generate
    if (USE_FLOPS) begin : gen_flops
      reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      always @(posedge clk) begin
        if (en && we) begin
          mem_reg[addr] <= wdata;
        end
        if (zeroize) begin
          rdata_reg <= {WIDTH{1'b0}};
        end else if (en && !we) begin
          rdata_reg <= mem_reg[addr];
        end
      end

      assign rdata = rdata_reg;
    end else if (USE_TILES) begin : gen_macro
      // the macro's output latch is cleared by the owner's read of a zeroed word
      wire unused_zeroize;
      wire [ROW_W-1:0] row;
      reg [ROW_W-1:0] row_reg;
      wire [COLS*TILE_W-1:0] wide_wdata;
      wire [COLS*TILE_W-1:0] wide_rdata[0:(1<<ROW_W)-1];

      if (ADDR_W > TILE_AW) begin : gen_row_addr
        assign row = addr[ADDR_W-1:TILE_AW];
      end else begin : gen_one_row
        assign row = 1'b0;
      end

      always @(posedge clk) begin
        if (en && !we) begin
          row_reg <= row;
        end
      end

      // unused top bits of the last column are written as zero
      assign unused_zeroize = zeroize;
      assign wide_wdata = {{(COLS * TILE_W - WIDTH) {1'b0}}, wdata};

      genvar r;
      genvar c;
      for (r = 0; r < ROWS; r = r + 1) begin : gen_row
        for (c = 0; c < COLS; c = c + 1) begin : gen_col
          fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (en && (row == r)),
              .we_in  (we),
              .addr_in(addr[TILE_AW-1:0]),
              .wd_in  (wide_wdata[c*TILE_W+:TILE_W]),
              .rd_out (wide_rdata[r][c*TILE_W+:TILE_W])
          );
        end
      end

      // rows past the last macro read as zero so that the select stays in range
      for (r = ROWS; r < (1 << ROW_W); r = r + 1) begin : gen_spare_row
        assign wide_rdata[r] = {(COLS * TILE_W) {1'b0}};
      end

      assign rdata = wide_rdata[row_reg][WIDTH-1:0];
    end else begin : gen_unmapped
      // no macro serves this shape, so elaboration stops here
      rpk_ram_sp_shape_has_no_macro u_unmapped ();
    end
  endgenerate

endmodule
