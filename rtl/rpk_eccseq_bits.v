`include "rpk_defs.vh"

module rpk_eccseq_bits (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   clear,
    input  wire                   load_next,
    input  wire                   boundary,
    input  wire                   boundary_zero,
    input  wire                   shift,
    input  wire                   cap_next,
    input  wire                   cap_cmp,
    input  wire                   cap_key,
    input  wire                   cap_u,
    input  wire [`RPK_WORD_W-1:0] rsp_w0,
    // only the top two bits of the last word are clamp bits
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`RPK_WORD_W-1:0] rsp_wtop,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                   ladder_t,
    output wire                   ladder_f,
    output wire [            4:0] kbit_t,
    output wire [            4:0] kbit_f,
    output wire                   ubit_t,
    output wire                   ubit_f,
    output wire                   mismatch
);

  localparam WORD_W = `RPK_WORD_W;

  // scalar word in use, each rail shifted on its own
  reg  [WORD_W-1:0] next_reg;
  reg  [WORD_W-1:0] word_t_reg;
  reg  [WORD_W-1:0] word_f_reg;
  reg               prev_t_reg;
  reg               prev_f_reg;

  // bits as consumed, and the last whole word
  reg  [WORD_W-1:0] used_reg;
  reg  [WORD_W-1:0] spent_reg;
  reg               mismatch_reg;

  // clamp bits of the x25519 scalar and bit 255 of u
  reg  [       4:0] kbit_t_reg;
  reg  [       4:0] kbit_f_reg;
  reg               ubit_t_reg;
  reg               ubit_f_reg;

  wire [WORD_W-1:0] next_word;
  wire [WORD_W-1:0] boundary_word;

  // the loop may start in the cycle of the first probe's done
  assign next_word = cap_next ? rsp_w0 : next_reg;
  assign boundary_word = next_reg & {WORD_W{!boundary_zero}};

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      next_reg <= {WORD_W{1'b0}};
    end else if (cap_next) begin
      next_reg <= rsp_w0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      word_t_reg <= {WORD_W{1'b0}};
      word_f_reg <= {WORD_W{1'b1}};
      prev_t_reg <= 1'b0;
      prev_f_reg <= 1'b1;
      used_reg   <= {WORD_W{1'b0}};
    end else if (load_next) begin
      // the ladder enters with R1, R0 = 2P, P in the file, as after a set bit above the scalar
      word_t_reg <= next_word;
      word_f_reg <= ~next_word;
      prev_t_reg <= 1'b1;
      prev_f_reg <= 1'b0;
      used_reg   <= {WORD_W{1'b0}};
    end else if (boundary) begin
      word_t_reg <= boundary_word;
      word_f_reg <= ~boundary_word;
    end else if (shift) begin
      word_t_reg <= {word_t_reg[WORD_W-2:0], 1'b0};
      word_f_reg <= {word_f_reg[WORD_W-2:0], 1'b1};
      prev_t_reg <= word_t_reg[WORD_W-1];
      prev_f_reg <= word_f_reg[WORD_W-1];
      used_reg   <= {used_reg[WORD_W-2:0], word_t_reg[WORD_W-1]};
    end
  end

  // second read of each spent word against the bits that drove the swaps
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      spent_reg    <= {WORD_W{1'b0}};
      mismatch_reg <= 1'b0;
    end else begin
      if (boundary) begin
        spent_reg <= used_reg;
      end
      mismatch_reg <= cap_cmp && (rsp_w0 != spent_reg);
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      kbit_t_reg <= 5'b00000;
      kbit_f_reg <= 5'b11111;
      ubit_t_reg <= 1'b0;
      ubit_f_reg <= 1'b1;
    end else begin
      if (cap_key) begin
        kbit_t_reg <= {rsp_wtop[63], rsp_wtop[62], rsp_w0[2:0]};
        kbit_f_reg <= ~{rsp_wtop[63], rsp_wtop[62], rsp_w0[2:0]};
      end
      if (cap_u) begin
        ubit_t_reg <= rsp_wtop[63];
        ubit_f_reg <= !rsp_wtop[63];
      end
    end
  end

  // swap of a step is the previous bit xor the current one
  assign ladder_t = prev_t_reg ^ word_t_reg[WORD_W-1];
  assign ladder_f = prev_f_reg ~^ word_f_reg[WORD_W-1];
  assign kbit_t   = kbit_t_reg;
  assign kbit_f   = kbit_f_reg;
  assign ubit_t   = ubit_t_reg;
  assign ubit_f   = ubit_f_reg;
  assign mismatch = mismatch_reg;

endmodule
