`include "rpk_defs.vh"

module rpk_opmem_chk (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   active_bank,
    input wire                   a_en,
    input wire                   a_we,
    input wire                   d_en,
    input wire                   d_we,
    input wire                   d_bank,
    input wire                   k_en,
    input wire                   k_we,
    input wire [`RPK_WORD_W-1:0] a_rdata,
    input wire [`RPK_WORD_W-1:0] k_rdata,
    input wire [`RPK_CODE_W-1:0] d_rcode,
    input wire                   scrub_req,
    input wire                   scrub_busy,
    input wire                   scrub_done,
    input wire                   zeroize,
    input wire                   zeroize_busy,
    input wire                   scrub_bank_reg,
    input wire [            1:0] sec_corrected,
    input wire                   ded_fault,
    input wire                   fault_conflict
);

  localparam CYCLE_W = 16;
  localparam [CYCLE_W-1:0] CLEAR_BOUND = `RPK_OPM_CLEAR_BOUND;

  wire               arith = a_en || k_en;
  wire               clearing = zeroize || zeroize_busy;
  reg  [CYCLE_W-1:0] clear_cycles_reg;
  reg  [        1:0] a_read_pipe_reg;
  reg  [        1:0] k_read_pipe_reg;
  reg  [        1:0] d_read_pipe_reg;
  reg  [        1:0] read_pipe_reg;
  reg  [        1:0] live_pipe_reg;

  // zeroization length, counted from the request or from reset
  always @(posedge clk) begin
    if (!rst_n) begin
      clear_cycles_reg <= {{(CYCLE_W - 1) {1'b0}}, 1'b1};
    end else if (zeroize_busy) begin
      clear_cycles_reg <= clear_cycles_reg + 1'b1;
    end else begin
      clear_cycles_reg <= {CYCLE_W{1'b0}};
    end
  end

  // reads two cycles back, as seen at the ports
  always @(posedge clk) begin
    a_read_pipe_reg <= {a_read_pipe_reg[0], a_en && !a_we && !clearing};
    k_read_pipe_reg <= {k_read_pipe_reg[0], k_en && !k_we && !a_en && !clearing};
    d_read_pipe_reg <= {d_read_pipe_reg[0], d_en && !d_we && !clearing};
    read_pipe_reg   <= {read_pipe_reg[0], (arith || d_en) && !clearing};
    live_pipe_reg   <= {live_pipe_reg[0], rst_n};
  end

  a_bank_conflict :
  assert property (@(posedge clk) disable iff (!rst_n) !(arith && d_en && (d_bank == active_bank)))
  else $error("opmem_chk: bank conflict between the arithmetic and dma ports");

  a_key_collision :
  assert property (@(posedge clk) disable iff (!rst_n) !(a_en && k_en))
  else $error("opmem_chk: key-copy access collides with the arithmetic port");

  a_scrub_conflict :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(scrub_busy && ((arith && (active_bank == scrub_bank_reg)) ||
                       (d_en && (d_bank == scrub_bank_reg)))))
  else $error("opmem_chk: port access to the bank under scrub");

  a_scrub_request :
  assert property (@(posedge clk) disable iff (!rst_n) !(scrub_req && scrub_busy))
  else $error("opmem_chk: scrub requested while a scrub runs");

  a_scrub_done :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_done |-> !scrub_busy && $past(
      scrub_busy
  ))
  else $error("opmem_chk: scrub done without a scrub");

  a_clear_bound :
  assert property (@(posedge clk) disable iff (!rst_n) clear_cycles_reg <= CLEAR_BOUND)
  else $error("opmem_chk: zeroization exceeds its bound");

  a_conflict_flag :
  assert property (@(posedge clk) disable iff (!rst_n) fault_conflict |-> $past(rst_n))
  else $error("opmem_chk: conflict flag out of reset");

  a_read_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      (live_pipe_reg == 2'b11) |->
      ((a_read_pipe_reg[1] || (a_rdata == {`RPK_WORD_W{1'b0}})) &&
       (k_read_pipe_reg[1] || (k_rdata == {`RPK_WORD_W{1'b0}})) &&
       (d_read_pipe_reg[1] || (d_rcode == {`RPK_CODE_W{1'b0}}))))
  else $error("opmem_chk: read data without a read");

  a_ecc_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      (live_pipe_reg == 2'b11) && ((|sec_corrected) || ded_fault) |-> read_pipe_reg[1])
  else $error("opmem_chk: ecc flag without a read");

endmodule

bind rpk_opmem rpk_opmem_chk u_opmem_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .active_bank   (active_bank),
    .a_en          (a_en),
    .a_we          (a_we),
    .d_en          (d_en),
    .d_we          (d_we),
    .d_bank        (d_bank),
    .k_en          (k_en),
    .k_we          (k_we),
    .a_rdata       (a_rdata),
    .k_rdata       (k_rdata),
    .d_rcode       (d_rcode),
    .scrub_req     (scrub_req),
    .scrub_busy    (scrub_busy),
    .scrub_done    (scrub_done),
    .zeroize       (zeroize),
    .zeroize_busy  (zeroize_busy),
    .scrub_bank_reg(scrub_bank_reg),
    .sec_corrected (sec_corrected),
    .ded_fault     (ded_fault),
    .fault_conflict(fault_conflict)
);
