`include "rpk_defs.vh"

module rpk_formal_zeroize_opmem (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   active_bank,
    input logic                   a_en,
    input logic                   a_we,
    input logic [`RPK_OPM_AW-1:0] a_addr,
    input logic [`RPK_WORD_W-1:0] a_wdata,
    input logic                   d_en,
    input logic                   d_we,
    input logic                   d_bank,
    input logic [`RPK_OPM_AW-1:0] d_addr,
    input logic [`RPK_WORD_W-1:0] d_wdata,
    input logic                   k_en,
    input logic                   k_we,
    input logic [`RPK_OPM_AW-1:0] k_addr,
    input logic [`RPK_WORD_W-1:0] k_wdata,
    input logic                   scrub_req,
    input logic                   scrub_bank,
    input logic [`RPK_OPM_AW-1:0] scrub_last,
    input logic                   zeroize,
    input logic                   pick,
    input logic                   watch_bank,
    input logic [`RPK_OPM_AW-1:0] watch_addr
);

  localparam int CNT_W = 12;
  localparam logic [CNT_W-1:0] BOUND = `RPK_ZEROIZE_BOUND;
  localparam logic [`RPK_OPM_AW-1:0] LAST_ADDR = `RPK_OPM_AW'(`RPK_OPM_DEPTH - 1);

  logic                   init_reg = 1'b1;
  logic                   bank_reg;
  logic [`RPK_OPM_AW-1:0] addr_reg;
  logic                   zero_reg;
  logic                   prev_reg;
  logic                   watch_reg;
  logic [      CNT_W-1:0] count_reg;

  logic [`RPK_WORD_W-1:0] a_rdata;
  logic [`RPK_CODE_W-1:0] d_rcode;
  logic [`RPK_WORD_W-1:0] k_rdata;
  logic                   scrub_busy;
  logic                   scrub_done;
  logic                   zeroize_busy;
  logic [            1:0] sec_corrected;
  logic                   ded_fault;
  logic                   fault_conflict;

  logic                   hit_en;
  logic                   hit_we;
  logic [`RPK_OPM_AW-1:0] hit_addr;
  logic [`RPK_WORD_W-1:0] hit_wdata;
  logic                   hit_write;
  logic                   request;
  logic                   finished;
  logic                   sweep_write;
  logic [`RPK_OPM_AW-1:0] request_stop;
  logic [`RPK_OPM_AW-1:0] stop_reg;
  logic                   hit_reg;
  logic [`RPK_OPM_AW-1:0] pass_first;
  logic [`RPK_OPM_AW-1:0] round_first;
  logic [`RPK_OPM_AW-1:0] pass_word;
  logic [`RPK_OPM_AW-1:0] pass_at;
  logic [`RPK_OPM_AW-1:0] round_word;
  logic [`RPK_OPM_AW-1:0] round_at;
  logic [`RPK_OPM_AW-1:0] round_left;
  logic [`RPK_OPM_AW-1:0] pass_left;

  always @(posedge clk) begin
    init_reg <= 1'b0;
    if (init_reg) begin
      assume (!rst_n);
    end
  end

  rpk_opmem u_opmem (
      .clk           (clk),
      .rst_n         (rst_n),
      .active_bank   (active_bank),
      .a_en          (a_en),
      .a_we          (a_we),
      .a_addr        (a_addr),
      .a_wdata       (a_wdata),
      .a_rdata       (a_rdata),
      .d_en          (d_en),
      .d_we          (d_we),
      .d_bank        (d_bank),
      .d_addr        (d_addr),
      .d_wdata       (d_wdata),
      .d_rcode       (d_rcode),
      .k_en          (k_en),
      .k_we          (k_we),
      .k_addr        (k_addr),
      .k_wdata       (k_wdata),
      .k_rdata       (k_rdata),
      .scrub_req     (scrub_req),
      .scrub_bank    (scrub_bank),
      .scrub_last    (scrub_last),
      .scrub_busy    (scrub_busy),
      .scrub_done    (scrub_done),
      .zeroize       (zeroize),
      .zeroize_busy  (zeroize_busy),
      .sec_corrected (sec_corrected),
      .ded_fault     (ded_fault),
      .fault_conflict(fault_conflict)
  );

  // one word of one bank, chosen during reset, and whether its last write was zero
  assign hit_en    = bank_reg ? u_opmem.gen_bank[1].en : u_opmem.gen_bank[0].en;
  assign hit_we    = bank_reg ? u_opmem.gen_bank[1].we : u_opmem.gen_bank[0].we;
  assign hit_addr  = bank_reg ? u_opmem.gen_bank[1].addr : u_opmem.gen_bank[0].addr;
  assign hit_wdata = bank_reg ? u_opmem.gen_bank[1].wdata : u_opmem.gen_bank[0].wdata;
  assign hit_write = hit_en && hit_we && (hit_addr == addr_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      bank_reg <= watch_bank;
      addr_reg <= watch_addr;
      zero_reg <= 1'b0;
    end else if (hit_write) begin
      zero_reg <= hit_wdata == {`RPK_WORD_W{1'b0}};
    end
  end

  // The pass after reset, or one rising zeroize chosen freely, is timed until its round ends. A
  // zeroize that rises during a pass goes once round from the present word, so the watched round
  // ends at the word before the one the sweep was at, and a later rise moves only the pass's end.
  assign sweep_write = u_opmem.zeroize_busy_reg && !u_opmem.zeroize_read_reg;
  assign request     = rst_n && zeroize && !prev_reg && pick && !watch_reg;
  assign finished    = watch_reg && hit_reg;
  assign request_stop = !u_opmem.zeroize_busy_reg ? LAST_ADDR :
      u_opmem.zeroize_addr_reg - 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      prev_reg  <= 1'b0;
      watch_reg <= 1'b1;
      count_reg <= {CNT_W{1'b0}};
      stop_reg  <= LAST_ADDR;
      hit_reg   <= 1'b0;
    end else begin
      prev_reg <= zeroize;
      hit_reg  <= watch_reg && !hit_reg && sweep_write && (u_opmem.zeroize_addr_reg == stop_reg);
      if (request) begin
        watch_reg <= 1'b1;
        count_reg <= {{(CNT_W - 1) {1'b0}}, 1'b1};
        stop_reg  <= request_stop;
      end else if (finished) begin
        watch_reg <= 1'b0;
      end else if (watch_reg) begin
        count_reg <= count_reg + 1'b1;
      end
    end
  end

  // places counted from the first word of the pass and of the watched round
  assign pass_first  = u_opmem.zeroize_stop_reg + 1'b1;
  assign round_first = stop_reg + 1'b1;
  assign pass_word   = addr_reg - pass_first;
  assign pass_at     = u_opmem.zeroize_addr_reg - pass_first;
  assign round_word  = addr_reg - round_first;
  assign round_at    = u_opmem.zeroize_addr_reg - round_first;
  assign round_left  = stop_reg - u_opmem.zeroize_addr_reg;
  assign pass_left   = u_opmem.zeroize_stop_reg - u_opmem.zeroize_addr_reg;

  // progress of the pass and the round, the invariants that make the proof inductive
  always @(posedge clk) begin
    if (rst_n) begin
      assert (prev_reg == u_opmem.zeroize_seen_reg);
      assert (u_opmem.zeroize_busy_reg || !u_opmem.zeroize_read_reg);
      assert (!watch_reg || u_opmem.zeroize_busy_reg);
      assert (!watch_reg || !u_opmem.zeroize_read_reg || hit_reg);
    end
    if (rst_n && u_opmem.zeroize_busy_reg && u_opmem.zeroize_read_reg) begin
      assert (zero_reg && (u_opmem.zeroize_addr_reg == pass_first));
    end
    if (rst_n && sweep_write && (pass_word < pass_at)) begin
      assert (zero_reg);
    end
    if (rst_n && watch_reg && !hit_reg && sweep_write) begin
      assert (round_left <= pass_left);
      assert ({1'b0, count_reg} + {2'b00, round_left} <= 13'(`RPK_OPM_DEPTH));
      assert (!(round_word < round_at) || zero_reg);
    end
    if (rst_n && watch_reg && hit_reg) begin
      assert (zero_reg && (count_reg <= `RPK_OPM_DEPTH + 1));
    end
  end

  // the round ends within the bound and leaves the word zero
  always @(posedge clk) begin
    if (rst_n && watch_reg) begin
      assert (count_reg <= BOUND);
    end
    if (rst_n && finished) begin
      assert (zero_reg && (count_reg <= `RPK_OPM_DEPTH + 1));
    end
  end

endmodule
