module rpk_mm_accum (
    input  wire         clk,
    input  wire         zeroize,
    // group g writes columns 4g-1 .. 4g+2, and the last group also 4g+3 and 4g+4
    input  wire         write_valid,
    input  wire         write_ctx,
    input  wire [  3:0] write_group,
    input  wire         write_last,
    input  wire [319:0] write_sum,
    input  wire [ 17:0] write_carry,
    // column 4c above the last group of c groups, one-hot by c for each
    // context, with bit 0 for column 64
    input  wire [ 15:0] acc_top_a,
    input  wire [ 15:0] acc_top_b,
    input  wire [ 15:0] res_top_a,
    input  wire [ 15:0] res_top_b,
    // accumulate read, one-hot by group for each context
    input  wire [ 15:0] acc_read_a,
    input  wire [ 15:0] acc_read_b,
    output wire [255:0] acc_sum,
    output wire [ 11:0] acc_carry,
    output wire [ 63:0] acc_top_sum,
    output wire [  2:0] acc_top_carry,
    // resolve read, one-hot by group for each context
    input  wire [ 15:0] res_read_a,
    input  wire [ 15:0] res_read_b,
    output wire [255:0] res_sum,
    output wire [ 11:0] res_carry,
    output wire [ 63:0] res_top_sum,
    output wire [  2:0] res_top_carry,
    // columns 0 and 1 for the quotient
    output wire [ 63:0] sum0_a,
    output wire [  2:0] carry0_a,
    output wire [ 63:0] sum1_a,
    output wire [  2:0] carry1_a,
    output wire [ 63:0] sum0_b,
    output wire [  2:0] carry0_b,
    output wire [ 63:0] sum1_b,
    output wire [  2:0] carry1_b
);

  localparam integer COLUMNS = 65;

  // columns 0 to 63, and column 64 on its own
  reg [63:0] sum_a_reg[0:63];
  reg [2:0] carry_a_reg[0:63];
  reg [63:0] sum_b_reg[0:63];
  reg [2:0] carry_b_reg[0:63];
  reg [63:0] sum64_a_reg;
  reg [2:0] carry64_a_reg;
  reg [63:0] sum64_b_reg;
  reg [2:0] carry64_b_reg;

  genvar j;
  generate
    for (j = 0; j < COLUMNS; j = j + 1) begin : g_column
      localparam integer LANE = j % 4;
      // group and word offset of a normal write, and of the last group's
      // extra write (columns 4g+3 and 4g+4)
      localparam integer GROUP = (LANE == 3) ? (j + 1) / 4 : (j - LANE) / 4;
      localparam integer OFFSET = (LANE == 3) ? 0 : LANE + 1;
      localparam integer LAST_GROUP = (LANE == 3) ? (j - 3) / 4 : (LANE == 0) ? j / 4 - 1 : -1;
      localparam integer LAST_OFFSET = (LANE == 3) ? 4 : 5;

      wire        normal_hit = write_valid && ({28'd0, write_group} == GROUP);
      wire        last_hit = write_valid && write_last && ({28'd0, write_group} == LAST_GROUP);
      wire [63:0] normal_sum = write_sum[64*OFFSET+:64];
      wire [ 2:0] normal_carry = write_carry[3*OFFSET+:3];
      wire [63:0] last_sum = (LAST_OFFSET == 4) ? write_sum[64*4+:64] : 64'd0;
      wire [ 2:0] last_carry = write_carry[3*LAST_OFFSET+:3];

      reg         write_a;
      reg         write_b;
      reg  [63:0] write_sum_j;
      reg  [ 2:0] write_carry_j;

      always @(*) begin
        write_a       = (normal_hit || last_hit) && !write_ctx;
        write_b       = (normal_hit || last_hit) && write_ctx;
        write_sum_j   = normal_hit ? normal_sum : last_sum;
        write_carry_j = normal_hit ? normal_carry : last_carry;
      end

      if (j < 64) begin : g_array
        always @(posedge clk) begin
          if (zeroize) begin
            sum_a_reg[j]   <= 64'd0;
            carry_a_reg[j] <= 3'd0;
            sum_b_reg[j]   <= 64'd0;
            carry_b_reg[j] <= 3'd0;
          end else begin
            if (write_a) begin
              sum_a_reg[j]   <= write_sum_j;
              carry_a_reg[j] <= write_carry_j;
            end
            if (write_b) begin
              sum_b_reg[j]   <= write_sum_j;
              carry_b_reg[j] <= write_carry_j;
            end
          end
        end
      end else begin : g_top
        always @(posedge clk) begin
          if (zeroize) begin
            sum64_a_reg   <= 64'd0;
            carry64_a_reg <= 3'd0;
            sum64_b_reg   <= 64'd0;
            carry64_b_reg <= 3'd0;
          end else begin
            if (write_a) begin
              sum64_a_reg   <= write_sum_j;
              carry64_a_reg <= write_carry_j;
            end
            if (write_b) begin
              sum64_b_reg   <= write_sum_j;
              carry64_b_reg <= write_carry_j;
            end
          end
        end
      end
    end
  endgenerate

  // quad reads and column 4c, each an and-or of the columns by its one-hot
  // selects
  genvar k;
  generate
    for (k = 0; k < 4; k = k + 1) begin : g_read
      reg [63:0] acc_sum_or;
      reg [ 2:0] acc_carry_or;
      reg [63:0] res_sum_or;
      reg [ 2:0] res_carry_or;
      integer    g;

      always @(*) begin
        acc_sum_or   = 64'd0;
        acc_carry_or = 3'd0;
        res_sum_or   = 64'd0;
        res_carry_or = 3'd0;
        for (g = 0; g < 16; g = g + 1) begin
          acc_sum_or = acc_sum_or | ({64{acc_read_a[g]}} & sum_a_reg[4*g+k]) |
                       ({64{acc_read_b[g]}} & sum_b_reg[4*g+k]);
          acc_carry_or = acc_carry_or | ({3{acc_read_a[g]}} & carry_a_reg[4*g+k]) |
                         ({3{acc_read_b[g]}} & carry_b_reg[4*g+k]);
          res_sum_or = res_sum_or | ({64{res_read_a[g]}} & sum_a_reg[4*g+k]) |
                       ({64{res_read_b[g]}} & sum_b_reg[4*g+k]);
          res_carry_or = res_carry_or | ({3{res_read_a[g]}} & carry_a_reg[4*g+k]) |
                         ({3{res_read_b[g]}} & carry_b_reg[4*g+k]);
        end
      end

      assign acc_sum[64*k+:64] = acc_sum_or;
      assign acc_carry[3*k+:3] = acc_carry_or;
      assign res_sum[64*k+:64] = res_sum_or;
      assign res_carry[3*k+:3] = res_carry_or;
    end
  endgenerate

  reg [63:0] acc_top_sum_or;
  reg [2:0] acc_top_carry_or;
  reg [63:0] res_top_sum_or;
  reg [2:0] res_top_carry_or;

  integer c;
  always @(*) begin
    acc_top_sum_or   = ({64{acc_top_a[0]}} & sum64_a_reg) | ({64{acc_top_b[0]}} & sum64_b_reg);
    acc_top_carry_or = ({3{acc_top_a[0]}} & carry64_a_reg) | ({3{acc_top_b[0]}} & carry64_b_reg);
    res_top_sum_or   = ({64{res_top_a[0]}} & sum64_a_reg) | ({64{res_top_b[0]}} & sum64_b_reg);
    res_top_carry_or = ({3{res_top_a[0]}} & carry64_a_reg) | ({3{res_top_b[0]}} & carry64_b_reg);
    for (c = 1; c < 16; c = c + 1) begin
      acc_top_sum_or = acc_top_sum_or | ({64{acc_top_a[c]}} & sum_a_reg[4*c]) |
                       ({64{acc_top_b[c]}} & sum_b_reg[4*c]);
      acc_top_carry_or = acc_top_carry_or | ({3{acc_top_a[c]}} & carry_a_reg[4*c]) |
                         ({3{acc_top_b[c]}} & carry_b_reg[4*c]);
      res_top_sum_or = res_top_sum_or | ({64{res_top_a[c]}} & sum_a_reg[4*c]) |
                       ({64{res_top_b[c]}} & sum_b_reg[4*c]);
      res_top_carry_or = res_top_carry_or | ({3{res_top_a[c]}} & carry_a_reg[4*c]) |
                         ({3{res_top_b[c]}} & carry_b_reg[4*c]);
    end
  end

  assign acc_top_sum = acc_top_sum_or;
  assign acc_top_carry = acc_top_carry_or;
  assign res_top_sum = res_top_sum_or;
  assign res_top_carry = res_top_carry_or;

  assign sum0_a = sum_a_reg[0];
  assign carry0_a = carry_a_reg[0];
  assign sum1_a = sum_a_reg[1];
  assign carry1_a = carry_a_reg[1];
  assign sum0_b = sum_b_reg[0];
  assign carry0_b = carry_b_reg[0];
  assign sum1_b = sum_b_reg[1];
  assign carry1_b = carry_b_reg[1];

endmodule
