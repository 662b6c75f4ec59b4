module rpk_mm_csa #(
    parameter WIDTH = 128,
    parameter COUNT = 7
) (
    input  wire [COUNT*WIDTH-1:0] operands,
    output wire [      WIDTH-1:0] sum,
    output wire [      WIDTH-1:0] carry
);

  function integer count_at;
    input integer level;
    integer k;
    integer n;
    begin
      n = COUNT;
      for (k = 0; k < 32; k = k + 1) begin
        if (k < level && n > 2) n = 2 * (n / 3) + n % 3;
      end
      count_at = n;
    end
  endfunction

  function integer level_total;
    input integer first;
    integer k;
    integer n;
    begin
      n = first;
      level_total = 0;
      for (k = 0; k < 32; k = k + 1) begin
        if (n > 2) begin
          n = 2 * (n / 3) + n % 3;
          level_total = level_total + 1;
        end
      end
    end
  endfunction

  localparam integer LEVELS = level_total(COUNT);

  // each level adds three operands into two; the tree works modulo 2^WIDTH
  genvar l, i;
  generate
    if (LEVELS == 0) begin : g_short
      assign sum = operands[WIDTH-1:0];
      if (COUNT > 1) begin : g_pair
        assign carry = operands[2*WIDTH-1:WIDTH];
      end else begin : g_single
        assign carry = {WIDTH{1'b0}};
      end
    end else begin : g_tree
      for (l = 0; l < LEVELS; l = l + 1) begin : g_level
        localparam integer N = count_at(l);
        localparam integer G = N / 3;
        wire [N*WIDTH-1:0] in;
        wire [(N-G)*WIDTH-1:0] out;

        if (l == 0) begin : g_first
          assign in = operands;
        end else begin : g_next
          assign in = g_level[l-1].out;
        end

        for (i = 0; i < G; i = i + 1) begin : g_add
          wire [WIDTH-1:0] x = in[(3*i)*WIDTH+:WIDTH];
          wire [WIDTH-1:0] y = in[(3*i+1)*WIDTH+:WIDTH];
          wire [WIDTH-1:0] z = in[(3*i+2)*WIDTH+:WIDTH];
          wire [WIDTH-2:0] majority = (x[WIDTH-2:0] & y[WIDTH-2:0]) |
                                      (x[WIDTH-2:0] & z[WIDTH-2:0]) |
                                      (y[WIDTH-2:0] & z[WIDTH-2:0]);
          assign out[(2*i)*WIDTH+:WIDTH]   = x ^ y ^ z;
          assign out[(2*i+1)*WIDTH+:WIDTH] = {majority, 1'b0};
        end

        if (N > 3 * G) begin : g_pass
          assign out[(N-G)*WIDTH-1:2*G*WIDTH] = in[N*WIDTH-1:3*G*WIDTH];
        end
      end

      assign sum   = g_level[LEVELS-1].out[WIDTH-1:0];
      assign carry = g_level[LEVELS-1].out[2*WIDTH-1:WIDTH];
    end
  endgenerate

endmodule
