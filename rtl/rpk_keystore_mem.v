`include "rpk_defs.vh"

module rpk_keystore_mem (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   acc_en,
    input  wire                   acc_we,
    input  wire [ `RPK_KS_AW-1:0] acc_addr,
    input  wire [`RPK_WORD_W-1:0] acc_wdata,
    output wire [`RPK_WORD_W-1:0] rd_data,
    output wire                   rd_valid,
    output wire                   rd_double,
    input  wire [ `RPK_SLOTS-1:0] zeroize_req,
    input  wire [ `RPK_SLOTS-1:0] erase_req,
    output wire [            1:0] ram_held,
    output wire [ `RPK_SLOTS-1:0] clearing,
    output wire                   busy
);

  localparam RAMS = 2;
  localparam PER_RAM = `RPK_SLOTS / RAMS;
  localparam RAM_AW = `RPK_KS_AW - 1;
  localparam SAW = `RPK_KS_SLOT_AW;
  localparam [SAW-1:0] LAST_WORD = {SAW{1'b1}};
  localparam YIELD_W = $clog2(`RPK_KS_YIELD + 1);
  localparam [YIELD_W-1:0] YIELD = `RPK_KS_YIELD;

  wire [`RPK_CODE_W-1:0] acc_code;
  wire [       RAMS-1:0] acc_hit;
  wire [       RAMS-1:0] acc_go;
  wire [       RAMS-1:0] ram_valid;
  wire [`RPK_CODE_W-1:0] ram_code      [0:RAMS-1];
  wire [       RAMS-1:0] flushing;

  reg                    read_ram_reg;
  reg  [`RPK_WORD_W-1:0] rd_data_reg;
  reg                    rd_valid_reg;
  reg                    rd_double_reg;
  wire [`RPK_WORD_W-1:0] dec_data;
  wire [`RPK_CODE_W-1:0] dec_fixed;
  wire                   dec_single;
  wire                   dec_double;

  rpk_secded_enc u_enc (
      .data(acc_wdata),
      .code(acc_code)
  );

  genvar r;
  generate
    for (r = 0; r < RAMS; r = r + 1) begin : gen_ram
      reg     [    PER_RAM-1:0] forced_pend_reg;
      reg     [    PER_RAM-1:0] erase_pend_reg;
      reg                       active_reg;
      reg                       forced_reg;
      reg     [            1:0] cur_reg;
      reg     [        SAW-1:0] word_reg;
      reg     [        SAW-1:0] last_reg;
      reg     [    YIELD_W-1:0] yield_reg;
      reg                       tail_reg;
      reg     [            1:0] tail_slot_reg;
      reg     [        SAW-1:0] tail_len_reg;
      reg                       flush_reg;

      wire    [    PER_RAM-1:0] forced_in;
      wire    [    PER_RAM-1:0] erase_in;
      wire    [    PER_RAM-1:0] pend;
      wire    [    PER_RAM-1:0] tail_mask;
      wire    [    PER_RAM-1:0] want;
      wire    [    PER_RAM-1:0] cur_mask;
      wire                      forced_any;
      wire                      restart;
      wire                      extend;
      wire                      tail_hit;
      wire                      pick_full;
      wire                      give;
      wire                      held;
      wire                      advance;
      wire                      finish;
      wire                      start;
      reg     [            1:0] pick;
      reg                       found;
      reg     [            1:0] probe;
      integer                   k;

      reg                       en;
      reg                       we;
      reg     [     RAM_AW-1:0] addr;
      reg     [`RPK_CODE_W-1:0] wcode;

      assign forced_in = zeroize_req[r*PER_RAM+:PER_RAM];
      assign erase_in = erase_req[r*PER_RAM+:PER_RAM];
      assign pend = forced_pend_reg | erase_pend_reg;
      assign tail_mask = tail_reg ? (4'b0001 << tail_slot_reg) : 4'b0000;
      assign want = pend | tail_mask;
      assign cur_mask = active_reg ? (4'b0001 << cur_reg) : 4'b0000;

      // Only slots that were never swept in this busy period can be accessed, so the
      // sweep gives way to them for a bounded number of cycles and then holds the ram.
      assign forced_any = forced_reg || (|forced_pend_reg) || tail_reg;
      assign held = active_reg && forced_any && (yield_reg == {YIELD_W{1'b0}});
      assign give = active_reg && acc_hit[r] && !held;
      assign advance = active_reg && !give;

      // A request for the whole group in the middle of a sweep runs the sweep on to the end of
      // its slot and leaves the words it has passed as a tail, swept after the other slots. The
      // earlier requests keep their order, and the new one still ends within one round.
      assign restart = active_reg && (&forced_in);
      assign extend = restart && (last_reg != LAST_WORD);
      assign finish = advance && (word_reg == last_reg) && !extend;
      assign start = (!active_reg || finish) && (|want);
      assign tail_hit = tail_reg && (tail_slot_reg == pick);
      assign pick_full = pend[pick] || forced_in[pick] || erase_in[pick];

      // next slot after the current one, so a waiting slot is passed over at most once
      always @(*) begin
        pick  = cur_reg;
        found = 1'b0;
        for (k = 1; k <= PER_RAM; k = k + 1) begin
          probe = cur_reg + k[1:0];
          if (!found && want[probe]) begin
            pick  = probe;
            found = 1'b1;
          end
        end
      end

      // other requests for the slot being swept are already covered, because nothing
      // writes a slot while it is cleared
      always @(posedge clk) begin
        if (!rst_n) begin
          forced_pend_reg <= {PER_RAM{1'b1}};
          erase_pend_reg  <= {PER_RAM{1'b0}};
          active_reg      <= 1'b0;
          forced_reg      <= 1'b0;
          cur_reg         <= 2'd3;
          word_reg        <= {SAW{1'b0}};
          last_reg        <= LAST_WORD;
          yield_reg       <= YIELD;
          tail_reg        <= 1'b0;
          tail_slot_reg   <= 2'd0;
          tail_len_reg    <= {SAW{1'b0}};
          flush_reg       <= 1'b0;
        end else begin
          if (!active_reg && !(|want)) begin
            yield_reg <= YIELD;
          end else if (give && forced_any) begin
            yield_reg <= yield_reg - 1'b1;
          end

          forced_pend_reg <= (forced_pend_reg | (forced_in & ~cur_mask)) &
              ~(start ? (4'b0001 << pick) : 4'b0000);
          erase_pend_reg <= (erase_pend_reg | (erase_in & ~cur_mask)) &
              ~(start ? (4'b0001 << pick) : 4'b0000);

          // a full request of the tail's slot sweeps it whole, the tail first
          if (start) begin
            active_reg <= 1'b1;
            forced_reg <= forced_pend_reg[pick] || forced_in[pick] || tail_hit;
            cur_reg    <= pick;
            word_reg   <= {SAW{1'b0}};
            last_reg   <= pick_full ? LAST_WORD : tail_len_reg - 1'b1;
          end else if (finish) begin
            active_reg <= 1'b0;
            forced_reg <= 1'b0;
          end else begin
            if (advance) begin
              word_reg <= word_reg + 1'b1;
            end
            if (active_reg && forced_in[cur_reg]) begin
              forced_reg <= 1'b1;
            end
            if (extend) begin
              last_reg <= LAST_WORD;
            end
          end

          // one tail at most, since a restart requests every other slot in full, and none when
          // the slot's next sweep starts at once
          if (restart) begin
            tail_reg      <= (word_reg != {SAW{1'b0}}) && !(start && (pick == cur_reg));
            tail_slot_reg <= cur_reg;
            tail_len_reg  <= word_reg;
          end else if (start && tail_hit) begin
            tail_reg <= 1'b0;
          end

          // the last sweep write leaves the old word in the macro's output latch
          flush_reg <= finish && !start;
        end
      end

      assign acc_hit[r] = acc_en && (acc_addr[`RPK_KS_AW-1] == r);
      assign acc_go[r] = acc_hit[r] && !advance;
      assign ram_held[r] = held;
      assign clearing[r*PER_RAM+:PER_RAM] = want | cur_mask;
      assign flushing[r] = flush_reg;

      // zero data encodes to the zero codeword, and a read of the word just swept
      // clears the latch unless a command takes the ram first
      always @(*) begin
        en    = 1'b0;
        we    = 1'b0;
        addr  = acc_addr[RAM_AW-1:0];
        wcode = {`RPK_CODE_W{1'b0}};
        if (advance) begin
          en   = 1'b1;
          we   = 1'b1;
          addr = {cur_reg, word_reg};
        end else if (acc_go[r]) begin
          en    = 1'b1;
          we    = acc_we;
          wcode = acc_code;
        end else if (flush_reg) begin
          en   = 1'b1;
          addr = {cur_reg, word_reg};
        end
      end

      rpk_ram_sp #(
          .WIDTH(`RPK_CODE_W),
          .DEPTH(1 << RAM_AW)
      ) u_ram (
          .clk  (clk),
          .rst_n  (rst_n),
          .zeroize(|zeroize_req),
          .en   (en),
          .we   (we),
          .addr (addr),
          .wdata(wcode),
          .rdata(ram_code[r]),
          .valid(ram_valid[r])
      );
    end
  endgenerate

  // read return
  always @(posedge clk) begin
    if (!rst_n) begin
      read_ram_reg <= 1'b0;
    end else if (acc_en && !acc_we) begin
      read_ram_reg <= acc_addr[`RPK_KS_AW-1];
    end
  end

  rpk_secded_dec u_dec (
      .code      (ram_code[read_ram_reg]),
      .data      (dec_data),
      .code_fixed(dec_fixed),
      .single_err(dec_single),
      .double_err(dec_double)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_valid_reg  <= 1'b0;
      rd_double_reg <= 1'b0;
      rd_data_reg   <= {`RPK_WORD_W{1'b0}};
    end else begin
      rd_valid_reg  <= ram_valid[read_ram_reg];
      rd_double_reg <= ram_valid[read_ram_reg] && dec_double;
      rd_data_reg   <= ram_valid[read_ram_reg] ? dec_data : {`RPK_WORD_W{1'b0}};
    end
  end

  assign rd_data = rd_data_reg;
  assign rd_valid = rd_valid_reg;
  assign rd_double = rd_double_reg;
  assign busy = (|clearing) || (|flushing);

  wire unused_dec = ^{dec_fixed, dec_single};

endmodule
