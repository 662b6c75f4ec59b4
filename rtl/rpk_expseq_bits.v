`include "rpk_defs.vh"

module rpk_expseq_bits (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   clear,
    input  wire                   load_next,
    input  wire                   load_exp,
    input  wire                   boundary,
    input  wire                   boundary_zero,
    input  wire                   shift_p,
    input  wire                   shift_q,
    input  wire                   cap_next,
    input  wire                   cap_exp,
    input  wire                   cap_cmp,
    input  wire [`RPK_WORD_W-1:0] rsp_w0,
    input  wire [`RPK_WORD_W-1:0] rsp_wtop,
    output wire                   swap_p_t,
    output wire                   swap_p_f,
    output wire                   swap_q_t,
    output wire                   swap_q_f,
    output wire                   mismatch
);

  localparam WORD_W = `RPK_WORD_W;
  localparam E_BITS = `RPK_XSEQ_E_BITS;

  // words on their way to the swap, each rail shifted on its own
  reg  [WORD_W-1:0] next_p_reg;
  reg  [WORD_W-1:0] next_q_reg;
  reg  [WORD_W-1:0] word_p_t_reg;
  reg  [WORD_W-1:0] word_p_f_reg;
  reg  [WORD_W-1:0] word_q_t_reg;
  reg  [WORD_W-1:0] word_q_f_reg;
  reg               prev_p_t_reg;
  reg               prev_p_f_reg;
  reg               prev_q_t_reg;
  reg               prev_q_f_reg;
  reg  [E_BITS-1:0] exp_reg;

  // bits as consumed, and the last whole word of each
  reg  [WORD_W-1:0] used_p_reg;
  reg  [WORD_W-1:0] used_q_reg;
  reg  [WORD_W-1:0] spent_p_reg;
  reg  [WORD_W-1:0] spent_q_reg;
  reg               mismatch_reg;

  wire [WORD_W-1:0] exp_word;
  wire [WORD_W-1:0] boundary_p;
  wire [WORD_W-1:0] boundary_q;
  wire              load;
  wire [WORD_W-1:0] load_p;
  wire [WORD_W-1:0] load_q;

  assign exp_word   = {exp_reg, {(WORD_W - E_BITS) {1'b0}}};
  assign boundary_p = next_p_reg & {WORD_W{!boundary_zero}};
  assign boundary_q = next_q_reg & {WORD_W{!boundary_zero}};
  assign load       = load_next || load_exp || boundary;
  assign load_p     = load_exp ? exp_word : boundary ? boundary_p : next_p_reg;
  assign load_q     = load_exp ? exp_word : boundary ? boundary_q : next_q_reg;

  // prefetched words and the public exponent
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      next_p_reg <= {WORD_W{1'b0}};
      next_q_reg <= {WORD_W{1'b0}};
      exp_reg    <= {E_BITS{1'b0}};
    end else begin
      if (cap_next) begin
        next_p_reg <= rsp_w0;
        next_q_reg <= rsp_wtop;
      end
      if (cap_exp) begin
        exp_reg <= rsp_w0[E_BITS-1:0];
      end
    end
  end

  // rail p
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      word_p_t_reg <= {WORD_W{1'b0}};
      word_p_f_reg <= {WORD_W{1'b1}};
      prev_p_t_reg <= 1'b0;
      prev_p_f_reg <= 1'b1;
      used_p_reg   <= {WORD_W{1'b0}};
    end else if (load) begin
      word_p_t_reg <= load_p;
      word_p_f_reg <= ~load_p;
      if (!boundary) begin
        prev_p_t_reg <= 1'b0;
        prev_p_f_reg <= 1'b1;
      end
    end else if (shift_p) begin
      word_p_t_reg <= {word_p_t_reg[WORD_W-2:0], 1'b0};
      word_p_f_reg <= {word_p_f_reg[WORD_W-2:0], 1'b1};
      prev_p_t_reg <= word_p_t_reg[WORD_W-1];
      prev_p_f_reg <= word_p_f_reg[WORD_W-1];
      used_p_reg   <= {used_p_reg[WORD_W-2:0], word_p_t_reg[WORD_W-1]};
    end
  end

  // rail q
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      word_q_t_reg <= {WORD_W{1'b0}};
      word_q_f_reg <= {WORD_W{1'b1}};
      prev_q_t_reg <= 1'b0;
      prev_q_f_reg <= 1'b1;
      used_q_reg   <= {WORD_W{1'b0}};
    end else if (load) begin
      word_q_t_reg <= load_q;
      word_q_f_reg <= ~load_q;
      if (!boundary) begin
        prev_q_t_reg <= 1'b0;
        prev_q_f_reg <= 1'b1;
      end
    end else if (shift_q) begin
      word_q_t_reg <= {word_q_t_reg[WORD_W-2:0], 1'b0};
      word_q_f_reg <= {word_q_f_reg[WORD_W-2:0], 1'b1};
      prev_q_t_reg <= word_q_t_reg[WORD_W-1];
      prev_q_f_reg <= word_q_f_reg[WORD_W-1];
      used_q_reg   <= {used_q_reg[WORD_W-2:0], word_q_t_reg[WORD_W-1]};
    end
  end

  // second read of each spent word against the bits that drove the swaps
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      spent_p_reg  <= {WORD_W{1'b0}};
      spent_q_reg  <= {WORD_W{1'b0}};
      mismatch_reg <= 1'b0;
    end else begin
      if (boundary) begin
        spent_p_reg <= used_p_reg;
        spent_q_reg <= used_q_reg;
      end
      mismatch_reg <= cap_cmp && ((rsp_w0 != spent_p_reg) || (rsp_wtop != spent_q_reg));
    end
  end

  // swap of a step is the previous bit xor the current one
  assign swap_p_t = prev_p_t_reg ^ word_p_t_reg[WORD_W-1];
  assign swap_p_f = prev_p_f_reg ~^ word_p_f_reg[WORD_W-1];
  assign swap_q_t = prev_q_t_reg ^ word_q_t_reg[WORD_W-1];
  assign swap_q_f = prev_q_f_reg ~^ word_q_f_reg[WORD_W-1];
  assign mismatch = mismatch_reg;

endmodule
