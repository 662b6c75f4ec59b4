`include "rpk_defs.vh"

module rpk_formal_zeroize_keys (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   acc_en,
    input logic                   acc_we,
    input logic [ `RPK_KS_AW-1:0] acc_addr,
    input logic [`RPK_WORD_W-1:0] acc_wdata,
    input logic [ `RPK_SLOTS-1:0] zeroize_req,
    input logic [ `RPK_SLOTS-1:0] erase_req,
    input logic                   pick,
    input logic [`RPK_SLOT_W-1:0] watch_slot,
    input logic [            8:0] watch_word
);

  localparam int CNT_W = 12;
  localparam int SAW = `RPK_KS_SLOT_AW;
  localparam int WORDS = 1 << SAW;
  localparam logic [CNT_W-1:0] BOUND = `RPK_SLOT_ZEROIZE_BOUND;
  localparam int YIELD = `RPK_KS_YIELD;
  // a slot ends at most four sweeps, one start cycle and the cycles its ram gives way to key
  // commands after its request
  localparam int WORST = 4 * WORDS + 2;

  logic                   init_reg = 1'b1;
  logic [`RPK_SLOT_W-1:0] slot_reg;
  logic [        SAW-1:0] word_reg;
  logic                   zero_reg;
  logic                   watch_reg;
  logic [      CNT_W-1:0] count_reg;

  logic [`RPK_WORD_W-1:0] rd_data;
  logic                   rd_valid;
  logic                   rd_double;
  logic [            1:0] ram_held;
  logic [ `RPK_SLOTS-1:0] clearing;
  logic                   busy;

  logic                   ram;
  logic [            1:0] local_slot;
  logic                   hit_en;
  logic                   hit_we;
  logic [           10:0] hit_addr;
  logic [`RPK_CODE_W-1:0] hit_wcode;
  logic                   request;
  logic                   finished;

  logic                   active;
  logic                   forced;
  logic [            1:0] cur;
  logic [        SAW-1:0] word;
  logic [            3:0] pend;
  logic [            3:0] forced_pend;
  logic [            1:0] ahead;
  logic [            2:0] sweeps;
  logic [           13:0] remaining;
  logic [           13:0] yield_left;

  always @(posedge clk) begin
    init_reg <= 1'b0;
    if (init_reg) begin
      assume (!rst_n);
    end
  end

  // nothing writes a slot while it is cleared
  always @(posedge clk) begin
    if (acc_en && acc_we) begin
      assume (!clearing[acc_addr[`RPK_KS_AW-1:SAW]]);
    end
  end

  rpk_keystore_mem u_mem (
      .clk        (clk),
      .rst_n      (rst_n),
      .acc_en     (acc_en),
      .acc_we     (acc_we),
      .acc_addr   (acc_addr),
      .acc_wdata  (acc_wdata),
      .rd_data    (rd_data),
      .rd_valid   (rd_valid),
      .rd_double  (rd_double),
      .zeroize_req(zeroize_req),
      .erase_req  (erase_req),
      .ram_held   (ram_held),
      .clearing   (clearing),
      .busy       (busy)
  );

  // one word of one slot, chosen during reset, and whether its last write was zero
  assign ram        = slot_reg[2];
  assign local_slot = slot_reg[1:0];
  assign hit_en     = ram ? u_mem.gen_ram[1].en : u_mem.gen_ram[0].en;
  assign hit_we     = ram ? u_mem.gen_ram[1].we : u_mem.gen_ram[0].we;
  assign hit_addr   = ram ? u_mem.gen_ram[1].addr : u_mem.gen_ram[0].addr;
  assign hit_wcode  = ram ? u_mem.gen_ram[1].wcode : u_mem.gen_ram[0].wcode;

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_reg <= watch_slot;
      word_reg <= watch_word;
      zero_reg <= 1'b0;
    end else if (hit_en && hit_we && (hit_addr == {local_slot, word_reg})) begin
      zero_reg <= hit_wcode == {`RPK_CODE_W{1'b0}};
    end
  end

  // the sweep after reset, or one forced request of the slot chosen freely, is timed until
  // the slot's sweep ends
  assign request  = rst_n && zeroize_req[slot_reg] && pick && !watch_reg;
  assign finished = watch_reg && !clearing[slot_reg];

  always @(posedge clk) begin
    if (!rst_n) begin
      watch_reg <= 1'b1;
      count_reg <= {CNT_W{1'b0}};
    end else begin
      if (request) begin
        watch_reg <= 1'b1;
        count_reg <= {{(CNT_W - 1) {1'b0}}, 1'b1};
      end else if (finished) begin
        watch_reg <= 1'b0;
      end else if (watch_reg) begin
        count_reg <= count_reg + 1'b1;
      end
    end
  end

  // sweep state of the watched slot's ram
  assign active      = ram ? u_mem.gen_ram[1].active_reg : u_mem.gen_ram[0].active_reg;
  assign forced      = ram ? u_mem.gen_ram[1].forced_reg : u_mem.gen_ram[0].forced_reg;
  assign cur         = ram ? u_mem.gen_ram[1].cur_reg : u_mem.gen_ram[0].cur_reg;
  assign word        = ram ? u_mem.gen_ram[1].word_reg : u_mem.gen_ram[0].word_reg;
  assign pend        = ram ? u_mem.gen_ram[1].pend : u_mem.gen_ram[0].pend;
  assign forced_pend = ram ? u_mem.gen_ram[1].forced_pend_reg : u_mem.gen_ram[0].forced_pend_reg;
  assign yield_left  = 14'(ram ? u_mem.gen_ram[1].yield_reg : u_mem.gen_ram[0].yield_reg);

  // sweeps still to start before the slot's own ends, taking every slot in between as pending
  assign ahead       = local_slot - cur;
  always @(*) begin
    if (active && (cur == local_slot)) begin
      sweeps = 3'd0;
    end else if (active) begin
      sweeps = {1'b0, ahead};
    end else begin
      sweeps = {1'b0, ahead - 2'd1} + 3'd1;
    end
  end
  assign remaining = (active ? (14'(WORDS) - 14'(word)) : 14'd1) + 14'(sweeps) * 14'(WORDS);

  // invariants that make the proof inductive
  always @(posedge clk) begin
    if (rst_n) begin
      assert (!u_mem.gen_ram[0].active_reg || !u_mem.gen_ram[0].pend[u_mem.gen_ram[0].cur_reg]);
      assert (!u_mem.gen_ram[1].active_reg || !u_mem.gen_ram[1].pend[u_mem.gen_ram[1].cur_reg]);
      assert (u_mem.gen_ram[0].yield_reg <= YIELD);
      assert (u_mem.gen_ram[1].yield_reg <= YIELD);
    end
    if (rst_n && active && (cur == local_slot) && (word_reg < word)) begin
      assert (zero_reg);
    end
    if (rst_n && watch_reg && clearing[slot_reg]) begin
      assert ((active && (cur == local_slot)) || pend[local_slot]);
      assert (!(active && (cur == local_slot)) || forced);
      assert (!pend[local_slot] || forced_pend[local_slot]);
      assert (14'(count_reg) + remaining + yield_left <= 14'(WORST + YIELD));
    end
  end

  // the sweep ends within the bound and leaves the word zero
  always @(posedge clk) begin
    if (rst_n && watch_reg) begin
      assert (count_reg <= BOUND);
    end
    if (rst_n && finished) begin
      assert (zero_reg);
    end
  end

endmodule
