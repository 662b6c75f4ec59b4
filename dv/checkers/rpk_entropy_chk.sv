`include "rpk_defs.vh"

module rpk_entropy_chk (
    input wire                  clk,
    input wire                  rst_n,
    input wire                  enable,
    input wire                  zeroize,
    input wire                  s_entropy_valid,
    input wire                  s_entropy_ready,
    input wire [`RPK_ENT_W-1:0] s_entropy_data,
    input wire                  reserve,
    input wire [           5:0] reserve_words,
    input wire                  reserved,
    input wire                  words_ready,
    input wire                  pop,
    input wire [`RPK_ENT_W-1:0] pop_data,
    input wire                  stall,
    input wire                  fail,
    input wire [`RPK_ENT_W-1:0] storage        [0:`RPK_ENT_DEPTH-1],
    input wire [`RPK_ENT_W-1:0] last_word
);

  localparam [6:0] DEPTH = `RPK_ENT_DEPTH;
  localparam CYCLE_W = 16;
  localparam [CYCLE_W-1:0] BOUND = `RPK_ENT_STALL_BOUND;

  reg [CYCLE_W-1:0] wait_cycles_reg;

  // cycles since the reserve pulse while the words are short
  always @(posedge clk) begin
    if (!rst_n || !reserved || reserve) begin
      wait_cycles_reg <= {{(CYCLE_W - 1) {1'b0}}, 1'b1};
    end else begin
      wait_cycles_reg <= wait_cycles_reg + 1'b1;
    end
  end

  a_ready_gated :
  assert property (@(posedge clk) (!rst_n || !enable || zeroize) |-> !s_entropy_ready)
  else $error("entropy_chk: ready while disabled, in reset or zeroizing");

  a_reserve_size :
  assert property (@(posedge clk) disable iff (!rst_n) reserve |-> ({1'b0, reserve_words} <= DEPTH))
  else $error("entropy_chk: reservation larger than the buffer");

  a_reserve_once :
  assert property (@(posedge clk) disable iff (!rst_n) reserve |-> !reserved)
  else $error("entropy_chk: reservation while one is held");

  a_pop_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> words_ready)
  else $error("entropy_chk: pop without words ready");

  a_pop_data_gated :
  assert property (@(posedge clk) (pop_data != {`RPK_ENT_W{1'b0}}) |-> pop && words_ready)
  else $error("entropy_chk: entropy word on pop_data without a pop");

  a_stall_timing :
  assert property (@(posedge clk) disable iff (!rst_n)
      stall |-> reserved && !words_ready && (wait_cycles_reg == BOUND))
  else $error("entropy_chk: stall not at the bound");

  a_stall_due :
  assert property (@(posedge clk) disable iff (!rst_n)
      reserved && !words_ready && (wait_cycles_reg == BOUND) |-> stall)
  else $error("entropy_chk: words short at the bound without a stall");

  a_fail_cause :
  assert property (@(posedge clk) disable iff (!rst_n) fail |-> $past(
      s_entropy_valid && s_entropy_ready
  ))
  else $error("entropy_chk: fail without an accepted word");

  a_s_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_entropy_valid && !s_entropy_ready |=> s_entropy_valid && $stable(
      s_entropy_data
  ))
  else $error("entropy_chk: source withdrew or changed a word before it was accepted");

  // a zeroize clears every word of the buffer and the repetition reference
  reg     storage_nonzero;
  integer e;

  always @(*) begin
    storage_nonzero = |last_word;
    for (e = 0; e < `RPK_ENT_DEPTH; e = e + 1) begin
      storage_nonzero = storage_nonzero || (|storage[e]);
    end
  end

  a_zeroize_storage :
  assert property (@(posedge clk) disable iff (!rst_n) $past(zeroize) |-> !storage_nonzero)
  else $error("entropy_chk: entropy word left in the buffer after a zeroize");

endmodule

bind rpk_entropy rpk_entropy_chk u_entropy_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .enable         (enable),
    .zeroize        (zeroize),
    .s_entropy_valid(s_entropy_valid),
    .s_entropy_ready(s_entropy_ready),
    .s_entropy_data (s_entropy_data),
    .reserve        (reserve),
    .reserve_words  (reserve_words),
    .reserved       (reserved),
    .words_ready    (words_ready),
    .pop            (pop),
    .pop_data       (pop_data),
    .stall          (stall),
    .fail           (fail),
    .storage        (u_fifo.gen_flops.mem_reg),
    .last_word      (last_word_reg)
);
