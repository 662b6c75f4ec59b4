`include "rpk_defs.vh"

module rpk_entropy (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  enable,
    input  wire                  zeroize,
    input  wire                  s_entropy_valid,
    output wire                  s_entropy_ready,
    input  wire [`RPK_ENT_W-1:0] s_entropy_data,
    input  wire                  reserve,
    input  wire [           5:0] reserve_words,
    input  wire                  cancel,
    output wire                  reserved,
    output wire                  words_ready,
    input  wire                  pop,
    output wire [`RPK_ENT_W-1:0] pop_data,
    output wire                  stall,
    output wire                  fail
);

  localparam COUNT_W = $clog2(`RPK_ENT_DEPTH + 1);
  localparam TIMER_W = $clog2(`RPK_ENT_STALL_BOUND + 1);
  localparam [TIMER_W-1:0] BOUND = `RPK_ENT_STALL_BOUND;

  reg                   last_valid_reg;
  reg  [`RPK_ENT_W-1:0] last_word_reg;
  reg                   fail_reg;
  reg                   reserved_reg;
  reg  [           5:0] need_reg;
  reg  [   TIMER_W-1:0] timer_reg;

  wire                  fifo_ready;
  wire                  fifo_valid;
  wire [`RPK_ENT_W-1:0] fifo_data;
  wire [   COUNT_W-1:0] fifo_count;
  wire                  accept;
  wire                  repeated;
  wire                  flush;
  wire                  discard;
  wire                  take;
  wire                  unused_fifo_zeroize_busy;
  wire                  unused_fifo_fault;

  // input handshake and repetition check
  assign s_entropy_ready = rst_n && enable && !zeroize && fifo_ready;
  assign accept = s_entropy_valid && s_entropy_ready;
  assign repeated = accept && last_valid_reg && (s_entropy_data == last_word_reg);
  // The words of a reservation that ends unmet belong to a failed job. They are all in the
  // buffer, since it holds fewer than the reservation, and are dropped so that no later job
  // takes them.
  assign discard = stall || (cancel && reserved_reg);
  assign flush = zeroize || repeated || discard;

  // a repeat clears the reference, so the next word starts a new comparison
  always @(posedge clk) begin
    if (!rst_n || zeroize || repeated) begin
      last_valid_reg <= 1'b0;
      last_word_reg  <= {`RPK_ENT_W{1'b0}};
    end else if (accept) begin
      last_valid_reg <= 1'b1;
      last_word_reg  <= s_entropy_data;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      fail_reg <= 1'b0;
    end else begin
      fail_reg <= repeated;
    end
  end

  rpk_fifo #(
      .WIDTH(`RPK_ENT_W),
      .DEPTH(`RPK_ENT_DEPTH)
  ) u_fifo (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .zeroize     (zeroize),
      .zeroize_busy(unused_fifo_zeroize_busy),
      .s_valid     (accept && !repeated),
      .s_ready     (fifo_ready),
      .s_data      (s_entropy_data),
      .m_valid     (fifo_valid),
      .m_ready     (take),
      .m_data      (fifo_data),
      .count       (fifo_count),
      .fault       (unused_fifo_fault)
  );

  // reservation, the timer counts the cycles since the reserve pulse
  assign words_ready = reserved_reg && ({{(COUNT_W - 6) {1'b0}}, need_reg} <= fifo_count);
  assign stall = reserved_reg && !words_ready && (timer_reg == BOUND);
  assign take = pop && words_ready && fifo_valid;

  always @(posedge clk) begin
    if (!rst_n || zeroize || repeated || cancel || stall) begin
      reserved_reg <= 1'b0;
      need_reg     <= 6'd0;
      timer_reg    <= {TIMER_W{1'b0}};
    end else if (reserve) begin
      reserved_reg <= reserve_words != 6'd0;
      need_reg     <= reserve_words;
      timer_reg    <= {{(TIMER_W - 1) {1'b0}}, 1'b1};
    end else if (reserved_reg) begin
      if (timer_reg != BOUND) begin
        timer_reg <= timer_reg + 1'b1;
      end
      if (take) begin
        need_reg <= need_reg - 6'd1;
        if (need_reg == 6'd1) begin
          reserved_reg <= 1'b0;
        end
      end
    end
  end

  // words leave only on a pop
  assign pop_data = take ? fifo_data : {`RPK_ENT_W{1'b0}};
  assign reserved = reserved_reg;
  assign fail = fail_reg;

endmodule
