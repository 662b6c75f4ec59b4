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
  localparam logic [SAW-1:0] LAST_WORD = SAW'(WORDS - 1);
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
  logic [        SAW-1:0] last;
  logic [            3:0] pend;
  logic [            3:0] forced_pend;
  logic                   tail;
  logic [            1:0] tail_slot;
  logic [        SAW-1:0] tail_len;
  logic                   restart;
  logic                   advance;
  logic                   current;
  logic                   own_tail;
  logic                   renew;
  logic                   on_tail;
  logic                   met;
  logic                   meet_reg;
  logic [        SAW-1:0] meet_at_reg;
  logic                   met_reg;
  logic [            1:0] ahead;
  logic [            2:0] between;
  logic [           13:0] cur_part;
  logic [           13:0] own;
  logic [           13:0] remaining;
  logic [           13:0] yield_left;

  always @(posedge clk) begin
    init_reg <= 1'b0;
    if (init_reg) begin
      assume (!rst_n);
    end
  end

  // nothing writes a slot while it is cleared, and a load erases a slot only while the key port
  // is open, which it is only when no zeroization is in progress
  always @(posedge clk) begin
    if (acc_en && acc_we) begin
      assume (!clearing[acc_addr[`RPK_KS_AW-1:SAW]]);
    end
    if (erase_req != '0) begin
      assume (!busy);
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

  // sweep state of the watched slot's ram
  assign active      = ram ? u_mem.gen_ram[1].active_reg : u_mem.gen_ram[0].active_reg;
  assign forced      = ram ? u_mem.gen_ram[1].forced_reg : u_mem.gen_ram[0].forced_reg;
  assign cur         = ram ? u_mem.gen_ram[1].cur_reg : u_mem.gen_ram[0].cur_reg;
  assign word        = ram ? u_mem.gen_ram[1].word_reg : u_mem.gen_ram[0].word_reg;
  assign last        = ram ? u_mem.gen_ram[1].last_reg : u_mem.gen_ram[0].last_reg;
  assign pend        = ram ? u_mem.gen_ram[1].pend : u_mem.gen_ram[0].pend;
  assign forced_pend = ram ? u_mem.gen_ram[1].forced_pend_reg : u_mem.gen_ram[0].forced_pend_reg;
  assign tail        = ram ? u_mem.gen_ram[1].tail_reg : u_mem.gen_ram[0].tail_reg;
  assign tail_slot   = ram ? u_mem.gen_ram[1].tail_slot_reg : u_mem.gen_ram[0].tail_slot_reg;
  assign tail_len    = ram ? u_mem.gen_ram[1].tail_len_reg : u_mem.gen_ram[0].tail_len_reg;
  assign restart     = ram ? u_mem.gen_ram[1].restart : u_mem.gen_ram[0].restart;
  assign advance     = ram ? u_mem.gen_ram[1].advance : u_mem.gen_ram[0].advance;
  assign yield_left  = 14'(ram ? u_mem.gen_ram[1].yield_reg : u_mem.gen_ram[0].yield_reg);

  assign current     = active && (cur == local_slot);
  assign own_tail    = tail && (tail_slot == local_slot);

  // A request for the whole group while the slot is swept adds a tail for the words already passed,
  // so an older request is met at the sweep's last word as it stood, and a request of a slot whose
  // tail is pending leaves the older one met once the new sweep has passed the tail's words.
  assign renew       = restart && current;
  assign on_tail     = zeroize_req[slot_reg] && own_tail && !current;
  assign met         = watch_reg && ((meet_reg && advance && current && (word == meet_at_reg)) ||
                                     (!meet_reg && renew && advance && (word == last)));

  // the sweep after reset, or one forced request of the slot chosen freely, is timed until
  // the request is met
  assign request  = rst_n && zeroize_req[slot_reg] && pick && !watch_reg;
  assign finished = watch_reg && (!clearing[slot_reg] || met_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      watch_reg <= 1'b1;
      count_reg <= {CNT_W{1'b0}};
      meet_reg  <= 1'b0;
      met_reg   <= 1'b0;
    end else begin
      met_reg <= met;
      if (request) begin
        watch_reg <= 1'b1;
        count_reg <= {{(CNT_W - 1) {1'b0}}, 1'b1};
        meet_reg  <= 1'b0;
        met_reg   <= 1'b0;
      end else if (finished) begin
        watch_reg <= 1'b0;
        meet_reg  <= 1'b0;
      end else if (watch_reg) begin
        count_reg <= count_reg + 1'b1;
        if (!meet_reg && !met && (renew || on_tail)) begin
          meet_reg    <= 1'b1;
          meet_at_reg <= renew ? last : tail_len - 1'b1;
        end
      end
    end
  end

  // work left for the watched request, taking every slot in between as a whole sweep
  assign ahead = local_slot - cur;
  always @(*) begin
    between = 3'd0;
    own = 14'd0;
    if (current) begin
      cur_part = 14'((meet_reg ? meet_at_reg : last) - word) + 14'd1;
      if (own_tail && !meet_reg) begin
        between = 3'd3;
        own = 14'(tail_len);
      end
    end else begin
      cur_part = active ? (14'(WORDS) - 14'(word)) : 14'd1;
      between = {1'b0, ahead - 2'd1};
      if (pend[local_slot]) begin
        own = meet_reg ? (14'(meet_at_reg) + 14'd1) : 14'(WORDS);
      end else begin
        own = 14'(tail_len);
      end
    end
  end
  assign remaining = cur_part + 14'(between) * 14'(WORDS) + own;

  // invariants that make the proof inductive
  always @(posedge clk) begin
    if (rst_n) begin
      assert (!u_mem.gen_ram[0].active_reg || !u_mem.gen_ram[0].pend[u_mem.gen_ram[0].cur_reg]);
      assert (!u_mem.gen_ram[1].active_reg || !u_mem.gen_ram[1].pend[u_mem.gen_ram[1].cur_reg]);
      assert (u_mem.gen_ram[0].yield_reg <= YIELD);
      assert (u_mem.gen_ram[1].yield_reg <= YIELD);
      assert (!u_mem.gen_ram[0].tail_reg || (u_mem.gen_ram[0].tail_len_reg != '0));
      assert (!u_mem.gen_ram[1].tail_reg || (u_mem.gen_ram[1].tail_len_reg != '0));
      assert (!u_mem.gen_ram[0].active_reg || (u_mem.gen_ram[0].word_reg <= u_mem.gen_ram[0].last_reg));
      assert (!u_mem.gen_ram[1].active_reg || (u_mem.gen_ram[1].word_reg <= u_mem.gen_ram[1].last_reg));
      assert (!(u_mem.gen_ram[0].active_reg && u_mem.gen_ram[0].tail_reg &&
                (u_mem.gen_ram[0].tail_slot_reg == u_mem.gen_ram[0].cur_reg)) ||
              ((u_mem.gen_ram[0].last_reg == LAST_WORD) &&
               (u_mem.gen_ram[0].tail_len_reg <= u_mem.gen_ram[0].word_reg)));
      assert (!(u_mem.gen_ram[1].active_reg && u_mem.gen_ram[1].tail_reg &&
                (u_mem.gen_ram[1].tail_slot_reg == u_mem.gen_ram[1].cur_reg)) ||
              ((u_mem.gen_ram[1].last_reg == LAST_WORD) &&
               (u_mem.gen_ram[1].tail_len_reg <= u_mem.gen_ram[1].word_reg)));
    end
    if (rst_n && current && (word_reg < word)) begin
      assert (zero_reg);
    end
    if (rst_n && current && (word_reg > last)) begin
      assert (zero_reg);
    end
    if (rst_n && own_tail && !current && (word_reg >= tail_len)) begin
      assert (zero_reg);
    end
    if (rst_n && watch_reg && meet_reg && (word_reg > meet_at_reg)) begin
      assert (zero_reg);
    end
    if (rst_n && watch_reg && met_reg) begin
      assert (zero_reg);
    end
    if (rst_n && watch_reg && meet_reg && !met_reg) begin
      assert (current || pend[local_slot]);
      assert (!current || ((word <= meet_at_reg) && (meet_at_reg <= last)));
      assert (current || (meet_at_reg < tail_len) || !own_tail);
    end
    if (rst_n && watch_reg && clearing[slot_reg] && !met_reg) begin
      assert (current || pend[local_slot] || own_tail);
      assert (!current || forced);
      assert (!pend[local_slot] || forced_pend[local_slot]);
      assert (14'(count_reg) + remaining + yield_left <= 14'(WORST + YIELD));
    end
  end

  // the request is met within the bound and leaves the word zero
  always @(posedge clk) begin
    if (rst_n && watch_reg) begin
      assert (count_reg <= BOUND);
    end
    if (rst_n && finished) begin
      assert (zero_reg);
    end
  end

endmodule
